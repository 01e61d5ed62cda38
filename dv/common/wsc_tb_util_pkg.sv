// =============================================================================
// wsc_tb_util_pkg.sv: failure accounting and random numbers of the benches
// =============================================================================

package wsc_tb_util_pkg;

  // ===========================================================================
  // Failure accounting
  // ===========================================================================

  localparam int unsigned MAX_FAIL_LINES = 80;

  int unsigned fail_count = 0;
  int unsigned check_count = 0;
  string       first_failure = "";

  function automatic void fail(string msg);
    if (fail_count == 0) first_failure = msg;
    if (fail_count < MAX_FAIL_LINES) $display("ERROR %0t: %s", $time, msg);
    fail_count++;
  endfunction

  function automatic void check(bit ok, string msg);
    check_count++;
    if (!ok) fail(msg);
  endfunction

  function automatic void check_eq(string what, longint got, longint expected);
    check_count++;
    if (got != expected) begin
      fail($sformatf("%s: got %0d (0x%0h), expected %0d (0x%0h)", what, got, got, expected,
                     expected));
    end
  endfunction

  function automatic void note(string msg);
    $display("NOTE  %0t: %s", $time, msg);
  endfunction

  // Prints the verdict of a unit bench and ends the simulation
  task automatic report_verdict(string bench, string test_name);
    if (fail_count != 0) begin
      $display("TEST FAILED: %0d errors, first: %s", fail_count, first_failure);
      $fatal(1, "%s %s failed", bench, test_name);
    end
    $display("TEST PASSED");
    $finish;
  endtask

  // ===========================================================================
  // Random numbers
  // ===========================================================================

  // xorshift64* streams, one per user, so that the data of one stream does
  // not depend on how often another was drawn, and every simulator gives the
  // same data
  class wsc_tb_rng;
    longint unsigned state;

    function new(int unsigned seed, int unsigned stream);
      state = {32'h9E37_79B9 ^ 32'(stream), 32'(seed) ^ 32'h7F4A_7C15};
      if (state == 0) state = 64'd1;
      repeat (4) void'(next());
    endfunction

    function longint unsigned next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function int unsigned word();
      longint unsigned value = next();
      return value[63:32];
    endfunction

    // Uniform in [lo, hi]
    function int range(int lo, int hi);
      longint unsigned span = longint'(hi) - longint'(lo) + 1;
      longint unsigned value = next();
      if (hi <= lo) return lo;
      return lo + int'((value >> 16) % span);
    endfunction

    // True with probability num/den
    function bit chance(int unsigned num, int unsigned den);
      return (word() % den) < num;
    endfunction

    // Uniform in [0, 1)
    function real uniform();
      longint unsigned value = next();
      return real'(value >> 11) / 9007199254740992.0;
    endfunction

    // Standard normal, Box-Muller
    function real gauss();
      real u1 = uniform();
      real u2 = uniform();
      if (u1 < 1.0e-300) u1 = 1.0e-300;
      return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
    endfunction
  endclass

endpackage

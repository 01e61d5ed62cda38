// =============================================================================
// wsc_tb_carrier_pkg.sv: carrier recovery bench model imports and helpers
// =============================================================================

package wsc_tb_carrier_pkg;

  import wsc_pkg::*;

  // ===========================================================================
  // Stage model
  // ===========================================================================

  localparam int unsigned SYMBOL_STRIDE = 16;
  localparam int unsigned SYMBOL_WORDS  = 32;
  localparam int unsigned DEC_WORDS     = BPS_PHASES * NUM_POL * NUM_SELECTED;

  import "DPI-C" function chandle wsc_dpi_carrier_new(input int symbols);
  import "DPI-C" function void wsc_dpi_carrier_free(input chandle stage);
  import "DPI-C" function void wsc_dpi_carrier_step(
    input  chandle stage,
    input  int     rst_n,
    input  int     clear,
    input  int     bps_half,
    input  int     x_valid,
    input  int     x_re          [SYMBOL_WORDS],
    input  int     x_im          [SYMBOL_WORDS],
    input  int     x_format,
    input  int     x_frame_start,
    input  int     x_epoch,
    input  int     sel_slot      [NUM_SELECTED],
    output int     z_valid,
    output int     z_re          [SYMBOL_WORDS],
    output int     z_im          [SYMBOL_WORDS],
    output int     z_format,
    output int     z_frame_start,
    output int     z_epoch,
    output int     phase,
    output int     short_valid,
    output int     short_phase,
    output int     short_dec     [DEC_WORDS]
  );

  // ===========================================================================
  // Failure accounting
  // ===========================================================================

  localparam int unsigned MAX_LINES = 80;

  int unsigned fail_count = 0;
  int unsigned check_count = 0;
  string       first_failure = "";

  function automatic void fail(string msg);
    if (fail_count == 0) first_failure = msg;
    if (fail_count < MAX_LINES) $display("ERROR %0t: %s", $time, msg);
    fail_count++;
  endfunction

  function automatic void check(bit ok, string msg);
    check_count++;
    if (!ok) fail(msg);
  endfunction

  function automatic void note(string msg);
    $display("NOTE  %0t: %s", $time, msg);
  endfunction

  // ===========================================================================
  // Random numbers
  // ===========================================================================

  // xorshift64* stream, which gives the same data in every simulator
  class wsc_tb_unit_rng;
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

    // Uniform in [lo, hi]
    function int range(int lo, int hi);
      longint unsigned span = longint'(hi) - longint'(lo) + 1;
      longint unsigned value = next();
      if (hi <= lo) return lo;
      return lo + int'((value >> 16) % span);
    endfunction

    // True with probability num/den
    function bit chance(int unsigned num, int unsigned den);
      longint unsigned value = next();
      return ((value >> 20) % den) < num;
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

  // ===========================================================================
  // Constellations and phase
  // ===========================================================================

  localparam real PI = 3.141592653589793;

  // Level of a square constellation dimension, unit mean symbol power
  function automatic real level(int format, int index);
    case (format)
      0:       return (2.0 * real'(index) - 1.0) / $sqrt(2.0);
      1:       return (2.0 * real'(index) - 3.0) / $sqrt(10.0);
      default: return (2.0 * real'(index) - 7.0) / $sqrt(42.0);
    endcase
  endfunction

  function automatic int levels(int format);
    return (format == 0) ? 2 : (format == 1) ? 4 : 8;
  endfunction

  // Nearest integer, half away from zero, clamped to a symmetric range
  function automatic int quantize(real v, int limit);
    int n = (v < 0.0) ? -int'($floor(-v + 0.5)) : int'($floor(v + 0.5));
    if (n > limit) return limit;
    if (n < -limit) return -limit;
    return n;
  endfunction

  // Angle folded into [-pi/4, pi/4), the ambiguity of a square constellation
  function automatic real fold_quadrant(real a);
    real q = PI / 2.0;
    real r = a - q * $floor(a / q + 0.5);
    return r;
  endfunction

endpackage

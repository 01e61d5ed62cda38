// =============================================================================
// tb_mon.sv: tap monitor and singularity check on coefficient sets
// =============================================================================

module tb_mon
  import wsc_pkg::*;
  import wsc_tb_util_pkg::*;
#(
    // Build sizes, S unused by the unit
    parameter int unsigned S = 16,
    parameter int unsigned T = 11
);

  import "DPI-C" function void wsc_dpi_mon_taps(
    input  int taps,
    input  int coef_re[44],
    input  int coef_im[44],
    input  int gain   [ 2],
    output int result [ 5]
  );

  import "DPI-C" function void wsc_dpi_sing_terms(
    input  int     m_re [4],
    input  int     m_im [4],
    output longint terms[2]
  );

  localparam int unsigned CENTRE = (T - 1) / 2;
  localparam int unsigned EVAL_CLOCKS = T + 117;
  localparam int unsigned COEF_MAX = 2047;

  // ===========================================================================
  // Clock and reset
  // ===========================================================================

  string           test_name = "";
  int unsigned     seed = 1;
  longint unsigned max_cycles = 400000;
  wsc_tb_rng       rng;

  logic            clk = 1'b0;
  logic            rst_ni = 1'b0;
  longint unsigned cycle = 0;
  bit              test_done = 1'b0;

  // ===========================================================================
  // Unit under test
  // ===========================================================================

  coef_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0]  coef;
  logic  [EPOCH_W-1:0]                      epoch;
  logic  [NUM_POL-1:0][GAIN_W-1:0]          gain;
  logic                                     clear;
  logic  [APB_DATA_W-1:0]                   pdl_word;
  logic  [APB_DATA_W-1:0]                   dgd_word;
  logic                                     eval_start;
  logic                                     eval_done;
  logic  [NUM_POL-1:0][ROW_DELAY_W-1:0]     row_delay;

  wsc_mon_taps #(
      .T(T)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_ni),
      .clear_i       (clear),
      .active_coef_i (coef),
      .active_epoch_i(epoch),
      .agc_gain_i    (gain),
      .pdl_word_o    (pdl_word),
      .dgd_word_o    (dgd_word),
      .eval_start_o  (eval_start),
      .eval_done_o   (eval_done),
      .row_delay_o   (row_delay)
  );

  logic               sing_enable;
  logic               sing_tap_sum;
  logic [EPOCH_W-1:0] sing_bank_epoch;
  logic [EPOCH_W-1:0] sing_acc_epoch;
  logic [        7:0] sing_fraction;
  logic [        3:0] sing_checks;
  logic               singular;

  wsc_singular #(
      .T(T)
  ) u_singular (
      .clk_i       (clk),
      .rst_ni      (rst_ni),
      .enable_i    (sing_enable),
      .tap_sum_i   (sing_tap_sum),
      .bank_i      (coef),
      .bank_epoch_i(sing_bank_epoch),
      .acc_epoch_i (sing_acc_epoch),
      .fraction_i  (sing_fraction),
      .checks_i    (sing_checks),
      .singular_o  (singular)
  );

  // ===========================================================================
  // Reference
  // ===========================================================================

  // The schedule follows the specification alone: an evaluation copies the
  // inputs in the first clock after reset or after a clock with clear_i
  // high, writes at the end of its clock T + 116 and the next one copies in
  // the clock after that. eval_start_o and eval_done_o are checked against
  // this schedule.
  typedef struct {
    bit          valid;
    int unsigned pdl;
    int unsigned dgd;
    int          delay[2];
    logic [3:0]  epoch;
    string       what;
    coef_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0] coef;
    logic [NUM_POL-1:0][GAIN_W-1:0] gain;
  } expect_t;

  string           set_name = "";
  bit              running = 1'b0;
  longint unsigned copy_clock = 0;
  expect_t         pending;
  expect_t         written;
  bit              has_written = 1'b0;
  int unsigned     evaluations = 0;
  int unsigned     results_compared = 0;
  bit              set_printed = 1'b0;

  // The copied set of the first evaluation whose results differ
  function automatic void print_set(input expect_t e);
    string line;
    if (set_printed) return;
    set_printed = 1'b1;
    $display("set of %s (re,im per tap): gains %0d %0d, expected PDL %0d DGD %0d delays %0d %0d", e.what,
             e.gain[0], e.gain[1], e.pdl, e.dgd, e.delay[0], e.delay[1]);
    for (int p = 0; p < NUM_POL; p++) begin
      for (int q = 0; q < NUM_POL; q++) begin
        line = "";
        for (int t = 0; t < T; t++) begin
          line = {line, $sformatf(" %0d,%0d", $signed(e.coef[p][q][t].re), $signed(e.coef[p][q][t].im))};
        end
        $display("  M%0d%0d:%s", p, q, line);
      end
    end
  endfunction

  function automatic expect_t reference(input string what);
    int      coef_re[44];
    int      coef_im[44];
    int      gains[2];
    int      result[5];
    expect_t e;
    for (int i = 0; i < 44; i++) begin
      coef_re[i] = 0;
      coef_im[i] = 0;
    end
    for (int p = 0; p < NUM_POL; p++) begin
      for (int q = 0; q < NUM_POL; q++) begin
        for (int t = 0; t < T; t++) begin
          coef_re[(2*p+q)*T+t] = int'(coef[p][q][t].re);
          coef_im[(2*p+q)*T+t] = int'(coef[p][q][t].im);
        end
      end
    end
    gains[0] = int'(gain[0]);
    gains[1] = int'(gain[1]);
    wsc_dpi_mon_taps(T, coef_re, coef_im, gains, result);
    e.valid = result[0] != 0;
    e.pdl = result[1];
    e.dgd = result[2];
    e.delay[0] = result[3];
    e.delay[1] = result[4];
    e.epoch = epoch;
    e.what = what;
    e.coef = coef;
    e.gain = gain;
    return e;
  endfunction

  function automatic logic [31:0] pdl_expected(input expect_t e);
    return {e.valid, 19'h0, e.epoch, 8'(e.pdl)};
  endfunction

  function automatic logic [31:0] dgd_expected(input expect_t e);
    return {e.valid, 11'h0, e.epoch, 4'h0, 12'(e.dgd)};
  endfunction

  // Inputs are sampled at the falling edge of the clock that holds them
  always @(negedge clk) begin
    if (!rst_ni) begin
      running = 1'b0;
      has_written = 1'b0;
    end else begin
      // Results written at the end of the clock before
      if (has_written) begin
        results_compared++;
        if (pdl_word != pdl_expected(written) || dgd_word != dgd_expected(written)) begin
          print_set(written);
        end
        check_eq($sformatf("PDL word of %s", written.what), pdl_word, pdl_expected(written));
        check_eq($sformatf("DGD word of %s", written.what), dgd_word, dgd_expected(written));
      end else begin
        check_eq("PDL word before the first result", pdl_word, 32'h0);
        check_eq("DGD word before the first result", dgd_word, 32'h0);
      end

      if (clear) begin
        running = 1'b0;
        has_written = 1'b0;
        check(!eval_start, "eval_start_o in a clock with clear_i high");
      end else if (!running) begin
        running = 1'b1;
        copy_clock = cycle;
        pending = reference(set_name);
        evaluations++;
        check(eval_start, $sformatf("eval_start_o low in the copy clock %0d", cycle));
      end else begin
        check(!eval_start, $sformatf("eval_start_o high in clock %0d of an evaluation",
                                     cycle - copy_clock));
      end

      if (running && !clear && cycle == copy_clock + T + 116) begin
        check(eval_done, $sformatf("eval_done_o low in the write clock of %s", pending.what));
        if (delay_value(row_delay[0]) != pending.delay[0] ||
            delay_value(row_delay[1]) != pending.delay[1]) begin
          print_set(pending);
        end
        for (int p = 0; p < NUM_POL; p++) begin
          check_eq($sformatf("row %0d delay of %s", p, pending.what),
                   delay_value(row_delay[p]), pending.delay[p]);
        end
        written = pending;
        has_written = 1'b1;
        running = 1'b0;
      end else begin
        check(!eval_done, $sformatf("eval_done_o outside a write clock, clock %0d", cycle));
      end

    end
  end

  // ===========================================================================
  // Singularity check reference
  // ===========================================================================

  // Steps 1 to 4 of the check in unbounded integers. The values are small
  // enough for longint, so nothing here is cut.
  typedef longint sing_matrix_t[2][2][2];

  typedef struct {
    int     shift;
    longint det_re;
    longint det_im;
    longint dr_re;
    longint dr_im;
    longint p0;
    longint p1;
    longint power;
    longint q;
  } sing_terms_t;

  function automatic longint round_shift(longint value, int shift);
    return (value + (longint'(1) << (shift - 1))) >>> shift;
  endfunction

  function automatic longint magnitude_of(longint value);
    return (value < 0) ? -value : value;
  endfunction

  function automatic sing_terms_t sing_terms(sing_matrix_t m);
    sing_terms_t  terms;
    longint       all;
    sing_matrix_t n;
    longint       product_00_11[2];
    longint       product_01_10[2];
    all = 0;
    for (int p = 0; p < 2; p++) begin
      for (int q = 0; q < 2; q++) begin
        for (int c = 0; c < 2; c++) all |= magnitude_of(m[p][q][c]);
      end
    end
    terms.shift = 0;
    for (int b = 0; b < 63; b++) begin
      if (all[b]) terms.shift = b - 10;
    end
    for (int p = 0; p < 2; p++) begin
      for (int q = 0; q < 2; q++) begin
        for (int c = 0; c < 2; c++) begin
          if (terms.shift <= 0) begin
            n[p][q][c] = m[p][q][c] * (longint'(1) << -terms.shift);
          end else begin
            n[p][q][c] = (m[p][q][c] < 0) ? -((-m[p][q][c]) >> terms.shift)
                                          : m[p][q][c] >> terms.shift;
          end
        end
      end
    end
    product_00_11[0] = n[0][0][0] * n[1][1][0] - n[0][0][1] * n[1][1][1];
    product_00_11[1] = n[0][0][0] * n[1][1][1] + n[0][0][1] * n[1][1][0];
    product_01_10[0] = n[0][1][0] * n[1][0][0] - n[0][1][1] * n[1][0][1];
    product_01_10[1] = n[0][1][0] * n[1][0][1] + n[0][1][1] * n[1][0][0];
    terms.det_re = product_00_11[0] - product_01_10[0];
    terms.det_im = product_00_11[1] - product_01_10[1];
    terms.p0 = 0;
    terms.p1 = 0;
    for (int q = 0; q < 2; q++) begin
      for (int c = 0; c < 2; c++) begin
        terms.p0 += n[0][q][c] * n[0][q][c];
        terms.p1 += n[1][q][c] * n[1][q][c];
      end
    end
    terms.dr_re = round_shift(terms.det_re, 8);
    terms.dr_im = round_shift(terms.det_im, 8);
    terms.p0    = round_shift(terms.p0, 9);
    terms.p1    = round_shift(terms.p1, 9);
    terms.power = terms.dr_re * terms.dr_re + terms.dr_im * terms.dr_im;
    terms.q     = round_shift(terms.p0 * terms.p1, 15);
    return terms;
  endfunction

  // Step 5
  function automatic bit sing_low(sing_terms_t terms, int unsigned fraction);
    return terms.power <= longint'(fraction) * terms.q * 512;
  endfunction

  // The tested matrix of the set now held: the tap sums or the centre tap
  function automatic sing_matrix_t sing_matrix(bit tap_sum);
    sing_matrix_t m;
    for (int p = 0; p < NUM_POL; p++) begin
      for (int q = 0; q < NUM_POL; q++) begin
        m[p][q][0] = 0;
        m[p][q][1] = 0;
        for (int t = 0; t < int'(T); t++) begin
          if (tap_sum || (t == int'(CENTRE))) begin
            m[p][q][0] += longint'(coef[p][q][t].re);
            m[p][q][1] += longint'(coef[p][q][t].im);
          end
        end
      end
    end
    return m;
  endfunction

  // The fixed-point model must give the same D and q
  function automatic void check_model_terms(sing_matrix_t m, sing_terms_t terms, string what);
    int     m_re[4];
    int     m_im[4];
    longint model_terms[2];
    for (int p = 0; p < 2; p++) begin
      for (int q = 0; q < 2; q++) begin
        m_re[2*p+q] = int'(m[p][q][0]);
        m_im[2*p+q] = int'(m[p][q][1]);
      end
    end
    wsc_dpi_sing_terms(m_re, m_im, model_terms);
    check_eq($sformatf("model D of %s", what), model_terms[0], terms.power);
    check_eq($sformatf("model q of %s", what), model_terms[1], terms.q);
  endfunction

  function automatic void print_sing(sing_matrix_t m, sing_terms_t terms, int unsigned fraction,
                                     string what);
    $display("singularity set %s: FRACTION %0d, d %0d, det %0d,%0d, dr %0d,%0d, p0 %0d, p1 %0d",
             what, fraction, terms.shift, terms.det_re, terms.det_im, terms.dr_re, terms.dr_im,
             terms.p0, terms.p1);
    $display("  D %0d, q %0d, FRACTION*q*512 %0d", terms.power, terms.q,
             longint'(fraction) * terms.q * 512);
    for (int p = 0; p < 2; p++) begin
      $display("  m%0d0 %0d,%0d  m%0d1 %0d,%0d", p, m[p][0][0], m[p][0][1], p, m[p][1][0],
               m[p][1][1]);
    end
  endfunction

  // The schedule follows the specification: a copy in a clock c in which the
  // check is idle, enabled and the two epochs are equal, FRACTION taken in
  // c + 28, the decision in c + 32 and a new copy possible from c + 33. An
  // evaluation is dropped at the end of a clock c + 1 to c + 32 that has the
  // check disabled or an accumulator epoch other than the copied one.
  bit                 sing_running = 1'b0;
  longint unsigned    sing_copy_clock = 0;
  logic [EPOCH_W-1:0] sing_epoch_held = '0;
  logic [EPOCH_W-1:0] sing_acc_prev = '0;
  sing_matrix_t       sing_pending_m;
  sing_terms_t        sing_pending;
  string              sing_pending_what = "";
  int unsigned        sing_pending_serial = 0;
  int unsigned        sing_fraction_held = 0;
  int unsigned        sing_low_count = 0;
  int unsigned        sing_set_serial = 0;
  int unsigned        sing_decided_serial = 0;
  int unsigned        sing_decisions = 0;
  int unsigned        sing_lows = 0;
  int unsigned        sing_declared = 0;
  int unsigned        sing_dropped = 0;

  always @(negedge clk) begin
    if (!rst_ni) begin
      sing_running   = 1'b0;
      sing_low_count = 0;
      sing_acc_prev  = '0;
    end else begin
      bit              decided;
      bit              low;
      bit              declared;
      longint unsigned age;
      decided = 1'b0;
      low     = 1'b0;

      if (sing_running) begin
        age = cycle - sing_copy_clock;
        if (!sing_enable || (sing_acc_epoch != sing_epoch_held)) begin
          sing_running = 1'b0;
          sing_dropped++;
        end else begin
          if (age == 28) sing_fraction_held = sing_fraction;
          if (age == 32) begin
            decided = 1'b1;
            low = sing_low(sing_pending, sing_fraction_held);
            sing_running = 1'b0;
          end
        end
      end else if (sing_enable && (sing_bank_epoch == sing_acc_epoch)) begin
        sing_running        = 1'b1;
        sing_copy_clock     = cycle;
        sing_epoch_held     = sing_bank_epoch;
        sing_pending_m      = sing_matrix(sing_tap_sum);
        sing_pending        = sing_terms(sing_pending_m);
        sing_pending_what   = $sformatf("%s, %s", set_name, sing_tap_sum ? "tap sum" : "centre tap");
        sing_pending_serial = sing_set_serial;
        check_model_terms(sing_pending_m, sing_pending, sing_pending_what);
      end

      // Low count, then the declaration it gives
      declared = decided && low && (sing_low_count + 1 >= sing_checks);
      if (decided) begin
        sing_decisions++;
        sing_decided_serial = sing_pending_serial;
        if (low) sing_lows++;
        if (declared) sing_declared++;
      end
      if (singular != declared) begin
        print_sing(sing_pending_m, sing_pending, sing_fraction_held, sing_pending_what);
      end
      check_eq($sformatf("singular_o in clock %0d (%s)", cycle,
                         decided ? (low ? "decision of a low set" : "decision of a set not low")
                                 : "no decision"), singular, declared);
      if (!sing_enable || (sing_acc_epoch != sing_acc_prev) || (decided && !low) || declared) begin
        sing_low_count = 0;
      end else if (decided) begin
        sing_low_count++;
      end
      sing_acc_prev = sing_acc_epoch;
    end
  end

  `include "wsc_tb_unit_steps.svh"

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  task automatic drive_reset();
    coef  = '0;
    epoch = '0;
    gain  = {GAIN_W'(256), GAIN_W'(256)};
    clear = 1'b0;
    sing_enable     = 1'b0;
    sing_tap_sum    = 1'b1;
    sing_bank_epoch = '0;
    sing_acc_epoch  = '0;
    sing_fraction   = 8'd32;
    sing_checks     = 4'd4;
  endtask

  function automatic logic signed [COEF_W-1:0] limit(input real value);
    int rounded = int'(value);
    if (rounded > int'(COEF_MAX)) rounded = COEF_MAX;
    if (rounded < -int'(COEF_MAX)) rounded = -COEF_MAX;
    return COEF_W'(rounded);
  endfunction

  // Entry (p, q) at tap t
  task automatic put(input int p, input int q, input int t, input real re, input real im);
    coef[p][q][t].re = limit(re);
    coef[p][q][t].im = limit(im);
  endtask

  // Inputs change two time units after a rising edge
  task automatic next_clock();
    @(posedge clk);
    #2;
  endtask

  task automatic apply(input string what);
    set_name = what;
  endtask

  // Waits until the evaluation that copies the set now held has written
  task automatic settle();
    wait_clocks(2 * EVAL_CLOCKS + 2);
  endtask

  // Sign extension by replication, because Verilator extends a signed cast
  // of this packed array select with zeros
  function automatic int delay_value(logic [ROW_DELAY_W-1:0] bits);
    return int'({{(32 - ROW_DELAY_W) {bits[ROW_DELAY_W-1]}}, bits});
  endfunction

  // Matrix [[a, b], [c, d]] placed at the centre tap, rows delayed by the
  // given numbers of T/2 taps
  task automatic matrix_set(input real a_re, input real a_im, input real b_re, input real b_im,
                            input real c_re, input real c_im, input real d_re, input real d_im,
                            input int delay0, input int delay1, input string what);
    next_clock();
    coef = '0;
    put(0, 0, int'(CENTRE) + delay0, a_re, a_im);
    put(0, 1, int'(CENTRE) + delay0, b_re, b_im);
    put(1, 0, int'(CENTRE) + delay1, c_re, c_im);
    put(1, 1, int'(CENTRE) + delay1, d_re, d_im);
    apply(what);
    settle();
  endtask

  // Unitary rotation by theta with phase phi, scaled to 1024
  task automatic rotation_set(input real theta, input real phi, input int delay0, input int delay1,
                              input string what);
    real c = 1024.0 * $cos(theta);
    real s = 1024.0 * $sin(theta);
    matrix_set(c, 0.0, s * $cos(phi), s * $sin(phi), -s * $cos(phi), s * $sin(phi), c, 0.0,
               delay0, delay1, what);
  endtask

  // ===========================================================================
  // Singularity check stimulus
  // ===========================================================================

  // Largest k for which a normalized component of up to 2047, scaled by
  // 2^k with a remainder below 2^k, is still a tap sum
  function automatic int max_sum_shift();
    int k = 0;
    while (2048 * (2 ** (k + 1)) - 1 <= int'(T) * int'(COEF_MAX)) k++;
    return k;
  endfunction

  // A random split of a sum over the taps, each within full scale
  function automatic void split_sum(input longint total, output int parts[T]);
    longint left = total;
    for (int t = 0; t < int'(T); t++) begin
      longint reach = longint'(int'(T) - 1 - t) * COEF_MAX;
      longint lo = (left - reach > -longint'(COEF_MAX)) ? left - reach : -longint'(COEF_MAX);
      longint hi = (left + reach < longint'(COEF_MAX)) ? left + reach : longint'(COEF_MAX);
      parts[t] = (t == int'(T) - 1) ? int'(left) : rng.range(int'(lo), int'(hi));
      left -= parts[t];
    end
  endfunction

  // Places m in the bank: split over the taps when TAP_SUM is set, or at
  // the centre tap among random taps
  task automatic place_matrix(input sing_matrix_t m);
    int parts[T];
    for (int p = 0; p < NUM_POL; p++) begin
      for (int q = 0; q < NUM_POL; q++) begin
        for (int c = 0; c < 2; c++) begin
          if (sing_tap_sum) begin
            split_sum(m[p][q][c], parts);
          end else begin
            for (int t = 0; t < int'(T); t++) parts[t] = rng.range(-int'(COEF_MAX), int'(COEF_MAX));
            parts[CENTRE] = int'(m[p][q][c]);
          end
          for (int t = 0; t < int'(T); t++) begin
            if (c == 0) coef[p][q][t].re = COEF_W'(parts[t]);
            else coef[p][q][t].im = COEF_W'(parts[t]);
          end
        end
      end
    end
  endtask

  // A normalized matrix as a tap sum that normalizes back to it: each
  // component scaled by 2^k with a remainder of its own sign below 2^k
  function automatic sing_matrix_t widen_sum(input sing_matrix_t n);
    sing_matrix_t m;
    int           k = sing_tap_sum ? rng.range(0, max_sum_shift()) : 0;
    for (int p = 0; p < 2; p++) begin
      for (int q = 0; q < 2; q++) begin
        for (int c = 0; c < 2; c++) begin
          longint rest = (k == 0) ? 0 : rng.range(0, 2 ** k - 1);
          m[p][q][c] = (n[p][q][c] < 0) ? -(-n[p][q][c] * (2 ** k) + rest)
                                        : n[p][q][c] * (2 ** k) + rest;
        end
      end
    end
    return m;
  endfunction

  // Row 1 turned by the given number of quarter turns
  function automatic sing_matrix_t turn_row(input sing_matrix_t n, input int turns);
    for (int k = 0; k < turns % 4; k++) begin
      for (int q = 0; q < 2; q++) begin
        longint re = n[1][q][0];
        n[1][q][0] = -n[1][q][1];
        n[1][q][1] = re;
      end
    end
    return n;
  endfunction

  // [[a+aj, a-aj], [-a-aj, a-aj]]: orthogonal rows of equal power, det 4a^2
  function automatic sing_matrix_t diagonal_unitary(input int a);
    sing_matrix_t n;
    n[0][0] = '{a, a};
    n[0][1] = '{a, -a};
    n[1][0] = '{-a, -a};
    n[1][1] = '{a, -a};
    return n;
  endfunction

  // [[x, y], [-conj(y), conj(x)]] with one component at +-a and the others
  // within a: orthogonal rows of equal power
  function automatic sing_matrix_t random_unitary(input int a);
    sing_matrix_t n;
    longint       parts[4];
    for (int i = 0; i < 4; i++) parts[i] = rng.range(-a, a);
    parts[rng.range(0, 3)] = rng.chance(1, 2) ? a : -a;
    n[0][0] = '{parts[0], parts[1]};
    n[0][1] = '{parts[2], parts[3]};
    n[1][0] = '{-parts[2], parts[3]};
    n[1][1] = '{parts[0], -parts[1]};
    return n;
  endfunction

  // Rows at the angle whose squared sine is near fraction/256, so that the
  // set lies near the limit of step 5, scaled so that the largest
  // component is a
  function automatic sing_matrix_t near_limit(input int a, input int unsigned fraction);
    sing_matrix_t n;
    real          row0[2][2];
    real          row1[2][2];
    real          sine;
    real          cosine;
    real          turn0;
    real          turn1;
    real          largest;
    sing_matrix_t u = random_unitary(a);
    sine   = $sqrt(real'(fraction) / 256.0 * (1.0 + 0.02 * (2.0 * rng.uniform() - 1.0)));
    sine   = (sine > 1.0) ? 1.0 : sine;
    cosine = $sqrt(1.0 - sine * sine);
    turn0  = 6.283185307179586 * rng.uniform();
    turn1  = 6.283185307179586 * rng.uniform();
    for (int q = 0; q < 2; q++) begin
      row0[q][0] = real'(u[0][q][0]);
      row0[q][1] = real'(u[0][q][1]);
      row1[q][0] = cosine * (row0[q][0] * $cos(turn0) - row0[q][1] * $sin(turn0))
                 + sine * (real'(u[1][q][0]) * $cos(turn1) - real'(u[1][q][1]) * $sin(turn1));
      row1[q][1] = cosine * (row0[q][0] * $sin(turn0) + row0[q][1] * $cos(turn0))
                 + sine * (real'(u[1][q][0]) * $sin(turn1) + real'(u[1][q][1]) * $cos(turn1));
    end
    largest = 1.0;
    for (int q = 0; q < 2; q++) begin
      for (int c = 0; c < 2; c++) begin
        if (row0[q][c] > largest) largest = row0[q][c];
        if (-row0[q][c] > largest) largest = -row0[q][c];
        if (row1[q][c] > largest) largest = row1[q][c];
        if (-row1[q][c] > largest) largest = -row1[q][c];
      end
    end
    for (int q = 0; q < 2; q++) begin
      for (int c = 0; c < 2; c++) begin
        n[0][q][c] = longint'($rtoi(row0[q][c] * real'(a) / largest + ((row0[q][c] < 0) ? -0.5 : 0.5)));
        n[1][q][c] = longint'($rtoi(row1[q][c] * real'(a) / largest + ((row1[q][c] < 0) ? -0.5 : 0.5)));
      end
    end
    return n;
  endfunction

  // Row 1 a multiple of row 0, plus an error of up to noise
  function automatic sing_matrix_t rank_one(input int a, input int noise);
    sing_matrix_t n = random_unitary(a);
    real          gain_re = 2.0 * rng.uniform() - 1.0;
    real          gain_im = 2.0 * rng.uniform() - 1.0;
    for (int q = 0; q < 2; q++) begin
      real re = real'(n[0][q][0]);
      real im = real'(n[0][q][1]);
      n[1][q][0] = longint'($rtoi(0.7 * (gain_re * re - gain_im * im))) + rng.range(-noise, noise);
      n[1][q][1] = longint'($rtoi(0.7 * (gain_re * im + gain_im * re))) + rng.range(-noise, noise);
    end
    return n;
  endfunction

  task automatic wait_sing_decision();
    while (sing_decided_serial != sing_set_serial) @(posedge clk);
  endtask

  // Holds n, as a tap sum when TAP_SUM is set, with FRACTION and a new
  // epoch until the check decides on it.
  // A matrix that is unitary after normalization is also checked against
  // the rule itself, which never finds one low with FRACTION up to 254.
  task automatic sing_apply(input sing_matrix_t n, input int unsigned fraction,
                            input bit unitary, input string what);
    sing_matrix_t m = widen_sum(n);
    next_clock();
    place_matrix(m);
    sing_fraction   = 8'(fraction);
    sing_bank_epoch = sing_bank_epoch + 1'b1;
    sing_acc_epoch  = sing_bank_epoch;
    sing_set_serial++;
    apply(what);
    if (unitary && (fraction <= 254)) begin
      check(!sing_low(sing_terms(m), fraction), $sformatf("rule of step 5 finds %s low", what));
    end
    wait_sing_decision();
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic start_test();
    hard_reset(3);
    @(posedge clk);
  endtask

  task automatic finish_test();
    test_done = 1'b1;
    check(results_compared > 0, "no result was compared");
    $display("tb_mon %s seed %0d T=%0d: %0d checks, %0d evaluations, %0d result clocks compared",
             test_name, seed, T, check_count, evaluations, results_compared);
    if (sing_enable) begin
      check(sing_decisions > 0, "no singularity decision was compared");
      $display("tb_mon %s: %0d singularity decisions (%0d low, %0d declared), %0d dropped",
               test_name, sing_decisions, sing_lows, sing_declared, sing_dropped);
    end
    report_verdict("tb_mon", test_name);
  endtask

  // Constructed sets: pure row delays, rotations, PDL on the axes and at 45
  // degrees behind equal and unequal gains, a swap, near-singular and
  // singular sets, full-scale taps, a zero set and zero gains
  task automatic test_constructed();
    int reach = int'(CENTRE);
    start_test();

    // Identity, then each row delayed on its own by every even and odd tap
    matrix_set(1024, 0, 0, 0, 0, 0, 1024, 0, 0, 0, "identity");
    for (int d = -reach; d <= reach; d++) begin
      matrix_set(1024, 0, 0, 0, 0, 0, 1024, 0, d, 0, $sformatf("row 0 delayed %0d taps", d));
      matrix_set(1024, 0, 0, 0, 0, 0, 1024, 0, 0, d, $sformatf("row 1 delayed %0d taps", d));
    end
    matrix_set(1024, 0, 0, 0, 0, 0, 1024, 0, 2, -2, "rows two symbols apart");

    // Rotations, with and without a row delay and a common delay
    for (int k = 0; k < 8; k++) begin
      rotation_set(0.19635 * real'(k), 0.7 * real'(k), 0, 0, $sformatf("rotation %0d/16 turn", k));
      rotation_set(0.19635 * real'(k), 0.3, 1, 1, $sformatf("rotation %0d/16 turn, common delay", k));
      rotation_set(0.19635 * real'(k), -0.4, 0, 2, $sformatf("rotation %0d/16 turn, row 1 a symbol late", k));
    end

    // PDL on the axes and at 45 degrees
    for (int db = 0; db <= 6; db++) begin
      real loss = 1024.0 * $pow(10.0, -real'(db) / 20.0);
      matrix_set(1024, 0, 0, 0, 0, 0, loss, 0, 0, 0, $sformatf("PDL %0d dB on the axes", db));
      matrix_set(0.5 * (1024 + loss), 0, 0.5 * (1024 - loss), 0, 0.5 * (1024 - loss), 0,
                 0.5 * (1024 + loss), 0, 0, 0, $sformatf("PDL %0d dB at 45 degrees", db));
    end
    next_clock();
    gain = {GAIN_W'(362), GAIN_W'(256)};
    matrix_set(1024, 0, 0, 0, 0, 0, 1024, 0, 0, 0, "identity behind gains 3 dB apart");
    matrix_set(1024, 0, 0, 0, 0, 0, 724, 0, 0, 0, "column loss that undoes the gains");
    next_clock();
    gain = {GAIN_W'(4095), GAIN_W'(1)};
    matrix_set(1024, 0, 512, 0, 512, 0, 1024, 0, 0, 1, "extreme gains");
    next_clock();
    gain = {GAIN_W'(256), GAIN_W'(256)};

    // Swap and swap with a row delay
    matrix_set(0, 0, 1024, 0, 1024, 0, 0, 0, 0, 0, "swap");
    matrix_set(0, 0, 0, 1024, 1024, 0, 0, 0, -2, 2, "swap with rows two symbols apart");

    // Near-singular and singular sets
    matrix_set(1024, 0, 1024, 0, 1024, 0, 1023, 0, 0, 0, "near-singular, det 1024");
    matrix_set(1024, 0, 1024, 0, 1024, 0, 1024, 1, 0, 0, "near-singular, imaginary det");
    matrix_set(1024, 0, 512, 0, 2048, 0, 1024, 0, 0, 0, "singular");
    matrix_set(1024, 0, 0, 0, 1024, 0, 0, 0, 0, 2, "rows on X a symbol apart");

    // Full scale in every tap and a zero set
    next_clock();
    coef = '0;
    for (int p = 0; p < NUM_POL; p++) begin
      for (int q = 0; q < NUM_POL; q++) begin
        for (int t = 0; t < int'(T); t++) begin
          put(p, q, t, (p == q) ? 2047.0 : -2047.0, (t % 2 == 0) ? 2047.0 : -2047.0);
        end
      end
    end
    apply("full scale");
    settle();
    next_clock();
    coef = '0;
    apply("zero set");
    settle();
    check_eq("PDL word of the zero set", pdl_word[31], 1'b0);
    matrix_set(1024, 0, 0, 0, 0, 0, 1024, 0, 0, 0, "identity before zero gains");
    next_clock();
    gain = '0;
    apply("zero gains");
    settle();
  endtask

  // Random sets changed at random clocks, a new epoch with each, so that
  // every copy clock meets a change; clear_i at random clocks
  task automatic test_random();
    start_test();
    for (int n = 0; n < 120; n++) begin
      int spread = rng.range(0, 3);
      next_clock();
      for (int p = 0; p < NUM_POL; p++) begin
        for (int q = 0; q < NUM_POL; q++) begin
          for (int t = 0; t < int'(T); t++) begin
            int bound = (spread == 0) ? 2047 : (spread == 1) ? 600 : (spread == 2) ? 40 : 3;
            coef[p][q][t].re = COEF_W'(rng.range(-bound, bound));
            coef[p][q][t].im = COEF_W'(rng.range(-bound, bound));
          end
        end
      end
      gain[0] = GAIN_W'(rng.range(0, 4095));
      gain[1] = GAIN_W'(rng.range(0, 4095));
      epoch = EPOCH_W'(rng.next());
      if (rng.chance(1, 12)) begin
        next_clock();
        clear = 1'b1;
        repeat (rng.range(1, 3)) next_clock();
        clear = 1'b0;
      end
      apply($sformatf("random set %0d", n));
      wait_clocks(rng.range(1, 2 * EVAL_CLOCKS));
    end
    settle();
  endtask

  // Singularity check on normalized scales 1,024 to 2,047, at the centre
  // tap and as tap sums: orthogonal rows of equal power of the largest
  // determinant at each scale, random unitary sets and sets near the limit
  // of step 5, with FRACTION over 1 to 255. CHECKS is 1, so every low
  // decision is a declaration.
  task automatic test_sing_scale();
    sing_matrix_t boundary;
    boundary[0][0] = '{1024, 42};
    boundary[0][1] = '{5, 2};
    boundary[1][0] = '{-5, 2};
    boundary[1][1] = '{1024, -42};
    start_test();
    next_clock();
    sing_enable = 1'b1;
    sing_checks = 4'd1;
    for (int mode = 0; mode < 2; mode++) begin
      sing_tap_sum = mode[0];
      sing_apply(diagonal_unitary(1800), 32, 1'b1, "diagonal unitary set of 1800");
      sing_apply(diagonal_unitary(1800), 255, 1'b1, "diagonal unitary set of 1800, FRACTION 255");

      // A unitary set that the roundings make low at FRACTION 255 alone
      check(sing_low(sing_terms(boundary), 255), "rule of step 5 finds the boundary set not low at 255");
      sing_apply(boundary, 254, 1'b1, "unitary boundary set, FRACTION 254");
      sing_apply(boundary, 255, 1'b1, "unitary boundary set, FRACTION 255");
      for (int turns = 0; turns < 4; turns++) begin
        for (int fraction = 1; fraction <= 255; fraction += 127) begin
          sing_apply(turn_row(diagonal_unitary(2047), turns), fraction, 1'b1,
                     $sformatf("largest determinant, row 1 turned %0d quarters, FRACTION %0d",
                               turns, fraction));
        end
      end
      for (int a = 1024; a <= 2047; a++) begin
        int unsigned fraction = 1 + (a % 255);
        sing_apply(turn_row(diagonal_unitary(a), a), fraction, 1'b1,
                   $sformatf("diagonal unitary set of %0d", a));
        sing_apply(turn_row(random_unitary(a), rng.range(0, 3)), rng.range(1, 255), 1'b1,
                   $sformatf("random unitary set of %0d", a));
        sing_apply(near_limit(a, fraction), fraction, 1'b0,
                   $sformatf("set of %0d near the limit of FRACTION %0d", a, fraction));
      end
    end
    check(sing_lows > 0 && sing_lows < sing_decisions,
          $sformatf("%0d of %0d decisions low, both outcomes expected", sing_lows,
                    sing_decisions));
  endtask

  // Singularity check on random sets held for random times: random taps,
  // unitary, near-limit and rank-one sets at random scales, with TAP_SUM,
  // FRACTION, CHECKS, the enable and the two epochs changed at random clocks
  task automatic test_sing_random();
    start_test();
    next_clock();
    sing_enable = 1'b1;
    for (int n = 0; n < 1500; n++) begin
      int          kind = rng.range(0, 4);
      int          a = rng.chance(1, 2) ? rng.range(1024, 2047) : rng.range(1, 2047);
      int unsigned fraction = rng.range(0, 255);
      next_clock();
      sing_tap_sum = rng.chance(1, 2);
      unique case (kind)
        0: begin
          int bound = (rng.chance(1, 2)) ? 2047 : rng.range(1, 600);
          for (int p = 0; p < NUM_POL; p++) begin
            for (int q = 0; q < NUM_POL; q++) begin
              for (int t = 0; t < int'(T); t++) begin
                coef[p][q][t].re = COEF_W'(rng.range(-bound, bound));
                coef[p][q][t].im = COEF_W'(rng.range(-bound, bound));
              end
            end
          end
        end
        1: place_matrix(widen_sum(random_unitary(a)));
        2: place_matrix(widen_sum(near_limit(a, fraction)));
        3: place_matrix(widen_sum(rank_one(a, rng.range(0, 3))));
        default: place_matrix(widen_sum(turn_row(diagonal_unitary(a), rng.range(0, 3))));
      endcase
      sing_fraction = 8'(fraction);
      sing_checks   = 4'(rng.chance(1, 2) ? rng.range(0, 2) : rng.range(0, 15));
      if (rng.chance(5, 6)) begin
        sing_bank_epoch = sing_bank_epoch + 1'b1;
        sing_acc_epoch  = sing_bank_epoch;
      end else if (rng.chance(1, 2)) begin
        sing_acc_epoch = sing_acc_epoch + 1'b1;
      end else begin
        sing_bank_epoch = sing_bank_epoch + 1'b1;
      end
      apply($sformatf("random set %0d of kind %0d", n, kind));
      if (rng.chance(1, 10)) begin
        repeat (rng.range(0, 40)) next_clock();
        sing_enable = 1'b0;
        repeat (rng.range(1, 3)) next_clock();
        sing_enable = 1'b1;
      end
      if (rng.chance(1, 8)) begin
        repeat (rng.range(0, 40)) next_clock();
        sing_fraction = 8'(rng.range(0, 255));
      end
      if (sing_bank_epoch != sing_acc_epoch) begin
        repeat (rng.range(0, 60)) next_clock();
        sing_bank_epoch = sing_acc_epoch;
      end
      wait_clocks(rng.range(1, 150));
    end
    wait_clocks(40);
    check(sing_lows > 0 && sing_lows < sing_decisions,
          $sformatf("%0d of %0d decisions low, both outcomes expected", sing_lows,
                    sing_decisions));
    check(sing_declared > 0 && sing_dropped > 0,
          $sformatf("%0d declarations and %0d dropped evaluations, both expected",
                    sing_declared, sing_dropped));
  endtask

  initial begin : main
    read_plusargs(400000);
    rng = new(seed, 6);
    drive_reset();
    $display("tb_mon test %s seed %0d T=%0d", test_name, seed, T);
    case (test_name)
      "constructed": test_constructed();
      "random":      test_random();
      "sing_scale":  test_sing_scale();
      "sing_random": test_sing_random();
      default:       unknown_test();
    endcase
    finish_test();
  end

endmodule

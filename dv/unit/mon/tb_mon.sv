// =============================================================================
// tb_mon.sv: tap monitor on constructed coefficient sets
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

  `include "wsc_tb_unit_steps.svh"

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  task automatic drive_reset();
    coef  = '0;
    epoch = '0;
    gain  = {GAIN_W'(256), GAIN_W'(256)};
    clear = 1'b0;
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

  initial begin : main
    read_plusargs(400000);
    rng = new(seed, 6);
    drive_reset();
    $display("tb_mon test %s seed %0d T=%0d", test_name, seed, T);
    case (test_name)
      "constructed": test_constructed();
      "random":      test_random();
      default:       unknown_test();
    endcase
    finish_test();
  end

endmodule

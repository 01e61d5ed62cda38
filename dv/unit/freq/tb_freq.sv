// =============================================================================
// tb_freq.sv: frequency estimator against the stage model
// =============================================================================

module tb_freq
  import wsc_pkg::*;
  import wsc_tb_util_pkg::*;
  import wsc_tb_freq_pkg::*;
#(
  parameter int unsigned S = 16,
  // Taps of the build, only reported
  parameter int unsigned T = 11
);

  // Clocks from the ingress input to the butterfly output register, and from
  // there to the carrier output register
  localparam int unsigned A          = (16 + S - 1) / S;
  localparam int unsigned X_LAT      = INGRESS_LAT + BUTTERFLY_LAT;
  localparam int unsigned Z_LAT      = 12 + A;
  localparam int unsigned LINE_DEPTH = 32;

  typedef xsym_t [NUM_POL-1:0][S-1:0] x_block_t;

  typedef struct {
    bit       valid;
    int       format;
    x_block_t x;
    real      theta;
  } blk_rec_t;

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

  logic                        clear;
  cfg_t                        cfg;
  xtag_t                       x_tag;
  logic                        cfg_commit;
  logic                        x_valid;
  x_block_t                    x_sym;
  logic                        phase_valid;
  logic [CARRIER_PHASE_W-1:0]  phase;
  logic                        fine;
  logic                        hold;
  logic signed [PHASE_W-1:0]   freq_word;
  logic                        freq_sat;
  logic                        ev_freq_sat;

  wsc_freq_est #(
    .S(S)
  ) u_dut (
    .clk_i        (clk),
    .rst_ni       (rst_ni),
    .clear_i      (clear),
    .cfg_i        (cfg),
    .x_tag_i      (x_tag),
    .cfg_commit_i (cfg_commit),
    .x_valid_i    (x_valid),
    .x_sym_i      (x_sym),
    .phase_valid_i(phase_valid),
    .phase_i      (phase),
    .fine_i       (fine),
    .hold_i       (hold),
    .freq_word_o  (freq_word),
    .freq_sat_o   (freq_sat),
    .ev_freq_sat_o(ev_freq_sat)
  );

  // ===========================================================================
  // Stimulus knobs, set by the tests between clocks
  // ===========================================================================

  int unsigned pols = NUM_POL;
  int unsigned symbols = S;
  int unsigned line_depth = LINE_DEPTH;

  int unsigned valid_num = 1;
  int unsigned valid_den = 1;
  int          format_fixed = 0;
  real         amplitude = 128.0;
  real         noise = 2.0;

  // Carrier: offset in Hz, drift in Hz per block, Wiener phase per symbol
  real         offset_hz = 0.0;
  real         drift_hz = 0.0;
  real         wiener_sigma = 0.0;

  // Control inputs: fine and auto follow the knobs; hold, commit and soft
  // reset fire with the given rates per 1000 clocks or are forced
  bit          fine_on = 1'b0;
  bit          auto_on = 1'b1;
  int          manual_word = 0;
  bit          hold_on = 1'b0;
  int unsigned hold_rate = 0;
  int unsigned commit_rate = 0;
  int unsigned clear_left = 0;
  int unsigned slip_rate = 0;
  // The layout build takes a quarter of the pairs per block, so its windows
  // are four times longer
  localparam int WINDOW_EXTRA = (S == 4) ? 2 : 0;
  localparam int unsigned CLOCK_SCALE = (S == 4) ? 3 : 1;
  int          window = 4 + WINDOW_EXTRA;
  int          acq_shift = 2;
  int          track_shift = 6;
  int unsigned cfg_rate = 0;

  // ===========================================================================
  // Bench state
  // ===========================================================================

  chandle          model = null;
  blk_rec_t        line[LINE_DEPTH];
  real             theta = 0.0;
  int              phase_slip = 0;

  int              m_x_re[SYMBOL_WORDS];
  int              m_x_im[SYMBOL_WORDS];
  int              m_word;
  int              m_sat;
  int              m_ev_sat;

  bit              comparing = 1'b0;
  longint unsigned clocks_compared = 0;
  longint unsigned blocks_in = 0;
  longint unsigned sat_events = 0;
  longint unsigned word_changes = 0;
  int unsigned     mismatch_clocks = 0;
  int              last_word = 0;
  bit              last_hold = 1'b0;
  bit              last_auto = 1'b1;
  bit              last_clear = 1'b0;
  int              last_manual = 0;

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // Symbols of one block on the carrier; the word in use at the ingress
  // removes 2*FW/2^24 cycles per symbol
  function automatic x_block_t make_x(int format, int word_in_use);
    x_block_t x;
    real      step = offset_hz / BAUD - 2.0 * real'(word_in_use) / 16777216.0;
    for (int k = 0; k < symbols; k++) begin
      for (int p = 0; p < pols; p++) begin
        real a = amplitude * level(format, rng.range(0, levels(format) - 1));
        real b = amplitude * level(format, rng.range(0, levels(format) - 1));
        real w = 2.0 * PI * theta;
        real re = a * $cos(w) - b * $sin(w) + noise * rng.gauss();
        real im = a * $sin(w) + b * $cos(w) + noise * rng.gauss();
        x[p][k].re = X_W'(quantize(re, 2047));
        x[p][k].im = X_W'(quantize(im, 2047));
      end
      theta = theta + step + wiener_sigma * rng.gauss();
    end
    theta = theta - $floor(theta);
    return x;
  endfunction

  function automatic void drive_reset();
    clear       = 1'b0;
    cfg         = '0;
    x_tag       = '0;
    cfg_commit  = 1'b0;
    x_valid     = 1'b0;
    x_sym       = '0;
    phase_valid = 1'b0;
    phase       = '0;
    fine        = 1'b0;
    hold        = 1'b0;
  endfunction

  task automatic drive();
    blk_rec_t now;
    blk_rec_t at_x;
    blk_rec_t at_z;
    if (!rst_ni) begin
      drive_reset();
      return;
    end

    // Configuration, with random moves of the loop fields when asked. The
    // fields are shadowed, so a change arrives with cfg_commit, as in the
    // slice; a commit also comes alone now and then.
    if (rng.chance(cfg_rate, 1000)) window = rng.range(2, 6) + WINDOW_EXTRA;
    if (rng.chance(cfg_rate, 1000)) acq_shift = rng.range(2, 5);
    if (rng.chance(cfg_rate, 1000)) track_shift = rng.range(3, 8);
    cfg_commit = rng.chance(commit_rate, 1000) || cfg.freq_auto != auto_on ||
                 cfg.freq_window != 4'(window) || cfg.freq_acq_shift != FREQ_SHIFT_W'(acq_shift) ||
                 cfg.freq_track_shift != FREQ_SHIFT_W'(track_shift) ||
                 cfg.freq_word != PHASE_W'(manual_word);
    cfg.freq_auto        = auto_on;
    cfg.freq_window      = 4'(window);
    cfg.freq_acq_shift   = FREQ_SHIFT_W'(acq_shift);
    cfg.freq_track_shift = FREQ_SHIFT_W'(track_shift);
    cfg.freq_word        = PHASE_W'(manual_word);
    clear                = (clear_left != 0);
    hold                 = hold_on || rng.chance(hold_rate, 1000);
    fine                 = fine_on;

    // A block enters the emulated ingress with the word held now
    now.valid = rng.chance(valid_num, valid_den) && !clear;
    now.format = (format_fixed >= 0) ? format_fixed : rng.range(0, 2);
    now.theta = theta;
    if (now.valid) begin
      now.x = make_x(now.format, int'(freq_word));
      offset_hz = offset_hz + drift_hz;
      blocks_in++;
    end else begin
      for (int p = 0; p < pols; p++) begin
        for (int k = 0; k < symbols; k++) begin
          now.x[p][k].re = X_W'(rng.range(-2047, 2047));
          now.x[p][k].im = X_W'(rng.range(-2047, 2047));
        end
      end
    end
    for (int i = line_depth - 1; i > 0; i--) line[i] = line[i-1];
    line[0] = now;

    // Butterfly output and carrier output of older blocks
    at_x = line[X_LAT];
    at_z = line[X_LAT + Z_LAT];
    x_valid = at_x.valid;
    x_sym = at_x.x;
    x_tag = '0;
    x_tag.tag.format = format_e'(at_x.format);
    x_tag.tag.format_prev = format_e'(at_x.format);
    x_tag.epoch = EPOCH_W'(rng.range(0, 15));
    if (rng.chance(slip_rate, 1000)) phase_slip = phase_slip + 32;
    phase_valid = at_z.valid;
    phase = at_z.valid ? CARRIER_PHASE_W'(int'($floor(at_z.theta * 128.0 + 0.5)) + phase_slip)
                       : CARRIER_PHASE_W'(rng.range(0, 127));
  endtask

  // ===========================================================================
  // Model step, comparison and checks of the clock
  // ===========================================================================

  function automatic void model_step();
    for (int i = 0; i < SYMBOL_WORDS; i++) begin
      m_x_re[i] = 0;
      m_x_im[i] = 0;
    end
    for (int p = 0; p < pols; p++) begin
      for (int k = 0; k < symbols; k++) begin
        m_x_re[p*SYMBOL_STRIDE+k] = int'(x_sym[p][k].re);
        m_x_im[p*SYMBOL_STRIDE+k] = int'(x_sym[p][k].im);
      end
    end
    wsc_dpi_freq_step(model, int'(rst_ni), int'(clear), int'(cfg.freq_auto),
                      int'(cfg.freq_acq_shift), int'(cfg.freq_track_shift),
                      int'(cfg.freq_window), int'(cfg.freq_word), int'(cfg_commit),
                      int'(x_valid), m_x_re, m_x_im, int'(x_tag.tag.format),
                      int'(phase_valid), int'(phase), int'(fine), int'(hold), m_word, m_sat,
                      m_ev_sat);
  endfunction

  function automatic void compare_model();
    bit bad = 1'b0;
    if (freq_word !== PHASE_W'(m_word)) begin
      bad = 1'b1;
      $display("MISMATCH clock %0d freq_word expected %0d observed %0d", cycle, m_word,
               freq_word);
    end
    if (freq_sat !== 1'(m_sat)) begin
      bad = 1'b1;
      $display("MISMATCH clock %0d freq_sat expected %0d observed %0d", cycle, m_sat, freq_sat);
    end
    if (ev_freq_sat !== 1'(m_ev_sat)) begin
      bad = 1'b1;
      $display("MISMATCH clock %0d ev_freq_sat expected %0d observed %0d", cycle, m_ev_sat,
               ev_freq_sat);
    end
    check_count++;
    clocks_compared++;
    if (bad) begin
      mismatch_clocks++;
      fail($sformatf("clock %0d: model mismatch", cycle));
    end
  endfunction

  // Rules of the loop register that hold without the model: the word never
  // leaves the limit in auto mode, a hold keeps it, manual mode copies the
  // field, soft reset clears it
  function automatic void check_rules();
    int word = int'(freq_word);
    if (last_clear) begin
      check(word == 0 && freq_sat === 1'b0,
            $sformatf("clock %0d: word %0d sat %0b after a soft reset", cycle, word, freq_sat));
    end else if (!last_auto) begin
      check(word == last_manual && freq_sat === 1'b0,
            $sformatf("clock %0d: manual word %0d, field held %0d", cycle, word, last_manual));
    end else begin
      // A manual word may lie beyond the limit and stays until the first step
      if (word != last_word) begin
        check(word <= FREQ_LIMIT && word >= -FREQ_LIMIT,
              $sformatf("clock %0d: step to %0d beyond the limit", cycle, word));
      end
      if (last_hold) begin
        check(word == last_word, $sformatf("clock %0d: word moved from %0d to %0d under hold",
                                           cycle, last_word, word));
      end
    end
    if (ev_freq_sat === 1'b1) sat_events++;
    if (word != last_word) word_changes++;
  endfunction

  longint unsigned trace_from = 0;
  longint unsigned trace_to = 0;

  task automatic evaluate();
    model_step();
    if (cycle >= trace_from && cycle < trace_to) begin
      int st[10];
      wsc_dpi_freq_state(model, st);
      $display("STATE %0d count %0d result %0d (%0d, %0d) step_c %0d %0d fine_count %0d step_f %0d %0d dropped %0d",
               cycle, st[0], st[1], st[2], st[3], st[4], st[5], st[6], st[7], st[8], st[9]);
      $display("TRACE %0d clear %0b commit %0b hold %0b fine %0b auto %0b window %0d acq %0d track %0d x_valid %0b fmt %0d phase_valid %0b phase %0d word %0d model %0d",
               cycle, clear, cfg_commit, hold, fine, cfg.freq_auto, cfg.freq_window,
               cfg.freq_acq_shift, cfg.freq_track_shift, x_valid, x_tag.tag.format, phase_valid,
               phase, freq_word, m_word);
    end
    if (comparing && rst_ni) begin
      compare_model();
      check_rules();
    end
    if (!rst_ni) begin
      comparing = 1'b1;
      clear_left = 0;
      last_clear = 1'b0;
      last_auto = 1'b0;
      last_manual = 0;
      last_word = 0;
      last_hold = 1'b0;
      return;
    end
    last_word = int'(freq_word);
    last_hold = hold && !clear;
    last_auto = cfg.freq_auto;
    last_manual = int'(cfg.freq_word);
    last_clear = clear;
    if (clear) clear_left--;
  endtask

  always @(posedge clk) begin
    #1 drive();
    #4 evaluate();
  end

  `include "wsc_tb_unit_steps.svh"

  // ===========================================================================
  // Steps of the tests
  // ===========================================================================

  function automatic real residual_hz();
    return offset_hz - 2.0 * real'(int'(freq_word)) / 16777216.0 * BAUD;
  endfunction

  task automatic soft_reset(input int unsigned clocks);
    @(posedge clk);
    clear_left = clocks;
    wait_clocks(clocks + 1);
  endtask

  // Runs until the word settles near the offset, then checks the residual
  task automatic pull_in(input real hz, input int unsigned clocks, input real tolerance_hz);
    offset_hz = hz;
    wait_clocks(clocks * CLOCK_SCALE);
    check(residual_hz() < tolerance_hz && residual_hz() > -tolerance_hz,
          $sformatf("offset %0.1f MHz: residual %0.2f MHz after %0d clocks", hz / 1.0e6,
                    residual_hz() / 1.0e6, clocks));
    note($sformatf("offset %0.1f MHz: word %0d, residual %0.3f MHz", hz / 1.0e6, int'(freq_word),
                   residual_hz() / 1.0e6));
  endtask

  task automatic start_test();
    hard_reset(3);
    wait_clocks(2);
  endtask

  task automatic finish_test();
    test_done = 1'b1;
    check(clocks_compared > 0, "no clock was compared");
    check(word_changes > 0, "the word never moved");
    $display("tb_freq %s seed %0d S=%0d T=%0d: %0d checks, %0d clocks compared, %0d blocks in, %0d word changes, %0d saturation events, %0d clocks with mismatches",
             test_name, seed, S, T, check_count, clocks_compared, blocks_in, word_changes,
             sat_events, mismatch_clocks);
    report_verdict("tb_freq", test_name);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  `include "wsc_tb_freq_tests.svh"

  initial begin : main
    if (!$value$plusargs("TEST=%s", test_name)) begin
      $display("TEST FAILED: no +TEST=name given");
      $fatal(1, "no test");
    end
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 400000;
    if (!$value$plusargs("TRACE_FROM=%d", trace_from)) trace_from = 0;
    if (!$value$plusargs("TRACE_TO=%d", trace_to)) trace_to = 0;
    rng = new(seed, 3);
    model = wsc_dpi_freq_new(S);
    if (model == null) begin
      $display("TEST FAILED: the stage model refused S=%0d", S);
      $fatal(1, "no model");
    end
    for (int i = 0; i < LINE_DEPTH; i++) line[i] = '{valid: 1'b0, format: 0, x: '0, theta: 0.0};
    drive_reset();
    $display("tb_freq test %s seed %0d S=%0d T=%0d", test_name, seed, S, T);

    case (test_name)
      "offsets":    test_offsets();
      "saturation": test_saturation();
      "drift":      test_drift();
      "hold":       test_hold();
      "manual":     test_manual();
      "reset_auto": test_reset_auto();
      "fine":       test_fine();
      "random":     test_random();
      "angle_busy": test_angle_busy();
      default: begin
        $display("TEST FAILED: unknown test %s", test_name);
        $fatal(1, "unknown test");
      end
    endcase
    finish_test();
  end

endmodule

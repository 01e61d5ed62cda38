// =============================================================================
// tb_carrier.sv: carrier recovery against the stage model
// =============================================================================

module tb_carrier
  import wsc_pkg::*;
  import wsc_tb_util_pkg::*;
  import wsc_tb_carrier_pkg::*;
#(
  parameter int unsigned S = 16,
  // Taps of the build, only reported, since the carrier recovery has none
  parameter int unsigned T = 11
);

  // Look-ahead in blocks, and the clocks from the butterfly output register
  // to the carrier output and to the short estimate
  localparam int unsigned A          = (16 + S - 1) / S;
  localparam int unsigned Z_LAT      = 12 + A;
  localparam int unsigned SHORT_LAT  = 6;
  localparam int unsigned LINE_DEPTH = 24;
  localparam int unsigned GROUPS     = S / BPS_GROUP;

  typedef xsym_t [NUM_POL-1:0][S-1:0] x_block_t;
  typedef logic [BPS_PHASES-1:0][NUM_POL-1:0][NUM_SELECTED-1:0][5:0] short_dec_t;

  typedef enum int {
    X_UNIFORM,
    X_SYMBOLS
  } x_mode_e;

  typedef struct {
    bit    valid;
    xtag_t tag;
    real   theta;
    bit    track;
  } blk_rec_t;

  // ===========================================================================
  // Clock and reset
  // ===========================================================================

  string           test_name = "";
  int unsigned     seed = 1;
  longint unsigned max_cycles = 60000;
  wsc_tb_rng  rng;

  logic            clk = 1'b0;
  logic            rst_ni = 1'b0;
  longint unsigned cycle = 0;
  bit              test_done = 1'b0;

  // ===========================================================================
  // Unit under test
  // ===========================================================================

  logic                           clear;
  cfg_t                           cfg;
  logic                           x_valid;
  x_block_t                       x_sym;
  xtag_t                          x_tag;
  logic [NUM_SELECTED-1:0][3:0]   sel_slot;
  logic                           z_valid;
  x_block_t                       z_sym;
  xtag_t                          z_tag;
  logic                           zsat;
  logic [CARRIER_PHASE_W-1:0]     phase;
  logic                           short_valid;
  logic [BPS_PHASE_W-1:0]         short_phase;
  short_dec_t                     short_dec;

  wsc_carrier #(
    .S(S)
  ) u_dut (
    .clk_i        (clk),
    .rst_ni       (rst_ni),
    .clear_i      (clear),
    .cfg_i        (cfg),
    .x_valid_i    (x_valid),
    .x_sym_i      (x_sym),
    .x_tag_i      (x_tag),
    .sel_slot_i   (sel_slot),
    .z_valid_o    (z_valid),
    .z_sym_o      (z_sym),
    .z_tag_o      (z_tag),
    .zsat_o       (zsat),
    .phase_o      (phase),
    .short_valid_o(short_valid),
    .short_phase_o(short_phase),
    .short_dec_o  (short_dec)
  );

  // ===========================================================================
  // Stimulus knobs, set by the tests between clocks
  // ===========================================================================

  // Loop bounds held in variables, so that the simulator keeps the loops
  // instead of unrolling them with every call inlined
  int unsigned pols = NUM_POL;
  int unsigned symbols = S;
  int unsigned selected = NUM_SELECTED;
  int unsigned phases = BPS_PHASES;
  int unsigned symbol_words = SYMBOL_WORDS;
  int unsigned dec_words = DEC_WORDS;
  int unsigned line_depth = LINE_DEPTH;

  // Blocks with probability valid_num/valid_den, or bursts of burst_on
  // blocks and burst_off gaps
  int unsigned valid_num = 1;
  int unsigned valid_den = 1;
  int unsigned burst_on = 0;
  int unsigned burst_off = 0;

  x_mode_e     x_mode = X_SYMBOLS;
  int          x_amplitude = 2047;
  int          format_fixed = -1;
  int unsigned tag_mismatch = 0;
  real         amplitude = 128.0;
  real         noise = 3.0;
  real         pol_offset = 0.0;

  // Carrier phase per symbol, with Wiener increments and a frequency offset
  real         theta = 0.0;
  real         wiener_sigma = 0.0;
  real         freq = 0.0;

  // HALF changes with probability half_rate/1000 per clock
  int unsigned half_rate = 0;
  int          half_value = 2;

  int unsigned clear_left = 0;
  bit          clear_first = 1'b0;

  // Blocks whose carrier phase estimate is checked against the channel
  bit          track_check = 1'b0;
  int unsigned track_skip = 0;
  real         track_tolerance = 2.0 * PI / 64.0;

  // ===========================================================================
  // Bench state
  // ===========================================================================

  chandle      model = null;

  blk_rec_t    line[LINE_DEPTH];
  int unsigned burst_count = 0;
  bit          burst_phase = 1'b1;
  real         theta_now = 0.0;

  int          m_x_re[SYMBOL_WORDS];
  int          m_x_im[SYMBOL_WORDS];
  int          m_sel[NUM_SELECTED];
  int          m_z_valid;
  int          m_z_re[SYMBOL_WORDS];
  int          m_z_im[SYMBOL_WORDS];
  int          m_z_format;
  int          m_z_frame_start;
  int          m_z_epoch;
  int          m_zsat;
  int          m_phase;
  int          m_short_valid;
  int          m_short_phase;
  int          m_short_dec[DEC_WORDS];

  bit              comparing = 1'b0;
  longint unsigned blocks_in = 0;
  longint unsigned blocks_compared = 0;
  longint unsigned shorts_compared = 0;
  longint unsigned zsat_blocks = 0;
  bit              expect_zsat = 1'b0;
  longint unsigned tracked[3];
  longint unsigned tracked_close[3];
  int unsigned     mismatch_clocks = 0;
  int unsigned     halves_seen[BPS_HALF_MAX+1];
  int unsigned     formats_seen[3];

  // ===========================================================================
  // Stimulus generation
  // ===========================================================================

  function automatic bit next_valid();
    if (burst_on != 0) begin
      burst_count++;
      if (burst_phase && burst_count > burst_on) begin
        burst_phase = 1'b0;
        burst_count = 1;
      end else if (!burst_phase && burst_count > burst_off) begin
        burst_phase = 1'b1;
        burst_count = 1;
      end
      return burst_phase;
    end
    return rng.chance(valid_num, valid_den);
  endfunction

  // Symbols of one block on the carrier, which advances per symbol
  function automatic x_block_t make_x(int format);
    x_block_t x;
    for (int k = 0; k < symbols; k++) begin
      for (int p = 0; p < pols; p++) begin
        real a = amplitude * level(format, rng.range(0, levels(format) - 1));
        real b = amplitude * level(format, rng.range(0, levels(format) - 1));
        real w = theta + ((p == 1) ? pol_offset : 0.0);
        real re = a * $cos(w) - b * $sin(w) + noise * rng.gauss();
        real im = a * $sin(w) + b * $cos(w) + noise * rng.gauss();
        if (x_mode == X_UNIFORM) begin
          x[p][k].re = X_W'(rng.range(-x_amplitude, x_amplitude));
          x[p][k].im = X_W'(rng.range(-x_amplitude, x_amplitude));
        end else begin
          x[p][k].re = X_W'(quantize(re, 2047));
          x[p][k].im = X_W'(quantize(im, 2047));
        end
      end
      if (k == symbols - BPS_GROUP / 2) theta_now = theta;
      theta = theta + freq + wiener_sigma * rng.gauss();
    end
    return x;
  endfunction

  // ===========================================================================
  // Drive the pins of a clock, one time unit after its edge
  // ===========================================================================

  function automatic void drive_reset();
    clear    = 1'b0;
    cfg      = '0;
    x_valid  = 1'b0;
    x_sym    = '0;
    x_tag    = '0;
    sel_slot = '0;
  endfunction

  task automatic drive();
    bit valid;
    int format;

    if (!rst_ni) begin
      drive_reset();
      return;
    end

    clear = (clear_left != 0);
    valid = next_valid();

    // In a soft reset only the block already in the butterfly output
    // register of its first clock can be present
    if (clear && !clear_first) valid = 1'b0;

    if (rng.chance(half_rate, 1000)) half_value = rng.range(0, BPS_HALF_MAX);
    cfg.bps_half = BPS_HALF_W'(half_value);

    // The format of a block comes from its tag, so the active format is
    // left to move on its own
    cfg.format = format_e'(rng.range(0, 2));

    format = (format_fixed >= 0) ? format_fixed : rng.range(0, 2);
    x_valid = valid;
    x_tag.tag.format = format_e'(format);
    if (rng.chance(tag_mismatch, 1000)) x_tag.tag.format = format_e'((format + 1) % 3);
    x_tag.tag.format_prev = x_tag.tag.format;
    x_tag.tag.format_lane = '0;
    x_tag.tag.frame_start = rng.chance(1, 8);
    x_tag.epoch = EPOCH_W'(rng.range(0, 15));
    if (valid) begin
      x_sym = make_x(format);
    end else begin
      for (int p = 0; p < pols; p++) begin
        for (int k = 0; k < symbols; k++) begin
          x_sym[p][k].re = X_W'(rng.range(-2048, 2047));
          x_sym[p][k].im = X_W'(rng.range(-2048, 2047));
        end
      end
    end
    for (int i = 0; i < selected; i++) sel_slot[i] = 4'(rng.range(0, S - 1));
  endtask

  // ===========================================================================
  // Model step, comparison and the edge that ends the clock
  // ===========================================================================

  localparam int unsigned MAX_DETAIL = 40;

  int unsigned detail_lines = 0;
  string       clock_fields = "";
  int unsigned clock_values = 0;

  function automatic void mismatch(string field, int index, longint expected, longint observed);
    if (detail_lines < MAX_DETAIL) begin
      $display("MISMATCH clock %0d %s[%0d] expected %0d observed %0d", cycle, field, index,
               expected, observed);
    end
    detail_lines++;
    if (field == "z.re" || field == "z.im" || field == "short_dec") begin
      clock_values++;
    end else begin
      clock_fields = {clock_fields, " ", field};
    end
  endfunction

  function automatic void model_step();
    for (int i = 0; i < symbol_words; i++) begin
      m_x_re[i] = 0;
      m_x_im[i] = 0;
    end
    for (int p = 0; p < pols; p++) begin
      for (int k = 0; k < symbols; k++) begin
        m_x_re[p*SYMBOL_STRIDE+k] = int'(x_sym[p][k].re);
        m_x_im[p*SYMBOL_STRIDE+k] = int'(x_sym[p][k].im);
      end
    end
    for (int i = 0; i < selected; i++) m_sel[i] = int'(sel_slot[i]);
    wsc_dpi_carrier_step(model, int'(rst_ni), int'(clear), int'(cfg.bps_half), int'(x_valid),
                         m_x_re, m_x_im, int'(x_tag.tag.format), int'(x_tag.tag.frame_start),
                         int'(x_tag.epoch), m_sel, m_z_valid, m_z_re, m_z_im, m_z_format,
                         m_z_frame_start, m_z_epoch, m_phase, m_short_valid, m_short_phase,
                         m_short_dec);
    m_zsat = wsc_dpi_carrier_zsat(model);
  endfunction

  function automatic void compare_model();
    clock_fields = "";
    clock_values = 0;
    if (z_valid !== 1'(m_z_valid)) mismatch("z_valid", 0, m_z_valid, z_valid);
    if (zsat !== 1'(m_zsat)) mismatch("zsat", 0, m_zsat, zsat);
    if (zsat === 1'b1) zsat_blocks++;
    if (short_valid !== 1'(m_short_valid)) mismatch("short_valid", 0, m_short_valid, short_valid);
    if (z_valid === 1'b1 || m_z_valid != 0) begin
      if (z_tag.tag.format !== format_e'(m_z_format)) mismatch("z_tag.format", 0, m_z_format, z_tag.tag.format);
      if (z_tag.tag.frame_start !== 1'(m_z_frame_start)) begin
        mismatch("z_tag.frame_start", 0, m_z_frame_start, z_tag.tag.frame_start);
      end
      if (z_tag.epoch !== EPOCH_W'(m_z_epoch)) mismatch("z_tag.epoch", 0, m_z_epoch, z_tag.epoch);
      if (phase !== CARRIER_PHASE_W'(m_phase)) mismatch("phase", 0, m_phase, phase);
      for (int p = 0; p < pols; p++) begin
        for (int k = 0; k < symbols; k++) begin
          int w = p * SYMBOL_STRIDE + k;
          if (z_sym[p][k].re !== X_W'(m_z_re[w])) mismatch("z.re", w, m_z_re[w], z_sym[p][k].re);
          if (z_sym[p][k].im !== X_W'(m_z_im[w])) mismatch("z.im", w, m_z_im[w], z_sym[p][k].im);
        end
      end
      blocks_compared++;
    end
    if (short_valid === 1'b1 || m_short_valid != 0) begin
      if (short_phase !== BPS_PHASE_W'(m_short_phase)) begin
        mismatch("short_phase", 0, m_short_phase, short_phase);
      end
      for (int i = 0; i < phases; i++) begin
        for (int p = 0; p < pols; p++) begin
          for (int s = 0; s < selected; s++) begin
            int w = (i * NUM_POL + p) * NUM_SELECTED + s;
            if (short_dec[i][p][s] !== 6'(m_short_dec[w])) begin
              mismatch("short_dec", w, m_short_dec[w], short_dec[i][p][s]);
            end
          end
        end
      end
      shorts_compared++;
    end
    check_count++;
    if (clock_fields != "" || clock_values != 0) begin
      mismatch_clocks++;
      fail($sformatf("clock %0d: model mismatch in fields {%s } and %0d symbol or decision values",
                     cycle, clock_fields, clock_values));
    end
  endfunction

  // Output latencies and tags, without the model
  function automatic void check_latency();
    blk_rec_t z_due = line[Z_LAT-1];
    blk_rec_t short_due = line[SHORT_LAT-1];
    check(z_valid === z_due.valid,
          $sformatf("clock %0d: z_valid_o %0b, x_valid_i %0d clocks earlier gives %0b", cycle,
                    z_valid, Z_LAT, z_due.valid));
    check(short_valid === short_due.valid,
          $sformatf("clock %0d: short_valid_o %0b, x_valid_i %0d clocks earlier gives %0b", cycle,
                    short_valid, SHORT_LAT, short_due.valid));
    if (z_due.valid && z_valid === 1'b1) begin
      check(z_tag === z_due.tag, $sformatf("clock %0d: z_tag_o %h, the block's tag is %h", cycle,
                                           z_tag, z_due.tag));
      if (z_due.track) begin
        real estimate = real'(phase) * PI / 64.0;
        real error = fold_quadrant(estimate - z_due.theta);
        tracked[z_due.tag.tag.format]++;
        if (error < track_tolerance && error > -track_tolerance) begin
          tracked_close[z_due.tag.tag.format]++;
        end
      end
    end
  endfunction

  function automatic void reset_line();
    for (int i = 0; i < line_depth; i++) line[i] = '{valid: 1'b0, tag: '0, theta: 0.0, track: 1'b0};
  endfunction

  task automatic evaluate();
    blk_rec_t now;

    if (!rst_ni) reset_line();
    model_step();
    if (comparing) begin
      compare_model();
      check_latency();
    end
    if (!rst_ni) begin
      comparing = 1'b1;
      clear_left = 0;
      return;
    end

    now = '{valid: x_valid && !clear, tag: x_tag, theta: theta_now,
            track: track_check && track_skip == 0};
    if (now.valid && track_skip != 0) track_skip--;
    if (now.valid) begin
      blocks_in++;
      halves_seen[cfg.bps_half]++;
      formats_seen[x_tag.tag.format]++;
    end
    for (int i = line_depth - 1; i > 0; i--) line[i] = line[i-1];
    line[0] = now;

    clear_first = 1'b0;
    if (clear) begin
      reset_line();
      clear_left--;
    end
  endtask

  always @(posedge clk) begin
    #1 drive();
    #4 evaluate();
  end

  `include "wsc_tb_unit_steps.svh"

  task automatic soft_reset(input int unsigned clocks);
    @(posedge clk);
    clear_left = clocks;
    clear_first = 1'b1;
    wait_clocks(clocks + 1);
  endtask

  task automatic idle(input int unsigned clocks);
    int unsigned saved_num = valid_num;
    int unsigned saved_burst = burst_on;
    valid_num = 0;
    burst_on = 0;
    wait_clocks(clocks);
    valid_num = saved_num;
    burst_on = saved_burst;
  endtask

  task automatic set_bursts(input int unsigned on, input int unsigned off);
    @(posedge clk);
    burst_on = on;
    burst_off = off;
    burst_count = 0;
    burst_phase = 1'b1;
  endtask

  // One block alone gives the output latencies
  task automatic measure_latency();
    longint unsigned x_clock;
    int              z_at = -1;
    int              short_at = -1;
    int unsigned     saved_num = valid_num;
    int unsigned     saved_burst = burst_on;
    valid_num = 0;
    burst_on = 0;
    wait_clocks(Z_LAT + 4);
    @(posedge clk);
    valid_num = 1;
    @(posedge clk);
    valid_num = 0;
    x_clock = cycle - 1;
    for (int d = 1; d < 2 * Z_LAT; d++) begin
      wait_until_clock(x_clock + d);
      @(negedge clk);
      if (z_valid === 1'b1 && z_at < 0) z_at = d;
      if (short_valid === 1'b1 && short_at < 0) short_at = d;
    end
    check(z_at == int'(Z_LAT), $sformatf("z_valid_o %0d clocks after the block, expected %0d",
                                         z_at, Z_LAT));
    check(short_at == int'(SHORT_LAT),
          $sformatf("short_valid_o %0d clocks after the block, expected %0d", short_at,
                    SHORT_LAT));
    note($sformatf("z_valid_o after %0d clocks, short_valid_o after %0d clocks", z_at, short_at));
    valid_num = saved_num;
    burst_on = saved_burst;
  endtask

  task automatic start_test();
    hard_reset(3);
    measure_latency();
  endtask

  task automatic finish_test();
    idle(Z_LAT + 8);
    test_done = 1'b1;
    check(blocks_compared > 0, "no block was compared");
    if (expect_zsat) check(zsat_blocks > 0, "no block saturated a component of Z");
    for (int f = 0; f < 3; f++) begin
      if (tracked[f] != 0) begin
        check(tracked_close[f] * 10 >= tracked[f] * 9,
              $sformatf("format %0d: carrier phase within %0.3f rad of the channel in %0d of %0d blocks",
                        f, track_tolerance, tracked_close[f], tracked[f]));
      end
    end
    $display("blocks compared: %0d (of %0d in), short estimates compared: %0d, Z saturated in %0d",
             blocks_compared, blocks_in, shorts_compared, zsat_blocks);
    $display("blocks per HALF 0..4: %0d %0d %0d %0d %0d, per format: %0d %0d %0d", halves_seen[0],
             halves_seen[1], halves_seen[2], halves_seen[3], halves_seen[4], formats_seen[0],
             formats_seen[1], formats_seen[2]);
    if (tracked[0] + tracked[1] + tracked[2] != 0) begin
      $display("carrier phase within %0.3f rad of the channel per format: %0d of %0d, %0d of %0d, %0d of %0d",
               track_tolerance, tracked_close[0], tracked[0], tracked_close[1], tracked[1],
               tracked_close[2], tracked[2]);
    end
    $display("tb_carrier %s seed %0d S=%0d T=%0d A=%0d: %0d checks, %0d clocks, %0d clocks with mismatches",
             test_name, seed, S, T, A, check_count, cycle, mismatch_clocks);
    report_verdict("tb_carrier", test_name);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  `include "wsc_tb_carrier_tests.svh"

  initial begin : main
    if (!$value$plusargs("TEST=%s", test_name)) begin
      $display("TEST FAILED: no +TEST=name given");
      $fatal(1, "no test");
    end
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 60000;
    rng = new(seed, 2);
    model = wsc_dpi_carrier_new(S);
    if (model == null) begin
      $display("TEST FAILED: the stage model refused S=%0d", S);
      $fatal(1, "no model");
    end
    if (Z_LAT != carrier_lat(S)) begin
      fail($sformatf("package carrier_lat(%0d) = %0d, expected %0d", S, carrier_lat(S),
                     Z_LAT));
    end
    for (int h = 0; h <= BPS_HALF_MAX; h++) halves_seen[h] = 0;
    for (int f = 0; f < 3; f++) begin
      formats_seen[f] = 0;
      tracked[f] = 0;
      tracked_close[f] = 0;
    end
    reset_line();
    drive_reset();
    $display("tb_carrier test %s seed %0d S=%0d T=%0d", test_name, seed, S, T);

    case (test_name)
      "random":       test_random();
      "static_phase": test_static_phase();
      "phase_noise":  test_phase_noise();
      "gaps":         test_gaps();
      "resets":       test_resets();
      default: begin
        $display("TEST FAILED: unknown test %s", test_name);
        $fatal(1, "unknown test");
      end
    endcase
    finish_test();
  end

endmodule

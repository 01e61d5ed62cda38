// =============================================================================
// tb_pilot.sv: pilot unit against the stage model
// =============================================================================

module tb_pilot
  import wsc_pkg::*;
  import wsc_tb_util_pkg::*;
  import wsc_tb_pilot_pkg::*;
#(
  parameter int unsigned S = 16,
  // Taps of the build, only reported, since the pilot unit has none
  parameter int unsigned T = 11
);

  localparam int unsigned FRAME_BLOCKS = FRAME_SYMBOLS / S;
  localparam int unsigned TX_DEPTH     = 2048;
  localparam int unsigned LINE_DEPTH   = 2;

  typedef xsym_t [NUM_POL-1:0][S-1:0] z_block_t;
  typedef logic [NUM_POL-1:0][S-1:0] flags_t;

  // Truth of a block, from the transmitter, for the checks made without the
  // model
  typedef struct {
    bit       valid;
    bit       aligned;
    flags_t   pilot;
    bit       frame_start;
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

  logic          clear;
  cfg_t          cfg;
  logic          z_valid;
  z_block_t      z_sym;
  xtag_t         z_tag;
  logic          op_applied;
  logic          zp_valid;
  z_block_t      zp_sym;
  xtag_t         zp_tag;
  flags_t        zp_pilot;
  pilot_status_t status;
  pilot_events_t events;
  frame_align_t  frame_align;

  wsc_pilot #(
    .S(S)
  ) u_dut (
    .clk_i         (clk),
    .rst_ni        (rst_ni),
    .clear_i       (clear),
    .cfg_i         (cfg),
    .z_valid_i     (z_valid),
    .z_sym_i       (z_sym),
    .z_tag_i       (z_tag),
    .op_applied_i  (op_applied),
    .zp_valid_o    (zp_valid),
    .zp_sym_o      (zp_sym),
    .zp_tag_o      (zp_tag),
    .zp_pilot_o    (zp_pilot),
    .pilot_status_o(status),
    .pilot_events_o(events),
    .frame_align_o (frame_align)
  );

  // ===========================================================================
  // Stimulus knobs, set by the tests between clocks
  // ===========================================================================

  // Loop bounds held in variables, so that the simulator keeps the loops
  int unsigned pols = NUM_POL;
  int unsigned symbols = S;

  // Blocks with probability valid_num/valid_den, or bursts of burst_on
  // blocks and burst_off gaps
  int unsigned valid_num = 1;
  int unsigned valid_den = 1;
  int unsigned burst_on = 0;
  int unsigned burst_off = 0;

  // Transmitter: format, frame number of its first frame and pilots on
  int          format = 1;
  int unsigned first_number = 0;
  bit          pilots_on = 1'b1;

  // Channel per output lane: source polarization, delay in symbols, quarter
  // turns, static angle, and the noise of both lanes in Z units
  int          source[NUM_POL] = '{0, 1};
  int          delay[NUM_POL] = '{0, 0};
  int          turns[NUM_POL] = '{0, 0};
  real         angle[NUM_POL] = '{0.0, 0.0};
  real         noise = 2.0;

  // Amplitude per transmitted polarization: a gain on every symbol, and a
  // sum of x + y over the 56 known pilots of a frame that replaces their
  // corner level when it is not zero
  real         gain[NUM_POL] = '{1.0, 1.0};
  int unsigned pilot_sum[NUM_POL] = '{0, 0};

  // Tag: coefficient epoch, the delay report that the next block carries,
  // the operation strobe and the offset of the control unit's counter
  int unsigned   epoch = 0;
  delay_report_t delay_pending = DELAY_EMPTY;
  bit            op_pulse = 1'b0;
  int unsigned   counter_offset = 0;

  // Format switch of the transmitter and the tags at a transmit index
  int            switch_format = -1;
  longint        switch_at = -1;

  // Configuration fields of the pilot unit
  int unsigned lock_frames = 3;
  int unsigned unlock_frames = 3;
  int unsigned slip_pilots = 2;
  int unsigned dup_frames = 2;
  int unsigned err_thresh = 16;
  int unsigned phase_thresh = 24;

  int unsigned clear_left = 0;
  bit          clear_first = 1'b0;

  // Blocks checked against the transmitter's pilot positions
  bit          truth_check = 1'b1;

  // ===========================================================================
  // Bench state
  // ===========================================================================

  chandle          model = null;

  blk_rec_t        line[LINE_DEPTH];
  int unsigned     burst_count = 0;
  bit              burst_phase = 1'b1;

  // Transmitted symbols, by transmit index modulo TX_DEPTH
  longint unsigned tx_next = 0;
  int              tx_re[NUM_POL][TX_DEPTH];
  int              tx_im[NUM_POL][TX_DEPTH];
  bit              tx_pilot[NUM_POL][TX_DEPTH];

  // Symbols sent since the transmitter started, and the last block's frame
  longint unsigned counter_blocks = 0;
  int unsigned     last_number = 0;

  int              m_z_re[SYMBOL_WORDS];
  int              m_z_im[SYMBOL_WORDS];
  int              m_z_tag[TAG_WORDS];
  int              m_zp_valid;
  int              m_zp_re[SYMBOL_WORDS];
  int              m_zp_im[SYMBOL_WORDS];
  int              m_zp_tag[TAG_WORDS];
  int              m_zp_pilot[SYMBOL_WORDS];
  int              m_status[STATUS_WORDS];
  int              m_events[EVENT_WORDS];
  int              m_align[ALIGN_WORDS];

  bit              comparing = 1'b0;
  longint unsigned blocks_in = 0;
  longint unsigned blocks_compared = 0;
  longint unsigned pilots_seen = 0;
  longint unsigned frame_starts_seen = 0;
  int unsigned     event_count[EVENT_WORDS];
  int unsigned     align_count = 0;
  int unsigned     mismatch_clocks = 0;

  // ===========================================================================
  // Transmitter and channel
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

  // Symbol m of both polarizations: a corner point in the pilot's quadrant,
  // or a random point of the format
  function automatic void transmit(longint unsigned m);
    int          position = int'(m % FRAME_SYMBOLS);
    int unsigned number = (first_number + int'(m / FRAME_SYMBOLS)) & 16'hFFFF;
    int          sent_format = (switch_at >= 0 && longint'(m) >= switch_at) ? switch_format : format;
    int          step = level_step(sent_format);
    int          corner = step * (levels(sent_format) - 1);
    int          slot = int'(m % TX_DEPTH);
    for (int p = 0; p < pols; p++) begin
      tx_pilot[p][slot] = pilots_on && (position % PILOT_SPACING) == 0;
      if (tx_pilot[p][slot]) begin
        int j = position / PILOT_SPACING;
        int q = wsc_pilot_quadrant(p, j, number);
        int level_re = corner;
        int level_im = corner;
        // The sum spread over the 112 components, the first ones a step higher
        if (pilot_sum[p] != 0 && (j < 8 || j >= 16)) begin
          int i = (j < 8) ? j : j - 8;
          int base = int'(pilot_sum[p] / 112);
          int rest = int'(pilot_sum[p] % 112);
          level_re = base + ((i < rest) ? 1 : 0);
          level_im = base + ((i + 56 < rest) ? 1 : 0);
        end
        tx_re[p][slot] = (q == 0 || q == 3) ? level_re : -level_re;
        tx_im[p][slot] = (q == 0 || q == 1) ? level_im : -level_im;
      end else begin
        tx_re[p][slot] = step * (2 * rng.range(0, levels(sent_format) - 1) - levels(sent_format) + 1);
        tx_im[p][slot] = step * (2 * rng.range(0, levels(sent_format) - 1) - levels(sent_format) + 1);
      end
    end
  endfunction

  // Next block of the received stream, with its truth
  function automatic z_block_t make_z(output blk_rec_t rec);
    z_block_t z;
    rec.valid = 1'b1;
    rec.aligned = truth_check;
    rec.pilot = '0;
    rec.frame_start = 1'b0;
    for (int k = 0; k < symbols; k++) begin
      longint unsigned m = tx_next;
      transmit(m);
      tx_next++;
      for (int l = 0; l < pols; l++) begin
        int  slot = int'((m + TX_DEPTH - longint'(delay[l])) % TX_DEPTH);
        real re = gain[source[l]] * real'(tx_re[source[l]][slot]);
        real im = gain[source[l]] * real'(tx_im[source[l]][slot]);
        real w = angle[l] + PI / 2.0 * real'(turns[l]);
        real a = re * $cos(w) - im * $sin(w) + noise * rng.gauss();
        real b = re * $sin(w) + im * $cos(w) + noise * rng.gauss();
        if (m < longint'(delay[l])) begin
          a = noise * rng.gauss();
          b = noise * rng.gauss();
        end
        z[l][k].re = X_W'(quantize(a, 2047));
        z[l][k].im = X_W'(quantize(b, 2047));
      end
      // Truth of lane 0, which the tests keep at the delay of lane 1 while
      // they check it
      if (m >= longint'(delay[0])) begin
        longint unsigned sent = m - longint'(delay[0]);
        for (int o = 0; o < pols; o++) begin
          rec.pilot[o][k] = tx_pilot[source[0]][int'(sent % TX_DEPTH)];
        end
        if (pilots_on && sent % FRAME_SYMBOLS == 0) rec.frame_start = 1'b1;
      end
      if (k == symbols - 1 && m >= longint'(delay[0])) begin
        last_number = (first_number + int'((m - longint'(delay[0])) / FRAME_SYMBOLS)) & 16'hFFFF;
      end
    end
    return z;
  endfunction

  // ===========================================================================
  // Drive the pins of a clock, one time unit after its edge
  // ===========================================================================

  blk_rec_t rec_now;

  function automatic void drive_reset();
    clear   = 1'b0;
    cfg     = '0;
    z_valid = 1'b0;
    op_applied = 1'b0;
    z_sym   = '0;
    z_tag   = '0;
    rec_now = '{valid: 1'b0, aligned: 1'b0, pilot: '0, frame_start: 1'b0};
  endfunction

  task automatic drive();
    bit              valid;
    bit              switching;
    longint unsigned position;

    if (!rst_ni) begin
      drive_reset();
      return;
    end

    clear = (clear_left != 0);
    valid = next_valid();
    if (clear && !clear_first) valid = 1'b0;

    // Other fields of the configuration move at random, since the unit
    // reads only its own and the format
    cfg = '0;
    cfg.format = format_e'(format);
    cfg.llr_scale = NUM_POL * LLR_SCALE_W'(rng.word());
    cfg.pilot_lock_frames = 3'(lock_frames);
    cfg.pilot_unlock_frames = 3'(unlock_frames);
    cfg.pilot_slip_pilots = 3'(slip_pilots);
    cfg.pilot_dup_frames = 3'(dup_frames);
    cfg.pilot_err_thresh = 8'(err_thresh);
    cfg.pilot_phase_thresh = 8'(phase_thresh);

    z_valid = valid;
    op_applied = op_pulse;
    op_pulse = 1'b0;
    position = counter_blocks + counter_offset;
    z_tag.tag.format = format_e'(format);
    z_tag.tag.format_prev = format_e'(format);
    z_tag.tag.format_lane = '0;
    // A switch inside the block starts the new format at its lane
    switching = valid && switch_at >= 0 && longint'(tx_next) + longint'(symbols) > switch_at;
    if (switching) begin
      int lane = (switch_at > longint'(tx_next)) ? int'(switch_at - longint'(tx_next)) : 0;
      z_tag.tag.format = format_e'(switch_format);
      if (lane > 0) begin
        z_tag.tag.format_lane = LANE_W'(lane);
      end else begin
        z_tag.tag.format_prev = format_e'(switch_format);
      end
    end
    z_tag.tag.frame_pos = FRAME_POS_W'(position % FRAME_BLOCKS);
    z_tag.tag.frame_num = FRAME_NUM_W'(position / FRAME_BLOCKS);
    z_tag.tag.frame_start = (position % FRAME_BLOCKS) == 0;
    z_tag.epoch = EPOCH_W'(epoch);
    z_tag.delay = delay_pending;
    if (valid) begin
      z_sym = make_z(rec_now);
      if (!clear) delay_pending = DELAY_EMPTY;
      if (switching) begin
        format = switch_format;
        switch_at = -1;
      end
    end else begin
      rec_now = '{valid: 1'b0, aligned: 1'b0, pilot: '0, frame_start: 1'b0};
      for (int p = 0; p < pols; p++) begin
        for (int k = 0; k < symbols; k++) begin
          z_sym[p][k].re = X_W'(rng.range(-2048, 2047));
          z_sym[p][k].im = X_W'(rng.range(-2048, 2047));
        end
      end
      z_tag = xtag_t'({rng.word(), rng.word()});
    end
  endtask

  // ===========================================================================
  // Model step, comparison and the edge that ends the clock
  // ===========================================================================

  int unsigned max_detail = 40;
  int unsigned detail_lines = 0;
  string       clock_fields = "";
  int unsigned clock_values = 0;

  function automatic void mismatch(string field, int index, longint expected, longint observed);
    if (detail_lines < max_detail) begin
      $display("MISMATCH clock %0d %s[%0d] expected %0d observed %0d", cycle, field, index,
               expected, observed);
    end
    detail_lines++;
    if (field == "zp.re" || field == "zp.im") begin
      clock_values++;
    end else begin
      clock_fields = {clock_fields, " ", field};
    end
  endfunction

  function automatic void model_step();
    for (int i = 0; i < SYMBOL_WORDS; i++) begin
      m_z_re[i] = 0;
      m_z_im[i] = 0;
    end
    for (int p = 0; p < pols; p++) begin
      for (int k = 0; k < symbols; k++) begin
        m_z_re[p*SYMBOL_STRIDE+k] = int'(z_sym[p][k].re);
        m_z_im[p*SYMBOL_STRIDE+k] = int'(z_sym[p][k].im);
      end
    end
    m_z_tag[0] = int'(z_tag.tag.format);
    m_z_tag[1] = int'(z_tag.tag.frame_start);
    m_z_tag[2] = int'(z_tag.epoch);
    m_z_tag[3] = int'(z_tag.tag.frame_pos);
    m_z_tag[4] = int'(z_tag.tag.frame_num);
    // Word 6 is the operation strobe of the clock, which is no tag field
    m_z_tag[5] = delay_word(z_tag.delay);
    m_z_tag[6] = int'(op_applied);
    m_z_tag[7] = int'(z_tag.tag.format_prev);
    m_z_tag[8] = int'(z_tag.tag.format_lane);
    wsc_dpi_pilot_step(model, int'(rst_ni), int'(clear), int'(cfg.pilot_lock_frames),
                       int'(cfg.pilot_unlock_frames), int'(cfg.pilot_slip_pilots),
                       int'(cfg.pilot_dup_frames), int'(cfg.pilot_err_thresh),
                       int'(cfg.pilot_phase_thresh), int'(cfg.format), int'(z_valid), m_z_re,
                       m_z_im, m_z_tag, m_zp_valid, m_zp_re, m_zp_im, m_zp_tag, m_zp_pilot,
                       m_status, m_events, m_align);
  endfunction

  function automatic void compare_model();
    int observed_status[STATUS_WORDS];
    int observed_events[EVENT_WORDS];

    clock_fields = "";
    clock_values = 0;

    if (zp_valid !== 1'(m_zp_valid)) mismatch("zp_valid", 0, m_zp_valid, zp_valid);
    if (zp_valid === 1'b1 || m_zp_valid != 0) begin
      if (zp_tag.tag.format !== format_e'(m_zp_tag[0])) begin
        mismatch("zp_tag.format", 0, m_zp_tag[0], zp_tag.tag.format);
      end
      if (zp_tag.tag.frame_start !== 1'(m_zp_tag[1])) begin
        mismatch("zp_tag.frame_start", 0, m_zp_tag[1], zp_tag.tag.frame_start);
      end
      if (zp_tag.epoch !== EPOCH_W'(m_zp_tag[2])) mismatch("zp_tag.epoch", 0, m_zp_tag[2], zp_tag.epoch);
      if (zp_tag.tag.frame_pos !== FRAME_POS_W'(m_zp_tag[3])) begin
        mismatch("zp_tag.frame_pos", 0, m_zp_tag[3], zp_tag.tag.frame_pos);
      end
      if (zp_tag.tag.frame_num !== FRAME_NUM_W'(m_zp_tag[4])) begin
        mismatch("zp_tag.frame_num", 0, m_zp_tag[4], zp_tag.tag.frame_num);
      end
      if (delay_word(zp_tag.delay) != m_zp_tag[5]) begin
        mismatch("zp_tag.delay", 0, m_zp_tag[5], delay_word(zp_tag.delay));
      end
      for (int p = 0; p < pols; p++) begin
        for (int k = 0; k < symbols; k++) begin
          int w = p * SYMBOL_STRIDE + k;
          if (zp_sym[p][k].re !== X_W'(m_zp_re[w])) mismatch("zp.re", w, m_zp_re[w], zp_sym[p][k].re);
          if (zp_sym[p][k].im !== X_W'(m_zp_im[w])) mismatch("zp.im", w, m_zp_im[w], zp_sym[p][k].im);
          if (zp_pilot[p][k] !== 1'(m_zp_pilot[w])) mismatch("zp_pilot", w, m_zp_pilot[w], zp_pilot[p][k]);
        end
      end
      blocks_compared++;
    end

    observed_status[0] = int'(status.lock);
    observed_status[1] = int'(status.number_valid);
    observed_status[2] = int'(status.swap);
    observed_status[3] = int'(status.quadrant[0]);
    observed_status[4] = int'(status.quadrant[1]);
    observed_status[5] = int'(status.position);
    observed_status[6] = int'(status.wrong_data);
    observed_status[7] = int'(status.phase_ok);
    observed_status[8] = int'(status.frame_num);
    observed_status[9] = int'(status.skew_valid);
    observed_status[10] = int'(status.skew);
    observed_status[11] = int'(status.skew_epoch);
    for (int i = 0; i < STATUS_WORDS; i++) begin
      if (observed_status[i] != m_status[i]) mismatch("status", i, m_status[i], observed_status[i]);
    end

    observed_events[0] = int'(events.lock);
    observed_events[1] = int'(events.unlock);
    observed_events[2] = int'(events.slip);
    observed_events[3] = int'(events.wrong);
    observed_events[4] = int'(events.duplicate);
    for (int i = 0; i < EVENT_WORDS; i++) begin
      if (observed_events[i] != m_events[i]) mismatch("events", i, m_events[i], observed_events[i]);
      if (observed_events[i] != 0) event_count[i]++;
    end

    if (int'(frame_align.valid) != m_align[0]) mismatch("align.valid", 0, m_align[0], frame_align.valid);
    if (frame_align.valid || m_align[0] != 0) begin
      if (int'(frame_align.pos_delta) != m_align[1]) begin
        mismatch("align.pos_delta", 0, m_align[1], frame_align.pos_delta);
      end
      if (int'(frame_align.num_delta) != m_align[2]) begin
        mismatch("align.num_delta", 0, m_align[2], frame_align.num_delta);
      end
      if (int'(frame_align.lane) != m_align[3]) begin
        mismatch("align.lane", 0, m_align[3], frame_align.lane);
      end
    end
    if (frame_align.valid) align_count++;

    check_count++;
    if (clock_fields != "" || clock_values != 0) begin
      mismatch_clocks++;
      fail($sformatf("clock %0d: model mismatch in fields {%s } and %0d symbol values", cycle,
                     clock_fields, clock_values));
    end
  endfunction

  // Latency, and pilot flags and frame starts against the transmitter
  function automatic void check_truth();
    blk_rec_t due = line[0];
    check(zp_valid === due.valid,
          $sformatf("clock %0d: zp_valid_o %0b, z_valid_i one clock earlier gives %0b", cycle,
                    zp_valid, due.valid));
    if (zp_valid !== 1'b1 || !due.valid) return;
    if (zp_pilot != '0) begin
      pilots_seen++;
      if (due.aligned) begin
        check(zp_pilot == due.pilot,
              $sformatf("clock %0d: pilot flags %h, the transmitter's pilots are at %h", cycle,
                        zp_pilot, due.pilot));
        check(zp_tag.tag.frame_start == due.frame_start,
              $sformatf("clock %0d: received frame start %0b, the transmitter's is %0b", cycle,
                        zp_tag.tag.frame_start, due.frame_start));
      end
      if (zp_tag.tag.frame_start) frame_starts_seen++;
    end
  endfunction

  function automatic void reset_line();
    for (int i = 0; i < LINE_DEPTH; i++) begin
      line[i] = '{valid: 1'b0, aligned: 1'b0, pilot: '0, frame_start: 1'b0};
    end
  endfunction

  task automatic evaluate();
    if (!rst_ni) reset_line();
    model_step();
    if (comparing) begin
      compare_model();
      check_truth();
    end
    if (!rst_ni) begin
      comparing = 1'b1;
      clear_left = 0;
      counter_blocks = 0;
      return;
    end

    if (z_valid && !clear) begin
      blocks_in++;
      counter_blocks++;
    end
    for (int i = LINE_DEPTH - 1; i > 0; i--) line[i] = line[i-1];
    line[0] = rec_now;
    line[0].valid = z_valid && !clear;

    clear_first = 1'b0;
    if (clear) begin
      reset_line();
      counter_blocks = 0;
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
    delay_pending = DELAY_EMPTY;
    epoch = 0;
    wait_clocks(clocks + 1);
  endtask

  // A coefficient operation: its strobe in the next clock, a new epoch, and
  // its delay report merged into the one that the next block carries
  function automatic void new_epoch(input bit unknown, input int shift0 = 0, input int shift1 = 0);
    delay_report_t report = DELAY_EMPTY;
    report.op = 1'b1;
    report.unknown = unknown;
    if (!unknown) begin
      report.shift[0] = DELAY_W'(shift0);
      report.shift[1] = DELAY_W'(shift1);
    end
    delay_pending = delay_merge(delay_pending, report);
    epoch = (epoch + 1) % (1 << EPOCH_W);
    op_pulse = 1'b1;
  endfunction

  task automatic idle(input int unsigned clocks);
    int unsigned saved_num = valid_num;
    int unsigned saved_burst = burst_on;
    valid_num = 0;
    burst_on = 0;
    wait_clocks(clocks);
    valid_num = saved_num;
    burst_on = saved_burst;
  endtask

  // Waits for the given number of transmitted frames, whatever the gaps
  task automatic run_frames(input real frames);
    longint unsigned target = tx_next + longint'(frames * real'(FRAME_SYMBOLS));
    while (tx_next < target) @(posedge clk);
  endtask

  task automatic start_test();
    hard_reset(3);
    wait_clocks(2);
  endtask

  task automatic finish_test();
    idle(12);
    test_done = 1'b1;
    check(blocks_compared > 0, "no block was compared");
    $display("blocks compared: %0d (of %0d in), blocks with pilots: %0d, frame starts: %0d",
             blocks_compared, blocks_in, pilots_seen, frame_starts_seen);
    $display("events lock %0d unlock %0d slip %0d wrong %0d duplicate %0d, alignments %0d",
             event_count[0], event_count[1], event_count[2], event_count[3], event_count[4],
             align_count);
    $display("tb_pilot %s seed %0d S=%0d T=%0d: %0d checks, %0d clocks, %0d clocks with mismatches",
             test_name, seed, S, T, check_count, cycle, mismatch_clocks);
    report_verdict("tb_pilot", test_name);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  `include "wsc_tb_pilot_tests.svh"

  initial begin : main
    if (!$value$plusargs("TEST=%s", test_name)) begin
      $display("TEST FAILED: no +TEST=name given");
      $fatal(1, "no test");
    end
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 400000;
    if (!$value$plusargs("DETAIL=%d", max_detail)) max_detail = 40;
    rng = new(seed, 3);
    model = wsc_dpi_pilot_new(S);
    if (model == null) begin
      $display("TEST FAILED: the stage model refused S=%0d", S);
      $fatal(1, "no model");
    end
    for (int i = 0; i < EVENT_WORDS; i++) event_count[i] = 0;
    reset_line();
    drive_reset();
    $display("tb_pilot test %s seed %0d S=%0d T=%0d", test_name, seed, S, T);

    case (test_name)
      "acquire":   test_acquire();
      "slips":     test_slips();
      "phase":     test_phase();
      "epochs":    test_epochs();
      "duplicate": test_duplicate();
      "unlock":    test_unlock();
      "resets":    test_resets();
      "random":    test_random();
      "skew":      test_skew();
      "delays":    test_delays();
      "formats":   test_formats();
      "amplitude": test_amplitude();
      default: begin
        $display("TEST FAILED: unknown test %s", test_name);
        $fatal(1, "unknown test");
      end
    endcase
    finish_test();
  end

endmodule

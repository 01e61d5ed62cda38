// =============================================================================
// wsc_tb_tests_ops.svh: format windows, held commits and delay reports
// =============================================================================

  // ===========================================================================
  // Helpers
  // ===========================================================================

  localparam logic [31:0] STATUS_FRAME_HOLD = 32'h0100_0000;
  localparam int unsigned PAIR_SWITCH_FORMATS[6] = '{1, 2, 0, 2, 1, 0};
  localparam int unsigned PAIR_SPACING = 3;
  localparam int unsigned PAIR_WINDOW = 5;
  // Clocks from the slice output of a block to the SNR write of the window
  // that it ends
  localparam int unsigned SNR_OUTPUT_LAG = 7;
  localparam int unsigned RUN_SWITCHES = 50;
  localparam int unsigned RUN_SPACING = 2;
  localparam int unsigned HOLD_LOADS = 128;

  // Automatic LLR scale of a format at an SNR code
  function automatic int auto_scale(input int unsigned format, input int unsigned code);
    real k = (format == 0) ? 1536.0 / 273.0 : (format == 1) ? 1536.0 / 600.0 : 1536.0 / 1260.0;
    int  value = int'($floor(k * $pow(10.0, real'(code) / 40.0) + 0.5));
    return (value > 255) ? 255 : value;
  endfunction

  // Clock of every SNR result of the model, noted at the falling edge
  longint unsigned snr_write_clock = 0;
  int unsigned     snr_writes = 0;

  always @(negedge clk) begin
    int unsigned count;
    if (rst_ni) begin
      count = int'(wsc_dpi_snr_writes(u_sb.model));
      if (count != snr_writes) begin
        snr_writes = count;
        snr_write_clock = cycle;
      end
    end
  end

  // Frame number of the boundary at which the last commit applied, read
  // within a frame after it
  task automatic applied_frame(output logic [15:0] frame);
    logic [31:0] data;
    rd(REG_FRAME, data);
    frame = (data[24:16] == 9'd0) ? data[15:0] - 16'd1 : data[15:0];
  endtask

  // Polls STATUS every two blocks until the pending commit is applied; the
  // commit must stay pending while FRAME_HOLD is set
  task automatic commit_after_hold(input int unsigned frames, input string what,
                                   output logic [15:0] frame);
    logic [31:0]     status;
    logic [31:0]     held = 32'h0;
    longint unsigned limit = u_src.blocks_sent + longint'(frames) * FRAME_BLOCKS;
    rd(REG_STATUS, status);
    while (status[2] == 1'b1 && u_src.blocks_sent < limit) begin
      held = status & STATUS_FRAME_HOLD;
      wait_blocks(2);
      @(posedge clk);
      rd(REG_STATUS, status);
    end
    check(status[2] == 1'b0, {what, ": commit never applied"});
    check(held == 32'h0, {what, ": commit applied while the frame was held"});
    applied_frame(frame);
  endtask

  // Frame of the first boundary of the counter from the next block on
  function automatic logic [15:0] next_boundary(input logic [31:0] frame_reg);
    return (frame_reg[24:16] == 9'd0) ? frame_reg[15:0] : frame_reg[15:0] + 16'd1;
  endfunction

  // A set with the main tap of row p at taps[p] on polarization p, row 1
  // turned by the angle in degrees
  task automatic stage_turned_rows(input int tap0, input int tap1, input real degrees);
    for (int i = 0; i < COEF_WORDS; i++) begin
      int          p = i / (2 * T);
      int          q = (i / T) % 2;
      int          t = i % T;
      logic [31:0] word = 32'h0;
      if (p == 0 && q == 0 && t == tap0) word = 32'h400;
      if (p == 1 && q == 1 && t == tap1) begin
        word = {4'h0, 12'(int'($floor(1024.0 * $sin(degrees * DEGREE) + 0.5))), 4'h0,
                12'(int'($floor(1024.0 * $cos(degrees * DEGREE) + 0.5)))};
      end
      wr(REG_COEF_STAGE + 12'(4 * i), word);
    end
  endtask

  // ===========================================================================
  // fmt_pairs
  // ===========================================================================

  // Six switches in SEQ_TRACK with the automatic LLR scale, one for every
  // ordered pair of formats, each at a frame number chosen by the emulated
  // transmitter. Every switch lands at the received frame start, with no
  // wrong-data event, no change of the sequencer state and no bit error at
  // 35 dB, where the monitor reads about 26 dB.
  // The SNR window restarts at the switch: the first result after it is
  // written 2^SNR_WINDOW blocks after the switch block, and its scale is
  // that of the new format.
  task automatic test_fmt_pairs();
    logic [31:0]     data;
    logic [31:0]     status;
    logic [31:0]     wrong;
    logic [31:0]     moves;
    logic [15:0]     first_switch;
    int unsigned     first = rng.range(0, 65535);
    int unsigned     lane;
    int unsigned     from = 0;
    longint unsigned changes;
    longint unsigned out_clock;
    int unsigned     writes;
    real             mismatch;
    link_t           link;

    max_cycles = 64'd200000 + 64'd80 * FRAME_BLOCKS;
    start_test();
    u_blocks.check_starts = 1'b1;
    wr(REG_MON, 32'h10 | PAIR_WINDOW);
    first_switch         = 16'(first + 40);
    link                 = link_default();
    link.format          = 0;
    link.jones           = 1;
    link.snr_db          = 35.0;
    link.first_frame     = first;
    link.switch_frame    = first_switch;
    link.switch_format   = PAIR_SWITCH_FORMATS[0];
    link.switch_every    = PAIR_SPACING;
    link.switch_later    = '{PAIR_SWITCH_FORMATS[1], PAIR_SWITCH_FORMATS[2],
                             PAIR_SWITCH_FORMATS[3]};
    link.switch_last     = '{PAIR_SWITCH_FORMATS[4], PAIR_SWITCH_FORMATS[5]};
    link.delay           = rng.range(0, S - 1);
    acquire_link(link, "acquisition");
    wait_pilot(PILOT_RESOLVED, PILOT_RESOLVED, 12, "lock in SEQ_TRACK", data);
    lane = data[8+:$clog2(S)];
    wait_realigned("before the first commit");
    rd(REG_FRAME, data);
    note($sformatf("frame start at lane %0d, frame %0d, first switch at frame %0d", lane,
                   data[15:0], first_switch));
    check(16'(first_switch - data[15:0]) > 1 && 16'(first_switch - data[15:0]) < 16'h8000,
          "first switch frame already near or passed after the acquisition");

    wsc_chan_config(link_chan, "align_after", wsc_chan_stat(link_chan, "blocks_out") * real'(S));
    mismatch = wsc_chan_stat(link_chan, "format_mismatch");
    rd(REG_CNT_WRONG, wrong);
    rd(REG_CNT_SEQ, moves);

    for (int n = 0; n < 6; n++) begin
      int unsigned to = PAIR_SWITCH_FORMATS[n];
      logic [15:0] frame = 16'(first_switch + n * PAIR_SPACING);
      string       what = $sformatf("switch %0d from format %0d to %0d", n, from, to);
      changes = u_blocks.format_changes;
      if (n == 0) wait_frame_number(frame - 16'd2, what);
      wr(REG_FORMAT, 32'(to));
      wr(REG_COMMIT, {frame, 16'h0003});
      wait_commit_applied(2 * PAIR_SPACING, what);
      rd(REG_STATUS, status);
      check_eq({what, ": active format"}, status[17:16], to);

      // The switch block at the output, then the first result after it
      while (u_blocks.format_changes == changes) @(negedge clk);
      out_clock = cycle;
      expect_switch(changes, lane, to, what);
      writes = snr_writes;
      while ((snr_writes == writes || snr_write_clock < out_clock + SNR_OUTPUT_LAG) &&
             cycle < out_clock + 4 * FRAME_BLOCKS) begin
        @(negedge clk);
      end
      check_eq({what, ": clock of the first SNR result after the switch at the output"},
               snr_write_clock - out_clock, (64'd1 << PAIR_WINDOW) - 1 + SNR_OUTPUT_LAG);
      @(posedge clk);
      rd(REG_SNR, data);
      note($sformatf("%s: first full window SNR %0d and %0d quarter dB, scales %0d and %0d", what,
                     data[7:0], data[15:8], auto_scale(to, data[7:0]), auto_scale(to, data[15:8])));
      check(data[31] == 1'b1, {what, ": SNR not valid"});
      check(data[7:0] >= 8'(4 * 20) && data[15:8] >= 8'(4 * 20), $sformatf(
            "%s: SNR %0d and %0d quarter dB of the first window of the new format, link at 35 dB",
            what, data[7:0], data[15:8]));
      expect_reg(REG_CNT_WRONG, wrong, '1, {what, ": wrong data"});
      expect_reg(REG_CNT_SEQ, moves, '1, {what, ": sequencer left SEQ_TRACK"});
      from = to;
    end

    wait_blocks(2 * FRAME_BLOCKS);
    expect_clean(mismatch, 1'b1, "after the last switch");
    check(wsc_chan_stat(link_chan, "block_format") == 0.0, "transmitter did not switch back");
    expect_reg(REG_STATUS, seq_field(SEQ_TRACK), STATUS_SEQ_MASK, "still in SEQ_TRACK");
    u_blocks.check_starts = 1'b0;
    link_stop();
  endtask

  // ===========================================================================
  // fmt_run, fmt_run_low
  // ===========================================================================

  // RUN_SWITCHES switches between QPSK and 16-QAM in SEQ_TRACK, one every
  // RUN_SPACING frames, each committed for the transmitter's frame: no
  // wrong-data event, no move of the sequencer, and every symbol demapped in
  // the format it was sent in.
  // fmt_run takes the link at the SNR of a 16-QAM BER of 1e-3, the lowest
  // operating SNR of the higher format. fmt_run_low takes it at the QPSK
  // point, where the 16-QAM frames cannot be decoded and fail the pilot
  // check, and is kept on the known-issues list.
  task automatic test_fmt_run(int unsigned snr_format);
    logic [31:0]     data;
    logic [31:0]     wrong;
    logic [31:0]     moves;
    logic [15:0]     first_switch;
    int unsigned     first = rng.range(0, 65535);
    int unsigned     lane;
    longint unsigned changes;
    real             mismatch;
    link_t           link;

    max_cycles = 64'd200000 + 64'd160 * FRAME_BLOCKS;
    start_test();
    u_blocks.check_starts = 1'b1;
    wr(REG_MON, 32'h18);
    first_switch         = 16'(first + 40);
    link                 = link_default();
    link.format          = 0;
    link.jones           = 1;
    link.snr_db          = snr_for_ber(snr_format, 1.0e-3);
    link.first_frame     = first;
    link.switch_frame    = first_switch;
    link.switch_format   = 1;
    link.switch_every    = RUN_SPACING;
    link.switch_later    = '{0, -1, -1};
    link.switch_repeat   = 1'b1;
    link.delay           = rng.range(0, S - 1);
    acquire_link(link, "acquisition");
    wait_pilot(PILOT_RESOLVED, PILOT_RESOLVED, 12, "lock in SEQ_TRACK", data);
    lane = data[8+:$clog2(S)];
    wait_realigned("before the first commit");
    rd(REG_FRAME, data);
    note($sformatf("%.2f dB, frame start at lane %0d, frame %0d, first switch at frame %0d",
                   link.snr_db, lane, data[15:0], first_switch));
    check(16'(first_switch - data[15:0]) > 1 && 16'(first_switch - data[15:0]) < 16'h8000,
          "first switch frame already near or passed after the acquisition");

    wsc_chan_config(link_chan, "align_after", wsc_chan_stat(link_chan, "blocks_out") * real'(S));
    mismatch = wsc_chan_stat(link_chan, "format_mismatch");
    rd(REG_CNT_WRONG, wrong);
    rd(REG_CNT_SEQ, moves);

    for (int n = 0; n < RUN_SWITCHES; n++) begin
      int unsigned to = (n % 2 == 0) ? 1 : 0;
      logic [15:0] frame = 16'(first_switch + n * RUN_SPACING);
      string       what = $sformatf("switch %0d to format %0d at frame %0d", n, to, frame);
      changes = u_blocks.format_changes;
      if (n == 0) wait_frame_number(frame - 16'd2, what);
      wr(REG_FORMAT, 32'(to));
      wr(REG_COMMIT, {frame, 16'h0003});
      wait_commit_applied(2 * RUN_SPACING, what);
      while (u_blocks.format_changes == changes) @(negedge clk);
      expect_switch(changes, lane, to, what);
    end

    wait_blocks(FRAME_BLOCKS);
    rd(REG_CNT_WRONG, data);
    note($sformatf("%0d switches: %0d wrong-data events, %0.0f symbols in another format",
                   RUN_SWITCHES, data - wrong,
                   wsc_chan_stat(link_chan, "format_mismatch") - mismatch));
    check_eq("wrong-data events over the switches", data - wrong, 0);
    expect_reg(REG_CNT_SEQ, moves, '1, "sequencer moves over the switches");
    expect_reg(REG_STATUS, seq_field(SEQ_TRACK), STATUS_SEQ_MASK, "still in SEQ_TRACK");
    check(wsc_chan_stat(link_chan, "format_mismatch") == mismatch, $sformatf(
          "%0.0f symbols demapped in another format than sent",
          wsc_chan_stat(link_chan, "format_mismatch") - mismatch));
    u_blocks.check_starts = 1'b0;
    link_stop();
  endtask

  // ===========================================================================
  // fmt_search
  // ===========================================================================

  // A search of two frames of pairs started by FLS_CMD half a frame before
  // a switch from QPSK to 16-QAM at a target frame: the sums restart at the
  // first pair of the new format, so the search ends at least K blocks
  // after the switch block entered, and the frames on both sides are clean
  task automatic test_fmt_search();
    logic [31:0]     data;
    logic [15:0]     target;
    int unsigned     first = rng.range(0, 65535);
    int unsigned     pairs = 2 * FRAME_BLOCKS;
    int unsigned     lane;
    longint unsigned changes;
    longint unsigned start_clock;
    longint unsigned switch_clock;
    longint unsigned done_clock;
    real             mismatch;
    link_t           link;

    start_test();
    u_blocks.check_starts = 1'b1;
    wr(REG_FLS, {16'd256, 16'(pairs)});
    quiet_slice(0);
    target             = 16'(first + 10);
    link               = link_default();
    link.format        = 0;
    link.snr_db        = 30.0;
    link.first_frame   = first;
    link.switch_frame  = target;
    link.switch_format = 1;
    link.delay         = rng.range(0, S - 1);
    link_start(link);
    wait_pilot(PILOT_RESOLVED, PILOT_RESOLVED, 12, "lock", data);
    lane = data[8+:$clog2(S)];
    wait_realigned("before the commit");
    wsc_chan_config(link_chan, "align_after", wsc_chan_stat(link_chan, "blocks_out") * real'(S));
    mismatch = wsc_chan_stat(link_chan, "format_mismatch");
    changes  = u_blocks.format_changes;
    wr(REG_FORMAT, 32'h1);
    wr(REG_COMMIT, {target, 16'h0003});

    // Start half a frame before the boundary of the target frame
    wait_frame_number(target - 16'd1, "search start");
    wait_blocks(FRAME_BLOCKS / 2);
    @(posedge clk);
    wr(REG_FLS_CMD, 32'h1);
    start_clock = cycle;
    wait_commit_applied(4, "switch during the search");
    switch_clock = cycle;
    rd(REG_FLS_CMD, data);
    check(data[0] == 1'b1, "search no longer running after the switch");

    do begin
      wait_blocks(4);
      @(posedge clk);
      rd(REG_FLS_CMD, data);
    end while (data[0] == 1'b1 && cycle < switch_clock + 4 * pairs);
    done_clock = cycle;
    note($sformatf("search started at clock %0d, switch committed by clock %0d, done by %0d, FLS_CMD 0x%08h",
                   start_clock, switch_clock, done_clock, data));
    check(data[0] == 1'b0, "search never completed after the switch");
    check(done_clock >= switch_clock + pairs - 16, $sformatf(
          "search done %0d clocks after the switch, fewer than its %0d pairs",
          done_clock - switch_clock, pairs));
    check(done_clock <= switch_clock + pairs + 128, $sformatf(
          "search done %0d clocks after the switch, far more than its %0d pairs",
          done_clock - switch_clock, pairs));
    check(data[21:16] < 6'd32, "best offset outside the 32 of 16-QAM");

    wait_clocks(L + 4);
    expect_switch(changes, lane, 1, "switch during the search");
    wait_blocks(FRAME_BLOCKS);
    expect_clean(mismatch, 1'b1, "switch during the search");
    expect_reg(REG_CNT_WRONG, 32'h0, '1, "no wrong data");
    u_blocks.check_starts = 1'b0;
    link_stop();
  endtask

  // ===========================================================================
  // commit_lock
  // ===========================================================================

  // One lane: a commit written in the clock range between frame lock and
  // the realignment of the counter. The target commit names a frame that
  // the free-running counter has passed, and the next-boundary commit has
  // the free-running boundaries to land on; both wait for the realignment
  // and land at the received frame start, the target at its frame and the
  // other at the first boundary of the realigned counter.
  task automatic lock_window_lane(input int unsigned delay, input bit at_frame,
                                  output int unsigned lane);
    logic [31:0]     data;
    logic [31:0]     status;
    logic [15:0]     target;
    logic [15:0]     expected;
    logic [15:0]     frame;
    int unsigned     first = rng.range(16'h8000, 16'hFF00);
    longint unsigned changes;
    longint unsigned limit;
    real             mismatch;
    string           what;
    link_t           link;

    what   = $sformatf("delay %0d %s commit", delay, at_frame ? "target" : "next-boundary");
    target = 16'(first + 9);
    limit  = u_src.blocks_sent + 16 * FRAME_BLOCKS;
    wr(REG_CTRL, 32'h5);
    wr(REG_FORMAT, 32'h0);
    commit_next();
    wr(REG_CTRL, 32'h4);

    link             = link_default();
    link.format      = 0;
    link.snr_db      = 35.0;
    link.first_frame = first;
    link.delay       = delay;
    if (at_frame) begin
      link.switch_frame  = target;
      link.switch_format = 1;
    end
    link_start(link);
    wait_pilot(PILOT_LOCK, PILOT_LOCK, 12, {what, ": lock"}, data);
    check(data[1] == 1'b0, {what, ": frame number already valid, the window after lock was missed"});
    expect_reg(REG_STATUS, STATUS_FRAME_HOLD, STATUS_FRAME_HOLD, {what, ": frame held from lock"});
    rd(REG_FRAME, data);
    check(at_frame == 1'b0 || 16'(data[15:0] - target) < 16'h8000, $sformatf(
          "%s: free-running frame %0d has not passed target %0d", what, data[15:0], target));

    wsc_chan_config(link_chan, "align_after", wsc_chan_stat(link_chan, "blocks_out") * real'(S));
    mismatch = wsc_chan_stat(link_chan, "format_mismatch");
    changes  = u_blocks.format_changes;
    wr(REG_FORMAT, 32'h1);
    if (at_frame) wr(REG_COMMIT, {target, 16'h0003});
    else commit_next();

    // Realignment: the first boundary of the realigned counter
    do begin
      wait_blocks(2);
      @(posedge clk);
      rd(REG_STATUS, status);
      rd(REG_PILOT_STAT, data);
    end while (status[24] == 1'b1 && status[2] == 1'b1 && u_src.blocks_sent < limit);
    check(status[2] == 1'b1, {what, ": commit applied before the realignment"});
    check(status[24] == 1'b0, {what, ": frame still held"});
    lane = data[8+:$clog2(S)];
    rd(REG_FRAME, data);
    expected = at_frame ? target : next_boundary(data);
    commit_after_hold(12, what, frame);
    check_eq({what, ": frame of the commit"}, frame, expected);
    wait_clocks(L + 4);
    expect_switch(changes, lane, 1, what);
    if (at_frame) begin
      wait_blocks(FRAME_BLOCKS);
      expect_clean(mismatch, 1'b1, what);
    end
    link_stop();
  endtask

  task automatic test_commit_lock();
    int unsigned lanes = run_lanes();
    int unsigned first_delay = ((seed - 1) * lanes) % S;
    int unsigned offset = 0;
    int unsigned lane;

    start_test();
    u_blocks.check_starts = 1'b1;
    quiet_slice(0);
    for (int unsigned i = 0; i < lanes; i++) begin
      int unsigned delay = (first_delay + i) % S;
      lock_window_lane(delay, ((i + seed) % 2) == 1, lane);
      if (i == 0) offset = (lane + S - delay) % S;
      check_eq($sformatf("lane of the frame start at delay %0d", delay), lane, (delay + offset) % S);
    end
    u_blocks.check_starts = 1'b0;
  endtask

  // ===========================================================================
  // commit_los
  // ===========================================================================

  // Staged identity, short acquisition steps and a short loss detector
  task automatic quick_start(input int unsigned format);
    wr(REG_CTRL, 32'hF);
    stage_rows(CENTRE_TAP, 0, CENTRE_TAP, 1);
    wr(REG_ACQ_CMA, {16'(1024 / S), 16'(1024 / S)});
    wr(REG_ACQ_DPC, {16'(1024 / S), 16'(2048 / S)});
    wr(REG_ACQ_HUNT, {8'h0, 4'd15, 4'd2, 16'(8192 / S)});
    wr(REG_LOS_TIME, (32'(SWITCH_RESUME) << 16) | 32'(SWITCH_DEBOUNCE));
    wr(REG_FORMAT, 32'(format));
    commit_next();
    wr(REG_CTRL, 32'hE);
  endtask

  // One lane: tracking, then a loss of signal during which a next-boundary
  // commit is written. The commit waits until the sequencer is back in
  // SEQ_TRACK and the frame is no longer held (a relock after the loss holds
  // it until the realignment), and lands at the first boundary after that.
  task automatic los_commit_lane(input int unsigned delay, output int unsigned lane);
    logic [31:0]     data;
    logic [31:0]     status;
    logic [15:0]     expected;
    logic [15:0]     frame;
    longint unsigned changes;
    longint unsigned limit;
    string           what;
    link_t           link;

    what = $sformatf("delay %0d", delay);
    quick_start(0);
    link        = link_default();
    link.format = 0;
    link.snr_db = 25.0;
    link.delay  = delay;
    link_start(link);
    wait_seq(SEQ_TRACK, 2 * ACQUIRE_SYMBOLS / S, {what, ": tracking"});
    wait_pilot(PILOT_RESOLVED, PILOT_RESOLVED, 4, {what, ": lock"}, data);
    lane = data[8+:$clog2(S)];
    wait_realigned({what, ": before the loss"});

    mute_until_los(what);
    changes = u_blocks.format_changes;
    wr(REG_FORMAT, 32'h1);
    commit_next();
    expect_reg(REG_STATUS, STATUS_FRAME_HOLD | 32'h4, STATUS_FRAME_HOLD | 32'h4,
               {what, ": commit pending and frame held in the loss"});
    wait_blocks(FRAME_BLOCKS / 2);
    wsc_chan_config(link_chan, "mute", 0.0);

    // Back in SEQ_TRACK and the hold over, with the commit still pending
    limit = u_src.blocks_sent + 20 * FRAME_BLOCKS;
    do begin
      wait_blocks(2);
      @(posedge clk);
      rd(REG_STATUS, status);
      if ((status & STATUS_SEQ_MASK) != seq_field(SEQ_TRACK)) begin
        check(status[2] == 1'b1, {what, ": commit applied before the sequencer confirmed lock"});
        check(status[24] == 1'b1, {what, ": frame not held before the sequencer confirmed lock"});
      end
    end while (status[24] == 1'b1 && status[2] == 1'b1 && u_src.blocks_sent < limit);
    check((status & STATUS_SEQ_MASK) == seq_field(SEQ_TRACK), {what, ": SEQ_TRACK not reached"});
    check(status[2] == 1'b1, {what, ": commit applied while the frame was held"});
    rd(REG_FRAME, data);
    expected = next_boundary(data);
    commit_after_hold(4, what, frame);
    check_eq({what, ": frame of the commit"}, frame, expected);
    wait_clocks(L + 4);
    expect_switch(changes, lane, 1, what);
    expect_reg(REG_EVENT, 32'h1 << EV_LOS_SET, 32'h1 << EV_LOS_SET, {what, ": LOS declared"});
    link_stop();
  endtask

  task automatic test_commit_los();
    int unsigned lanes = run_lanes();
    int unsigned first_delay = ((seed - 1) * lanes) % S;
    int unsigned lane;

    max_cycles = 64'd100000 + 64'(lanes) * 40 * FRAME_BLOCKS;
    start_test();
    u_blocks.check_starts = 1'b1;
    for (int unsigned i = 0; i < lanes; i++) begin
      los_commit_lane((first_delay + i) % S, lane);
    end
    u_blocks.check_starts = 1'b0;
  endtask

  // ===========================================================================
  // load_offcentre
  // ===========================================================================

  // Tracking on a centred set, then a software load of a set with both main
  // taps one symbol later. The load is an unknown change: frame lock drops
  // with one UNLOCK event and no wrong data, the hunt runs again and finds
  // the pilots one symbol later, and the slice tracks with the transmitted
  // assignment and quadrants.
  task automatic test_load_offcentre();
    logic [31:0] data;
    logic [31:0] lock_before;
    skew_start(CENTRE_TAP, 0, CENTRE_TAP, 1, 1'b1, 0.0);
    wait_seq(SEQ_TRACK, 2 * ACQUIRE_SYMBOLS / S, "tracking before the load");
    wait_pilot(PILOT_RESOLVED, PILOT_RESOLVED, 4, "lock before the load", lock_before);
    wr(REG_EVENT, 32'hFFFF_FFFF);
    wr(REG_CNT_UNLOCK, 32'h0);
    wr(REG_CNT_WRONG, 32'h0);
    u_sb.suspend_centre_check("the loaded set has both main taps a symbol off the centre tap");
    stage_rows(CENTRE_TAP + 2, 0, CENTRE_TAP + 2, 1);
    wr(REG_COEF_CMD, 32'h1);
    wait_clocks(4);
    expect_reg(REG_CNT_LOAD, 32'h2, '1, "load applied");
    wait_clocks(2 * L);
    expect_reg(REG_CNT_UNLOCK, 32'h1, '1, "frame lock dropped by the load");
    wait_seq(SEQ_TRACK, 2 * ACQUIRE_SYMBOLS / S, "tracking after the load");
    wait_pilot(PILOT_RESOLVED, PILOT_RESOLVED, 4, "lock after the load", data);
    check_eq("pilot position after the load, one symbol later", data[12:8],
             (lock_before[12:8] + 1) % 32);
    link_count_clean(2, "after the load", 1.0e-4);
    expect_reg(REG_CNT_WRONG, 32'h0, '1, "no wrong data after the load");
    expect_reg(REG_CNT_UNLOCK, 32'h1, '1, "one loss of lock");
    link_stop();
  endtask

  // ===========================================================================
  // reinit_dgd
  // ===========================================================================

  // Both rows staged on X on a channel with half a symbol of DGD: the
  // singularity check re-initializes the set, which mirrors row 0 into row
  // 1 and moves output 1 by a delay the pilot unit cannot know. The hunt
  // starts again, and the slice tracks with the transmitted assignment and
  // quadrants, with no shift applied on a report of an older epoch.
  task automatic test_reinit_dgd();
    logic [31:0] data;
    logic [31:0] reinits;
    skew_start(CENTRE_TAP, 0, CENTRE_TAP, 0, 1'b1, 0.5);
    wait_seq(SEQ_TRACK, 2 * ACQUIRE_SYMBOLS / S, "tracking after the re-initialization");
    rd(REG_CNT_REINIT, reinits);
    check(reinits >= 32'h1, "no re-initialization of the duplicate set");
    wait_pilot(PILOT_RESOLVED, PILOT_RESOLVED, 4, "lock after the re-initialization", data);
    check(data[2] == 1'b0, "outputs exchanged on an unswapped channel");
    link_count_clean(2, "after the re-initialization", 1.0e-4);
    expect_reg(REG_STATUS, seq_field(SEQ_TRACK), STATUS_SEQ_MASK, "still in SEQ_TRACK");
    check_eq("shifts applied on a report of an older epoch", stale_shifts, 0);
    note($sformatf("%0d re-initializations, %0d shifts", reinits, shifts_seen));
    link_stop();
  endtask

  // ===========================================================================
  // los_loads
  // ===========================================================================

  // Tracking, then a loss of signal from an idle input, during which
  // HOLD_LOADS software loads of a set with both main taps one symbol later
  // are applied, twice the 64 values of the epoch. The first block after the
  // loss reports the unknown change, so frame lock drops, the pilots are
  // found one symbol later and confirm lock in SEQ_RESUME.
  task automatic test_los_loads();
    logic [31:0] data;
    logic [31:0] lock_before;
    logic [31:0] status;
    logic [31:0] loads;
    longint unsigned limit;
    skew_start(CENTRE_TAP, 0, CENTRE_TAP, 1, 1'b1, 0.0);
    wr(REG_GAP_LIMIT, 32'd64);
    wr(REG_LOS_TIME, (32'(SWITCH_RESUME) << 16) | 32'(SWITCH_DEBOUNCE));
    wr(REG_ACQ_HUNT, {8'h0, 4'd15, 4'd2, 16'(8192 / S)});
    commit_next();
    wait_seq(SEQ_TRACK, 2 * ACQUIRE_SYMBOLS / S, "tracking before the loss");
    wait_pilot(PILOT_RESOLVED, PILOT_RESOLVED, 4, "lock before the loss", lock_before);
    expect_reg(REG_GAP_LIMIT + ACTIVE_OFFSET, 32'd64, '1, "short gap limit active");
    u_sb.suspend_centre_check("the loaded sets have both main taps a symbol off the centre tap");
    stage_rows(CENTRE_TAP + 2, 0, CENTRE_TAP + 2, 1);
    rd(REG_STATUS, status);
    rd(REG_CNT_LOAD, loads);
    wr(REG_EVENT, 32'hFFFF_FFFF);
    wr(REG_CNT_UNLOCK, 32'h0);
    wr(REG_CNT_WRONG, 32'h0);

    // Idle input until LOS, then the loads
    source_gap(GAP_IDLE);
    limit = cycle + 4096;
    do begin
      wait_clocks(8);
      rd(REG_STATUS, data);
    end while (data[1] == 1'b0 && cycle < limit);
    check(data[1] == 1'b1, "no LOS from an idle input");
    for (int i = 0; i < HOLD_LOADS; i++) wr(REG_COEF_CMD, 32'h1);
    wait_clocks(4);
    expect_reg(REG_CNT_LOAD, loads + HOLD_LOADS, '1, "every load applied in the loss");
    expect_reg(REG_STATUS, status & 32'h0000_0F00, 32'h0000_0F00,
               "low epoch bits back where they were");
    expect_reg(REG_STATUS, seq_field(SEQ_TRACK), STATUS_SEQ_MASK, "SEQ_TRACK frozen in LOS");

    source_gap(GAP_NONE);
    wait_seq(SEQ_RESUME, 4 * FRAME_BLOCKS, "resume after the loss");
    wait_seq(SEQ_TRACK, 20 * FRAME_BLOCKS, "pilots confirm after the loss");
    wait_pilot(PILOT_RESOLVED, PILOT_RESOLVED, 4, "lock after the loss", data);
    check_eq("pilot position after the loads, one symbol later", data[12:8],
             (lock_before[12:8] + 1) % 32);
    expect_reg(REG_CNT_UNLOCK, 32'h1, '1, "frame lock dropped once by the loads");
    expect_reg(REG_CNT_WRONG, 32'h0, '1, "no wrong data after the loads");
    link_count_clean(2, "after the loss", 1.0e-4);
    link_stop();
  endtask

  // ===========================================================================
  // sync_straddle
  // ===========================================================================

  // Rows staged on X and Y one symbol apart, adaptation off, lock after two
  // frames and loss of lock after one bad sync pair. A first run measures
  // the received index of the block that carries the shift and the pilot 7
  // index of lane 0. The second run starts the slice that many blocks
  // later in the transmitted stream that the shift lands between pilots 3
  // and 4 of a sync word. The shifted histories must match that sync word,
  // so lock is kept with no UNLOCK event and the slice tracks.
  task automatic straddle_run(input int unsigned pre_blocks, output int track0,
                              output int landing);
    link_t           link;
    longint unsigned limit;
    wr(REG_CTRL, 32'hD);
    stage_rows(CENTRE_TAP, 0, CENTRE_TAP + 2, 1);
    wr(REG_ACQ_CMA, {16'(1024 / S), 16'(1024 / S)});
    wr(REG_ACQ_DPC, {16'(4 * FRAME_BLOCKS), 16'(2048 / S)});
    wr(REG_FLS, 32'h0);
    wr(REG_PILOT, 32'h1810_2212);
    wr(REG_FORMAT, 32'h0);
    commit_next();
    wr(REG_CNT_UNLOCK, 32'h0);
    wr(REG_CNT_SHIFT, 32'h0);
    shifts_seen  = 0;
    stale_shifts = 0;
    shift_watch  = 1'b1;
    link         = link_default();
    link.snr_db  = 18.0;
    link_start(link);
    wait_blocks(pre_blocks);
    wr(REG_CTRL, 32'hC);
    track0  = -1;
    landing = -1;
    limit   = u_src.blocks_sent + 40 * FRAME_BLOCKS;
    while (landing < 0 && u_src.blocks_sent < limit) begin
      @(negedge clk);
      landing = wsc_dpi_pilot_probe(u_sb.model, 5);
      if (landing < 0) track0 = wsc_dpi_pilot_probe(u_sb.model, 1);
    end
    check(landing >= 0, "no shift reached the pilot unit");
  endtask

  task automatic test_sync_straddle();
    int          track0;
    int          landing;
    int          lead;
    int unsigned pre;
    logic [31:0] data;

    max_cycles = 64'd100000 + 64'd100 * FRAME_BLOCKS;
    start_test();
    straddle_run(0, track0, landing);
    note($sformatf("first run: shift at received index %0d, pilot 7 of lane 0 at %0d", landing,
                   track0));
    link_stop();
    pre = int'(((track0 - landing - 4 * 32 - 16) % 2048 + 2048) % 2048) / S;

    straddle_run(pre, track0, landing);
    lead = ((track0 - landing) % 2048 + 2048) % 2048;
    note($sformatf("second run, %0d blocks later: shift at received index %0d, pilot 7 at %0d",
                   pre, landing, track0));
    check(lead > 32 && lead < 7 * 32, $sformatf(
          "the shift lands %0d symbols before pilot 7, not inside the sync word", lead));
    wait_seq(SEQ_TRACK, 8 * FRAME_BLOCKS, "tracking after the shift");
    wait_pilot(PILOT_RESOLVED, PILOT_RESOLVED, 4, "lock after the shift", data);
    expect_reg(REG_CNT_UNLOCK, 32'h0, '1, "sync word across the shift missed");
    expect_reg(REG_CNT_SHIFT, 32'h1, '1, "one shift");
    check_eq("shifts applied on a report of an older epoch", stale_shifts, 0);
    link_stop();
  endtask

  // ===========================================================================
  // skew_rotate
  // ===========================================================================

  // Rows staged on X and Y one symbol apart with row 1 turned by 20 degrees,
  // adaptation off and lock after seven frames, so that SEQ_HUNT starts
  // before the skew is reported. A search of eight pairs with no margin is
  // started while the shift is computed, and its rotation lands before the
  // shift or in the clock of its request: the rotation drops the job or
  // cancels the request, the skew is reported again under the new epoch,
  // and one shift aligns the outputs. The slice then tracks.
  bit          rotate_watch = 1'b0;
  int unsigned rotate_met = 0;
  int unsigned rotate_seen = 0;
  int          engine_before = 0;

  // A rotation counts at the edge after the clock that applied it, and the
  // job it drops is idle from that edge, so the engine is read a clock back
  always @(negedge clk) begin
    int unsigned rotations;
    if (rotate_watch && rst_ni) begin
      rotations = int'(wsc_dpi_reg(u_sb.model, int'(REG_CNT_ROTATE)));
      if (rotations != rotate_seen) begin
        rotate_seen = rotations;
        if (engine_before != 0) rotate_met++;
      end
    end
    engine_before = wsc_dpi_skew_engine(u_sb.model);
  end

  task automatic test_skew_rotate();
    logic [31:0] data;
    logic [31:0] cancels;
    link_t       link;
    int unsigned pause;

    start_test();
    wr(REG_CTRL, 32'hD);
    stage_turned_rows(CENTRE_TAP, CENTRE_TAP + 2, 20.0);
    wr(REG_ACQ_CMA, {16'(1024 / S), 16'(1024 / S)});
    wr(REG_ACQ_DPC, {16'(1024 / S), 16'(2048 / S)});
    wr(REG_FLS, 32'h0);
    wr(REG_PILOT, 32'h1810_2237);
    wr(REG_ACQ_HUNT, {8'h0, 4'd4, 4'd2, 16'(16 * FRAME_BLOCKS)});
    wr(REG_FORMAT, 32'h0);
    commit_next();
    shifts_seen  = 0;
    stale_shifts = 0;
    shift_watch  = 1'b1;
    wr(REG_CTRL, 32'hC);
    link        = link_default();
    link.snr_db = 18.0;
    link.delay  = rng.range(0, 31);
    link_start(link);

    wait_seq(SEQ_HUNT, 2 * ACQUIRE_SYMBOLS / S, "hunt");
    check(wsc_dpi_skew_engine(u_sb.model) == 0 && shifts_seen == 0,
          "skew reported before the search could be set up");
    wr(REG_FLS, 32'h0000_0008);
    commit_next();
    wait_commit_applied(2, "search of eight pairs");
    rd(REG_CNT_CANCEL, cancels);
    rotate_seen  = 0;
    rotate_met   = 0;
    rotate_watch = 1'b1;
    wait_split_job(12 * FRAME_BLOCKS, "before the search");
    check(shifts_seen == 0, "shift applied before the search");

    // The rotation applies about K + 11 clocks after the command, and the
    // shift request is raised 5T clocks after the job starts
    pause = rng.range(0, 5 * T - 22);
    wait_clocks(pause);
    wr(REG_FLS_CMD, 32'h1);
    wait_clocks(5 * T + 16);
    rd(REG_FLS_CMD, data);
    note($sformatf("command %0d clocks into the job: FLS_CMD 0x%08h, %0d rotations, %0d during the job, %0d shifts",
                   pause, data, rotate_seen, rotate_met, shifts_seen));
    check(data[24] == 1'b1, "the search requested no rotation");
    check(rotate_met == 1 || data[25] == 1'b1,
          "the rotation neither met the shift job nor was cancelled by the shift");
    expect_aligned("after the rotation", 0, 1, 1, 0);
    rotate_watch = 1'b0;
    link_stop();
  endtask

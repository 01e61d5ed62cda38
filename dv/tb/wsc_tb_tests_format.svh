// =============================================================================
// wsc_tb_tests_format.svh: format switches at every frame start lane
// =============================================================================

  // ===========================================================================
  // Runs of one lane
  // ===========================================================================

  typedef enum int unsigned {
    SWITCH_CHAIN,
    SWITCH_GAP,
    SWITCH_LOS_BEFORE,
    SWITCH_LOS_SPANNING
  } switch_case_e;

  localparam int unsigned SWITCH_SPACING = 2;
  localparam int unsigned SWITCH_DEBOUNCE = 40;
  localparam int unsigned SWITCH_RESUME = 12;

  // QPSK to 16-QAM to 64-QAM and back
  localparam int unsigned SWITCH_FORMATS[5] = '{0, 1, 2, 1, 0};

  // Frames from the transmitter's first frame to its first switch
  function automatic int unsigned switch_lead(input switch_case_e mode);
    case (mode)
      SWITCH_LOS_BEFORE: return 22;
      default:           return 11;
    endcase
  endfunction

  // Lanes of a run: +LANES=n symbol delays from (seed - 1) * n on, so that
  // seeds 1 to S/n together put the received frame start on every lane
  function automatic int unsigned run_lanes();
    int unsigned lanes;
    if (!$value$plusargs("LANES=%d", lanes)) lanes = S;
    return (lanes == 0 || lanes > S) ? S : lanes;
  endfunction

  // Waits until the frame counter of the slice reads the given number
  task automatic wait_frame_number(input logic [15:0] frame, input string what);
    logic [31:0]     data;
    longint unsigned limit = u_src.blocks_sent + 64 * FRAME_BLOCKS;
    rd(REG_FRAME, data);
    while (data[15:0] != frame && u_src.blocks_sent < limit) begin
      wait_blocks(4);
      @(posedge clk);
      rd(REG_FRAME, data);
    end
    check(data[15:0] == frame, $sformatf("%s: FRAME 0x%08h never reached frame %0d", what, data,
                                         frame));
  endtask

  // Waits until the pending commit is applied
  task automatic wait_commit_applied(input int unsigned frames, input string what);
    logic [31:0]     status;
    longint unsigned limit = u_src.blocks_sent + longint'(frames) * FRAME_BLOCKS;
    do begin
      wait_blocks(4);
      @(posedge clk);
      rd(REG_STATUS, status);
    end while (status[2] == 1'b1 && u_src.blocks_sent < limit);
    check(status[2] == 1'b0, {what, ": commit never applied"});
  endtask

  // Mutes the link until LOS is declared
  task automatic mute_until_los(input string what);
    logic [31:0]     status;
    longint unsigned limit;
    wsc_chan_config(link_chan, "mute", 1.0);
    limit = u_src.blocks_sent + 2 * FRAME_BLOCKS;
    do begin
      wait_blocks(4);
      @(posedge clk);
      rd(REG_STATUS, status);
    end while (status[1] == 1'b0 && u_src.blocks_sent < limit);
    check(status[1] == 1'b1, {what, ": no LOS from a muted link"});
  endtask

  task automatic unmute_and_relock(input int unsigned frames, input string what);
    logic [31:0] data;
    wsc_chan_config(link_chan, "mute", 0.0);
    wait_pilot(PILOT_RESOLVED, PILOT_RESOLVED, frames, {what, ": lock after the LOS"}, data);
    wait_realigned({what, ": after the LOS"});
  endtask

  // Bit errors and format mismatches since the last restart of the count
  task automatic expect_clean(input real mismatch_before, input bit mismatch_free,
                              input string what);
    check(wsc_chan_stat(link_chan, "aligned") != 0.0, {what, ": downstream model did not align"});
    check(wsc_chan_stat(link_chan, "bits") > 0.0, {what, ": no bit counted"});
    check(wsc_chan_stat(link_chan, "bit_errors") == 0.0, $sformatf(
          "%s: %0.0f bit errors in %0.0f bits", what, wsc_chan_stat(link_chan, "bit_errors"),
          wsc_chan_stat(link_chan, "bits")));
    if (mismatch_free) begin
      check(wsc_chan_stat(link_chan, "format_mismatch") == mismatch_before, $sformatf(
            "%s: %0.0f symbols demapped in another format than sent", what,
            wsc_chan_stat(link_chan, "format_mismatch") - mismatch_before));
    end
  endtask

  // The last switch of the output started at the received frame start lane
  task automatic expect_switch(input longint unsigned changes_before, input int unsigned lane,
                               input int unsigned format, input string what);
    check(u_blocks.format_changes > changes_before, {what, ": the output format never changed"});
    check_eq({what, ": lane of the output switch"}, u_blocks.format_change_lane, lane);
    check_eq({what, ": output format after the switch"}, u_blocks.format_change_to, format);
  endtask

  // One lane: soft reset, a link whose pilots sit at the given symbol delay,
  // lock, then the format switches of the case. With at_frame the commits
  // name the transmitter's switch frames, otherwise each is a next-boundary
  // commit written in the frame before.
  task automatic switch_lane(input int unsigned delay, input switch_case_e mode,
                             input int unsigned step, input bit at_frame,
                             output int unsigned lane);
    logic [31:0]     data;
    logic [31:0]     status;
    logic [15:0]     target;
    int unsigned     switches = (mode == SWITCH_CHAIN) ? 4 : 1;
    int unsigned     from = SWITCH_FORMATS[step];
    int unsigned     first = rng.range(0, 65535);
    longint unsigned changes;
    real             mismatch;
    string           what;
    link_t           link;

    what   = $sformatf("delay %0d case %0d", delay, mode);
    target = 16'(first + switch_lead(mode));

    // The received frame numbering starts again from the soft reset
    wr(REG_CTRL, 32'h5);
    wr(REG_FORMAT, 32'(from));
    commit_next();
    wr(REG_CTRL, 32'h4);

    link               = link_default();
    link.format        = from;
    link.snr_db        = 35.0;
    link.first_frame   = first;
    link.switch_frame  = target;
    link.switch_format = SWITCH_FORMATS[step+1];
    link.switch_every  = SWITCH_SPACING;
    if (mode == SWITCH_CHAIN) link.switch_later = '{SWITCH_FORMATS[2], SWITCH_FORMATS[3], SWITCH_FORMATS[4]};
    link.delay = delay;
    link_start(link);
    wait_pilot(PILOT_RESOLVED, PILOT_RESOLVED, 12, {what, ": lock"}, data);
    lane = data[8+:$clog2(S)];
    wait_realigned({what, ": before the commit"});
    rd(REG_FRAME, data);
    note($sformatf("%s: frame start at lane %0d, frame %0d, first switch at frame %0d to format %0d",
                   what, lane, data[15:0], target, SWITCH_FORMATS[step+1]));
    check(16'(target - data[15:0]) > 1 && 16'(target - data[15:0]) < 16'h8000,
          {what, ": first switch frame already near or passed before the commit"});

    // Downstream count from now on, in the first format
    wsc_chan_config(link_chan, "align_after", wsc_chan_stat(link_chan, "blocks_out") * real'(S));
    mismatch = wsc_chan_stat(link_chan, "format_mismatch");

    for (int n = 0; n < switches; n++) begin
      int unsigned to = SWITCH_FORMATS[step+n+1];
      logic [15:0] frame = 16'(target + n * SWITCH_SPACING);
      string       this_switch = $sformatf("%s switch %0d", what, n);
      changes = u_blocks.format_changes;

      // Commit: for the frame itself, or at the next boundary from the
      // frame before
      wr(REG_FORMAT, 32'(to));
      if (at_frame) begin
        wr(REG_COMMIT, {frame, 16'h0003});
      end else begin
        wait_frame_number(frame - 16'd1, this_switch);
        commit_next();
        rd(REG_FRAME, data);
        check(data[15:0] == frame - 16'd1, {this_switch, ": next-boundary commit written too late"});
      end

      case (mode)
        SWITCH_GAP: begin
          // An input gap of several L leaves the commit pending
          source_gap(GAP_IDLE);
          wait_clocks(4 * L + rng.range(0, 50));
          expect_reg(REG_STATUS, 32'h4, 32'h4, {this_switch, ": commit pending through a long gap"});
          source_gap(GAP_NONE);
        end
        SWITCH_LOS_BEFORE: begin
          // Loss of signal for a few frames, and the link back before the
          // target
          wait_blocks(FRAME_BLOCKS);
          expect_clean(mismatch, 1'b1, {this_switch, ": before the LOS"});
          mute_until_los(this_switch);
          rd(REG_STATUS, status);
          check(status[2] == 1'b1, {this_switch, ": commit applied by the loss of signal"});
          wait_blocks(4 * FRAME_BLOCKS);
          unmute_and_relock(16, this_switch);
          rd(REG_STATUS, status);
          check(status[2] == 1'b1, {this_switch, ": commit applied before the target frame"});
          rd(REG_FRAME, data);
          check(16'(frame - data[15:0]) > 0 && 16'(frame - data[15:0]) < 16'h8000, $sformatf(
                "%s: target frame %0d passed during the outage (frame %0d)", this_switch, frame,
                data[15:0]));
          wsc_chan_restart_count(link_chan);
        end
        SWITCH_LOS_SPANNING: begin
          // Loss of signal from the frame before the switch until the
          // transmitter has sent a few frames in the new format
          if (at_frame) wait_frame_number(frame - 16'd1, this_switch);
          expect_clean(mismatch, 1'b1, {this_switch, ": before the LOS"});
          mute_until_los(this_switch);
          while (16'(int'(wsc_chan_stat(link_chan, "frame_number")) - int'(frame)) < 16'd2 ||
                 16'(int'(wsc_chan_stat(link_chan, "frame_number")) - int'(frame)) >= 16'h8000) begin
            wait_blocks(16);
          end
          wait_blocks(3 * FRAME_BLOCKS);
          rd(REG_STATUS, status);
          check(status[2] == 1'b1, {this_switch, ": commit applied during the loss of signal"});

          // The slice resumes in the old format, so with a next-boundary
          // commit its pilot check can fail and acquisition restart before
          // the pilots confirm a boundary, within the acquisition budget
          unmute_and_relock(at_frame ? 16 : int'(2 * ACQUIRE_SYMBOLS / FRAME_SYMBOLS), this_switch);
        end
        default: ;
      endcase

      wait_commit_applied(16, this_switch);
      rd(REG_STATUS, status);
      check_eq({this_switch, ": active format"}, status[17:16], to);

      // The switch block leaves the pipeline L clocks after its commit
      wait_clocks(L + 4);
      if (mode == SWITCH_LOS_SPANNING) begin
        // A commit of either kind pending across the loss applies at the
        // first received frame start after the relock, so the symbols
        // between the two switches are left out
        wsc_chan_restart_count(link_chan);
        mismatch = wsc_chan_stat(link_chan, "format_mismatch");
      end
      expect_switch(changes, lane, to, this_switch);
    end

    wait_blocks(2 * FRAME_BLOCKS);
    expect_clean(mismatch, 1'b1, {what, ": after the last switch"});
    check(wsc_chan_stat(link_chan, "block_format") == real'(SWITCH_FORMATS[step+switches]),
          {what, ": transmitter did not switch"});
    link_stop();
  endtask

  // Every lane of the run, each in its own case and step of the format chain
  task automatic switch_lanes(input bit at_frame);
    int unsigned lanes = run_lanes();
    int unsigned first_delay = ((seed - 1) * lanes) % S;
    int unsigned offset = 0;
    int unsigned lane;
    int unsigned cases = at_frame ? 4 : 3;
    switch_case_e modes[4];

    // Next-boundary commits have no target to be early for, so their LOS
    // always spans the switch
    if (at_frame) begin
      modes = '{SWITCH_CHAIN, SWITCH_GAP, SWITCH_LOS_BEFORE, SWITCH_LOS_SPANNING};
    end else begin
      modes = '{SWITCH_CHAIN, SWITCH_GAP, SWITCH_LOS_SPANNING, SWITCH_CHAIN};
    end
    u_blocks.check_starts = 1'b1;
    wr(REG_LOS_TIME, (32'(SWITCH_RESUME) << 16) | 32'(SWITCH_DEBOUNCE));
    quiet_slice(0);

    for (int unsigned i = 0; i < lanes; i++) begin
      int unsigned  delay;
      int unsigned  step;
      switch_case_e mode;
      delay = (first_delay + i) % S;
      mode  = modes[(i + seed - 1) % cases];
      step  = (mode == SWITCH_CHAIN) ? 0 : (i + seed) % 4;
      switch_lane(delay, mode, step, at_frame, lane);

      // The received frame start moves with the delay, one lane per symbol
      if (i == 0) offset = (lane + S - delay) % S;
      check_eq($sformatf("lane of the frame start at delay %0d", delay), lane,
               (delay + offset) % S);
    end
    u_blocks.check_starts = 1'b0;
  endtask

  // ===========================================================================
  // format_target and commit_boundary lanes
  // ===========================================================================

  task automatic test_format_target();
    start_test();
    switch_lanes(1'b1);
  endtask

  task automatic test_commit_lanes();
    start_test();
    switch_lanes(1'b0);
  endtask

  // ===========================================================================
  // format_tracking
  // ===========================================================================

  // A switch from QPSK to 16-QAM in SEQ_TRACK after the whole acquisition,
  // with adaptation, MDDA, DPC, the frequency loop and the automatic LLR
  // scale running, so that the per-symbol format of every unit reaches the
  // outputs and the bit-exact comparison
  task automatic test_format_tracking();
    logic [31:0]     data;
    logic [31:0]     status;
    logic [15:0]     target;
    int unsigned     first = rng.range(0, 65535);
    int unsigned     lane;
    longint unsigned changes;
    real             mismatch;
    link_t           link;

    start_test();
    u_blocks.check_starts = 1'b1;
    wr(REG_MON, 32'h18);
    target             = 16'(first + 26);
    link               = link_default();
    link.format        = 0;
    link.jones         = 1;
    link.snr_db        = 30.0;
    link.first_frame   = first;
    link.switch_frame  = target;
    link.switch_format = 1;
    link.delay         = rng.range(0, S - 1);
    acquire_link(link, "acquisition");
    wait_pilot(PILOT_RESOLVED, PILOT_RESOLVED, 12, "lock in SEQ_TRACK", data);
    lane = data[8+:$clog2(S)];
    wait_realigned("before the commit");
    rd(REG_FRAME, data);
    note($sformatf("frame start at lane %0d, frame %0d, switch at frame %0d", lane, data[15:0],
                   target));
    check(16'(target - data[15:0]) > 1 && 16'(target - data[15:0]) < 16'h8000,
          "switch frame already near or passed after the acquisition");

    wsc_chan_config(link_chan, "align_after", wsc_chan_stat(link_chan, "blocks_out") * real'(S));
    mismatch = wsc_chan_stat(link_chan, "format_mismatch");
    changes  = u_blocks.format_changes;
    wr(REG_FORMAT, 32'h1);
    wr(REG_COMMIT, {target, 16'h0003});
    wait_blocks(FRAME_BLOCKS);
    wsc_chan_restart_count(link_chan);
    wait_commit_applied(48, "tracking switch");
    rd(REG_STATUS, status);
    check_eq("active format after the switch", status[17:16], 1);
    wait_clocks(L + 4);
    expect_switch(changes, lane, 1, "tracking switch");
    wait_blocks(3 * FRAME_BLOCKS);
    expect_clean(mismatch, 1'b1, "tracking switch");
    expect_reg(REG_STATUS, seq_field(SEQ_TRACK), STATUS_SEQ_MASK, "still in SEQ_TRACK");
    expect_reg(REG_STATUS, 32'(ERR_DD) << 18, 32'h000C_0000, "MDDA after the switch");
    u_blocks.check_starts = 1'b0;
    link_stop();
  endtask

// =============================================================================
// wsc_tb_tests_acquire.svh: sequencer, loss of signal, singularity, monitors
// =============================================================================

  // ===========================================================================
  // Helpers
  // ===========================================================================

  localparam logic [31:0] STATUS_SEQ_MASK = 32'h0000_F000;
  // Clocks from the copy of the singularity check to its decision, and from
  // the copy of the tap monitor to its write (microarchitecture 14.1, 14.3)
  localparam int unsigned SING_DECIDE_CLOCKS = 32;
  localparam int unsigned TAP_WRITE_CLOCKS = T + 116;

  function automatic logic [31:0] seq_field(input seq_state_e state);
    return 32'(state) << STATUS_SEQ_SHIFT;
  endfunction

  // Polls STATUS until the sequencer reads the state
  task automatic wait_seq(input seq_state_e state, input longint unsigned blocks,
                          input string what);
    logic [31:0]     data;
    longint unsigned limit = u_src.blocks_sent + blocks;
    rd(REG_STATUS, data);
    while ((data & STATUS_SEQ_MASK) != seq_field(state) && u_src.blocks_sent < limit) begin
      wait_blocks(4);
      @(posedge clk);
      rd(REG_STATUS, data);
    end
    check((data & STATUS_SEQ_MASK) == seq_field(state), $sformatf(
          "%s: sequencer in state %0d, not %s within %0d blocks", what, data[15:12], state.name(),
          blocks));
  endtask

  // Every coefficient word of the snapshot window
  task automatic snapshot_set(output logic [31:0] words[]);
    wr(REG_COEF_CMD, 32'h2);
    words = new[COEF_WORDS];
    foreach (words[i]) rd(REG_COEF_SNAP + 12'(4 * i), words[i]);
  endtask

  // |det|^2 against the product of the row powers at the centre tap
  function automatic real centre_ratio(input logic [31:0] words[]);
    int unsigned c = (T - 1) / 2;
    logic [31:0] centre[4];
    for (int i = 0; i < 4; i++) centre[i] = words[i*T+c];
    return det_ratio(centre);
  endfunction

  // Full acquisition on a link until SEQ_TRACK
  task automatic acquire_link(input link_t link, input string what);
    wr(REG_FORMAT, 32'(link.format));
    commit_next();
    link_start(link);
    wait_seq(SEQ_TRACK, 2 * ACQUIRE_SYMBOLS / S, what);
  endtask

  // ===========================================================================
  // acquire_easy
  // ===========================================================================

  // The whole sequence from reset on an easy channel: a random unitary
  // matrix at a good SNR, or with 'swap' the identity matrix with the lanes
  // exchanged upstream. Which output carries which polarization after CMA
  // depends on the matrix, so SWAP is checked only on the exchanged identity,
  // where it must be reported with no wrong data at any time.
  task automatic test_acquire_easy(input bit swap);
    logic [31:0] data;
    logic [31:0] wrong;
    link_t       link;

    start_test();
    link        = link_default();
    link.format = 0;
    link.jones  = swap ? 0 : 1;
    link.snr_db = 16.0;
    link.swap   = swap;
    link.delay  = rng.range(0, 31);
    acquire_link(link, "acquisition");
    rd(REG_CNT_SEQ, data);
    note($sformatf("SEQ_TRACK after %0d blocks and %0d sequencer moves", u_src.blocks_sent, data));
    rd(REG_CNT_WRONG, wrong);
    note($sformatf("%0d wrong-data reports on the way to SEQ_TRACK", wrong));
    rd(REG_PILOT_STAT, data);
    check((data & PILOT_RESOLVED) == PILOT_RESOLVED, "pilots not resolved in SEQ_TRACK");
    expect_reg(REG_STATUS, 32'(ERR_DD) << 18, 32'h000C_0000, "MDDA in SEQ_TRACK");
    expect_reg(REG_EVENT, 32'h1 << EV_FLS_DONE, 32'h1 << EV_FLS_DONE, "a false-lock search ran");
    link_count_clean(3, "tracking", 1.0e-4);
    expect_reg(REG_CNT_WRONG, wrong, '1, "no wrong data in SEQ_TRACK");
    expect_reg(REG_STATUS, seq_field(SEQ_TRACK), STATUS_SEQ_MASK, "still in SEQ_TRACK");
    if (swap) begin
      expect_reg(REG_PILOT_STAT, PILOT_SWAP, PILOT_SWAP, "SWAP of the exchanged lanes");
      check_eq("wrong-data reports on a swapped channel", wrong, 0);
    end
    link_stop();
  endtask

  // ===========================================================================
  // los_resume
  // ===========================================================================

  // Loss of signal in SEQ_TRACK. Taps, AGC gain and frequency word at the
  // end of LOS equal those frozen at the fast loss. With 'restart' the
  // pilots move during the outage, so they cannot confirm lock within
  // CONFIRM + 1 frames, and acquisition restarts from the centre tap.
  task automatic test_los_resume(input bit restart);
    logic [31:0] taps_before[];
    logic [31:0] taps_after[];
    logic [31:0] gain_before;
    logic [31:0] gain_after;
    logic [31:0] freq_before;
    logic [31:0] freq_after;
    logic [31:0] data;
    logic [31:0] moves;
    link_t       link;

    start_test();

    // Short debounce, and a lock that survives a short outage
    wr(REG_LOS_TIME, {16'd64, 16'd32});
    wr(REG_PILOT, 32'h1810_2773);
    if (restart) wr(REG_ACQ_HUNT, {8'h0, 4'd2, 4'd2, 16'(8192 / S)});
    link        = link_default();
    link.format = 0;
    link.jones  = 1;
    link.snr_db = 18.0;
    acquire_link(link, "acquisition before the outage");
    wr(REG_EVENT, 32'hFFFF_FFFF);
    rd(REG_CNT_SEQ, moves);

    // Outage: frozen from the fast loss on
    wsc_chan_config(link_chan, "mute", 1.0);
    do begin
      @(posedge clk);
      rd(REG_STATUS, data);
    end while (data[0] == 1'b0);
    wait_clocks(8);
    rd(REG_AGC_GAIN, gain_before);
    rd(REG_FREQ_EST, freq_before);
    snapshot_set(taps_before);
    do begin
      @(posedge clk);
      rd(REG_STATUS, data);
    end while (data[1] == 1'b0);
    expect_reg(REG_STATUS, seq_field(SEQ_TRACK), STATUS_SEQ_MASK, "state frozen in LOS");
    if (restart) u_src.symbol_delay = u_src.symbol_delay + 7;
    wait_blocks(FRAME_BLOCKS / 2);
    wsc_chan_config(link_chan, "mute", 0.0);

    // The signal is back and LOS still counts good blocks: the values that
    // the slice resumes from are those frozen at the fast loss. Blocks of
    // the returned signal adapt from the clock in which LOS ends.
    wait_blocks(32);
    rd(REG_STATUS, data);
    check(data[1] == 1'b1, "LOS ended before RESUME good blocks");
    // The snapshot takes the bank of the clock of its command, so the slow
    // read-back of the window may run past the end of LOS
    rd(REG_AGC_GAIN, gain_after);
    rd(REG_FREQ_EST, freq_after);
    snapshot_set(taps_after);
    foreach (taps_before[i]) check_eq($sformatf("tap word %0d at resume", i), taps_after[i], taps_before[i]);
    check_eq("AGC gain at resume", gain_after, gain_before);
    check_eq("frequency word at resume", freq_after, freq_before);
    do begin
      @(posedge clk);
      rd(REG_STATUS, data);
    end while (data[1] == 1'b1);
    expect_reg(REG_STATUS, seq_field(SEQ_RESUME), STATUS_SEQ_MASK, "SEQ_RESUME after LOS");
    expect_reg(REG_EVENT, (32'h1 << EV_LOS_SET) | (32'h1 << EV_LOS_CLEAR),
               (32'h1 << EV_LOS_SET) | (32'h1 << EV_LOS_CLEAR), "LOS events");

    if (!restart) begin
      wait_seq(SEQ_TRACK, 6 * FRAME_BLOCKS, "pilots confirm after the outage");
      rd(REG_CNT_SEQ, data);
      check_eq("TRACK to RESUME to TRACK", data - moves, 2);
      link_count_clean(2, "after the outage", 1.0e-4);
    end else begin
      // SEQ_RESTART lasts the clock of its load, so it shows in the counts
      wait_seq(SEQ_CMA, 5 * FRAME_BLOCKS, "acquisition restarts without confirmation");
      expect_reg(REG_CNT_LOAD, 32'h1, '1, "the identity load of SEQ_RESTART");
      rd(REG_CNT_SEQ, data);
      check(data - moves >= 3, "no path TRACK, RESUME, RESTART, CMA");
      wait_seq(SEQ_TRACK, 2 * ACQUIRE_SYMBOLS / S, "acquisition after the restart");
    end
    link_stop();
  endtask

  // ===========================================================================
  // sing_start
  // ===========================================================================

  // Acquisition from staged coefficients with both rows on polarization X,
  // as CMA can converge. The singularity check declares it after CHECKS
  // low checks, the re-initialization puts row 1 on the orthogonal
  // complement, and acquisition goes on to frame lock.
  task automatic test_sing_start();
    int unsigned centre = (T - 1) / 2;
    logic [31:0] words[];
    logic [31:0] data;
    real         ratio;
    link_t       link;

    start_test();
    wr(REG_CTRL, 32'hF);
    for (int i = 0; i < COEF_WORDS; i++) begin
      int unsigned row_col = i / T;
      int unsigned tap = i % T;
      wr(REG_COEF_STAGE + 12'(4 * i),
         ((row_col == 0 || row_col == 2) && tap == centre) ? 32'h0000_02D4 : 32'h0);
    end
    wr(REG_FORMAT, 32'h0);
    commit_next();
    wr(REG_CTRL, 32'hE);
    link        = link_default();
    link.format = 0;
    link.snr_db = 18.0;
    link_start(link);
    wait_seq(SEQ_CMA, 16, "start from the staged set");
    do begin
      wait_blocks(2);
      @(posedge clk);
      rd(REG_CNT_REINIT, data);
    end while (data == 0 && u_src.blocks_sent < 400);
    check(data >= 1, "no re-initialization of a singular start");
    rd(REG_CNT_SING, data);
    check(data >= 1, "no singularity counted");
    expect_reg(REG_EVENT, (32'h1 << EV_SINGULAR) | (32'h1 << EV_REINIT) | (32'h1 << EV_LOAD),
               (32'h1 << EV_SINGULAR) | (32'h1 << EV_REINIT) | (32'h1 << EV_LOAD),
               "LOAD, SINGULAR and REINIT flags");
    wait_clocks(8);
    snapshot_set(words);
    ratio = centre_ratio(words);
    note($sformatf("centre-tap |det|^2 over the row powers after the re-initialization: %.3f",
                   ratio));
    check(ratio > 0.5, "centre-tap matrix still singular after the re-initialization");
    wait_seq(SEQ_TRACK, 2 * ACQUIRE_SYMBOLS / S, "acquisition after the re-initialization");
    link_count_clean(2, "after the singular start", 1.0e-4);
    link_stop();
  endtask

  // ===========================================================================
  // op_collide
  // ===========================================================================

  // A software load while a false-lock rotation is being written: the load
  // is applied, the rotation is abandoned without a CANCEL event, and the
  // bank goes from the epoch before the rotation straight to that of the
  // load. The load reacts to the FLS_DONE interrupt, so it lands inside
  // the T + 3 clocks in which the rotated set is written. Then the same
  // search again, with a load timed from the first search to be applied
  // in the clock in which the rotation is requested: the request is
  // cancelled, with the CANCEL event and FLS_CMD.CANCELLED.
  task automatic test_op_collide();
    logic [31:0]     data;
    logic [31:0]     flags;
    longint unsigned singular_clock;
    longint unsigned done_clock;
    logic            err;
    longint unsigned start_clock;
    longint unsigned done_offset;
    logic [31:0] epoch_before;
    logic [31:0] cancels;
    link_t       link;

    start_test();
    wr(REG_CTRL, 32'h4);
    wr(REG_ACQ_CMA, 32'hFFFF_0000);
    wr(REG_FREQ, 32'h0000_4640);
    wr(REG_FLS, 32'h0000_0010);
    wr(REG_FORMAT, 32'h1);
    commit_next();
    link        = link_default();
    link.format = 1;
    link.jones  = 2;
    link.snr_db = 30.0;
    link_start(link);
    wait_blocks(64);
    wr(REG_EVENT_MASK, 32'h1 << EV_FLS_DONE);
    rd(REG_STATUS, epoch_before);
    rd(REG_CNT_CANCEL, cancels);
    start_clock = cycle + 4;
    wait_until_clock(start_clock - 1);
    apb.transfer_now(1'b1, REG_FLS_CMD, 32'h1, 4'hF, data, err);
    @(negedge clk);
    for (int i = 0; i < 4 * FRAME_BLOCKS && irq !== 1'b1; i++) @(negedge clk);
    check(irq === 1'b1, "no FLS_DONE within four frames");
    done_offset = cycle - 1 - start_clock;
    @(posedge clk);
    apb.transfer_now(1'b1, REG_COEF_CMD, 32'h1, 4'hF, data, err);
    wait_clocks(T + 8);
    rd(REG_FLS_CMD, data);
    note($sformatf("FLS_CMD 0x%08h after the first search, done %0d clocks after its start", data,
                   done_offset));
    check(data[24] == 1'b1, "the search on the example matrix requested no rotation");
    check(data[25] == 1'b0, "the rotation was cancelled instead of applied");
    expect_reg(REG_CNT_ROTATE, 32'h1, '1, "rotation applied");
    expect_reg(REG_CNT_LOAD, 32'h1, '1, "load applied during the rotation");
    expect_reg(REG_CNT_CANCEL, cancels, '1, "an abandoned rotation is no CANCEL event");
    expect_reg(REG_STATUS, 32'((epoch_before[11:8] + 2) % 16) << STATUS_EPOCH_SHIFT, 32'h0000_0F00,
               "epoch moved by the rotation and the load");

    // The same search from the same set, with the load applied in the clock
    // of the rotation request
    wr(REG_EVENT, 32'hFFFF_FFFF);
    start_clock = cycle + 4;
    wait_until_clock(start_clock - 1);
    apb.transfer_now(1'b1, REG_FLS_CMD, 32'h1, 4'hF, data, err);
    wait_until_clock(start_clock + done_offset - 2);
    apb.transfer_now(1'b1, REG_COEF_CMD, 32'h1, 4'hF, data, err);
    wait_clocks(T + 8);
    rd(REG_FLS_CMD, data);
    note($sformatf("FLS_CMD 0x%08h after the second search", data));
    if (data[24]) begin
      check(data[25] == 1'b1, "FLS_CMD.CANCELLED clear for a request raised in the clock of a load");
      expect_reg(REG_CNT_CANCEL, cancels + 1, '1, "CANCEL counted");
      expect_reg(REG_EVENT, 32'h1 << EV_CANCEL, 32'h1 << EV_CANCEL, "CANCEL flag");
      expect_reg(REG_CNT_ROTATE, 32'h1, '1, "no second rotation");
    end else begin
      fail("the second search requested no rotation, so no cancellation was driven");
    end
    expect_reg(REG_CNT_LOAD, 32'h2, '1, "second load applied");
    link_stop();

    // Rotation and re-initialization raised in the same clock: a staged set
    // whose row 1 is row 0 turned by 28 degrees is singular and holds a
    // false lock of 16-QAM. With adaptation on, the fourth low check of the
    // set declares the singularity in clock u + 3 + 3 * (D + 1) + D after its
    // load in u, with D the clocks from a copy to its decision (first copy
    // at u + 3, microarchitecture 14.1), and the search is started so that
    // its request falls in that clock. The re-initialization is applied and
    // the rotation cancelled.
    hard_reset(4);
    wr(REG_CTRL, 32'h6);
    wr(REG_ACQ_CMA, 32'hFFFF_0000);
    wr(REG_FREQ, 32'h0000_4640);
    wr(REG_FLS, 32'h0000_0010);
    wr(REG_FORMAT, 32'h1);
    commit_next();
    for (int i = 0; i < COEF_WORDS; i++) begin
      logic [31:0] word = 32'h0;
      if (i == (T - 1) / 2) word = 32'h0000_0400;
      if (i == 2 * T + (T - 1) / 2) word = {4'h0, 12'(481), 4'h0, 12'(904)};
      wr(REG_COEF_STAGE + 12'(4 * i), word);
    end
    link        = link_default();
    link.format = 1;
    link.snr_db = 30.0;
    link_start(link);
    wait_blocks(32);
    rd(REG_CNT_REINIT, data);
    check_eq("no re-initialization before the load", data, 0);
    rd(REG_CNT_CANCEL, cancels);
    rd(REG_STATUS, epoch_before);
    start_clock = cycle + 4;
    wait_until_clock(start_clock - 1);
    apb.transfer_now(1'b1, REG_COEF_CMD, 32'h1, 4'hF, data, err);
    wait_until_clock(start_clock + 1 + 4 * SING_DECIDE_CLOCKS + 6 - done_offset - 1);
    apb.transfer_now(1'b1, REG_FLS_CMD, 32'h1, 4'hF, data, err);

    // Clocks in which the two flags are first held, from the model's EVENT
    singular_clock = 0;
    done_clock = 0;
    repeat (done_offset + T + 8) begin
      @(negedge clk);
      flags = wsc_dpi_reg(u_sb.model, int'(REG_EVENT));
      if (flags[EV_SINGULAR] && singular_clock == 0) singular_clock = cycle;
      if (flags[EV_FLS_DONE] && done_clock == 0) done_clock = cycle;
    end
    note($sformatf("SINGULAR held from clock %0d, FLS_DONE from clock %0d", singular_clock,
                   done_clock));
    check(singular_clock != 0 && singular_clock == done_clock,
          "singularity and rotation request not raised in the same clock");
    // The re-initialization waits for the centring of row 0, which the
    // control unit knows at most two tap-monitor evaluations and a clock
    // after the request, and holds the rotation back until then. The check
    // can declare the set again in that time, and each declaration is
    // counted.
    wait_clocks(2 * TAP_WRITE_CLOCKS + 8);
    rd(REG_FLS_CMD, data);
    note($sformatf("FLS_CMD 0x%08h after the search that meets the singularity", data));
    expect_reg(REG_CNT_REINIT, 32'h1, '1, "re-initialization applied");
    rd(REG_CNT_SING, flags);
    check(flags >= 1, "no singularity counted");
    expect_reg(REG_CNT_ROTATE, 32'h0, '1, "no rotation applied");
    if (data[24]) begin
      check(data[25] == 1'b1, "rotation raised with the re-initialization not cancelled");
      expect_reg(REG_CNT_CANCEL, cancels + 1, '1, "the rotation counted as cancelled");
    end else begin
      fail("the search on the turned row requested no rotation, so nothing met the re-initialization");
    end
    expect_reg(REG_STATUS, 32'((epoch_before[11:8] + 2) % 16) << STATUS_EPOCH_SHIFT, 32'h0000_0F00,
               "epoch moved by the load and the re-initialization");
    link_stop();
  endtask

  // ===========================================================================
  // monitors
  // ===========================================================================

  // Bounds of the monitor accuracy section, [build] with T = 7 first. PDL
  // and DGD bound the mean of MON_EVALUATIONS consecutive evaluations that
  // start MON_TRACK_FRAMES frames into tracking, in hundredths of a dB and
  // thousandths of a symbol, [format][Y axis, 45 degrees][PDL dB] and
  // [quarter symbol]. SNR gives the expected value and the bound of a single
  // reading of the reset SNR_WINDOW in hundredths of a dB, [format].
  localparam int unsigned MON_EVALUATIONS = 16;
  localparam int unsigned MON_TRACK_FRAMES = 8;
  localparam int PDL_LOW[2][3][2][4] = '{'{'{'{34, 57, 111, 174}, '{45, 67, 125, 192}},
                                           '{'{8, 62, 149, 235}, '{18, 74, 162, 250}},
                                           '{'{0, 71, 167, 261}, '{7, 81, 175, 269}}},
                                        '{'{'{50, 67, 114, 172}, '{59, 76, 124, 185}},
                                           '{'{15, 62, 142, 227}, '{25, 72, 156, 244}},
                                           '{'{1, 71, 166, 260}, '{11, 79, 170, 264}}}};
  localparam int PDL_HIGH[2][3][2][4] = '{'{'{'{126, 164, 233, 309}, '{116, 157, 232, 314}},
                                            '{'{67, 137, 233, 328}, '{56, 130, 229, 330}},
                                            '{'{43, 131, 233, 337}, '{32, 121, 224, 329}}},
                                         '{'{'{160, 192, 257, 328}, '{153, 182, 253, 333}},
                                            '{'{83, 146, 238, 333}, '{72, 140, 236, 337}},
                                            '{'{50, 135, 238, 343}, '{41, 124, 227, 331}}}};
  localparam int DGD_LOW[2][5] = '{'{13, 158, 365, 599, 859}, '{32, 214, 421, 661, 891}};
  localparam int DGD_HIGH[2][5] = '{'{139, 308, 554, 812, 1076}, '{285, 455, 754, 1045, 1308}};
  localparam int SNR_EXPECTED[2][3] = '{'{1011, 1640, 2239}, '{1011, 1641, 2245}};
  localparam int SNR_BOUND[2][3] = '{'{64, 88, 95}, '{59, 75, 77}};
  localparam int unsigned SNR_READINGS = 4;
  localparam int unsigned SNR_WINDOW_BLOCKS = 256;
  localparam int unsigned MON_EVAL_CLOCKS = TAP_WRITE_CLOCKS + 1;

  // Sums of the PDL and DGD codes of consecutive evaluations that start
  // MON_TRACK_FRAMES frames after the sequencer enters SEQ_TRACK, following
  // the full acquisition from the centre tap at the format's BER 1e-3 SNR.
  // The channel is PDL along the Y axis or at 45 degrees, or DGD between
  // the transmitted polarizations alone or followed by a 45-degree rotation.
  // The registers are read once per evaluation period, so each evaluation
  // is read exactly once.
  task automatic monitor_point(input int unsigned format, input real pdl_db, input real dgd,
                               input bit at_45, output int pdl_sum, output int dgd_sum,
                               output string each);
    link_t           link;
    logic [31:0]     data;
    logic [31:0]     status;
    longint unsigned first;
    start_test();
    wr(REG_FORMAT, 32'(format));
    commit_next();
    link        = link_default();
    link.format = format;
    link.snr_db = snr_for_ber(format, 1.0e-3);
    link.jones  = (dgd != 0.0) ? (at_45 ? 4 : 0) : 3;
    link.pdl_db = pdl_db;
    link.dgd    = dgd;
    link.delay  = rng.range(0, 15);
    link_start(link);
    wsc_chan_config(link_chan, "pdl_axis_deg", at_45 ? 45.0 : 0.0);
    wait_seq(SEQ_TRACK, 2 * ACQUIRE_SYMBOLS / S, $sformatf(
             "%s, PDL %.0f dB, DGD %.2f symbol%s", format_name(format), pdl_db, dgd,
             at_45 ? " at 45 degrees" : ""));
    wait_blocks(MON_TRACK_FRAMES * FRAME_BLOCKS);
    pdl_sum = 0;
    dgd_sum = 0;
    each = "";
    @(posedge clk);
    first = cycle;
    for (int i = 0; i < MON_EVALUATIONS; i++) begin
      wait_until_clock(first + longint'(i) * MON_EVAL_CLOCKS);
      rd(REG_PDL, data);
      check(data[31] == 1'b1, "PDL not valid");
      pdl_sum += int'(data[7:0]);
      each = {each, $sformatf(" %0d", data[7:0])};
      rd(REG_DGD, data);
      check(data[31] == 1'b1, "DGD not valid");
      dgd_sum += int'(data[11:0]);
      each = {each, $sformatf("/%0d", data[11:0])};
      rd(REG_STATUS, status);
      check((status & STATUS_SEQ_MASK) == seq_field(SEQ_TRACK),
            "left SEQ_TRACK while the monitors were read");
    end
    link_stop();
  endtask

  // SNR at the BER 1e-3 point of each format with the taps held at the
  // identity, PDL and DGD of staged sets, then PDL in tracking on emulated
  // channels, each against the monitor accuracy section
  task automatic test_monitors();
    int unsigned     centre = (T - 1) / 2;
    int unsigned     build = (T == 7) ? 0 : 1;
    bit              full = 1'b0;
    int unsigned     readings = SNR_READINGS;
    longint unsigned first_block;
    real             snr_db;
    real             reading;
    real             gains;
    int              pdl_sum;
    int              dgd_sum;
    string           each;
    logic [31:0]     data;
    link_t           link;

    void'($value$plusargs("MON_FULL=%d", full));
    void'($value$plusargs("SNR_READINGS=%d", readings));

    // Consecutive windows of each format at the reset SNR_WINDOW, from the
    // third window on
    for (int unsigned format = 0; format < 3; format++) begin
      int expected = SNR_EXPECTED[build][format];
      int bound = SNR_BOUND[build][format];
      start_test();
      quiet_slice(format);
      snr_db      = snr_for_ber(format, 1.0e-3);
      link        = link_default();
      link.format = format;
      link.snr_db = snr_db;
      link_start(link);
      wsc_chan_config(link_chan, "pilots", 0.0);
      wait_blocks(2 * SNR_WINDOW_BLOCKS + 64);
      first_block = u_src.blocks_sent;
      for (int i = 0; i < readings; i++) begin
        while (u_src.blocks_sent < first_block + longint'(i) * SNR_WINDOW_BLOCKS) @(negedge clk);
        rd(REG_SNR, data);
        check(data[31] == 1'b1, "SNR not valid after two windows");
        for (int p = 0; p < 2; p++) begin
          int hundredths = 25 * int'(data[8*p+:8]);
          note($sformatf("SNR of %s, polarization %0d, window %0d: %.2f dB at Es/N0 %.2f dB, expected %.2f +- %.2f dB",
                         format_name(format), p, i, real'(hundredths) / 100.0, snr_db,
                         real'(expected) / 100.0, real'(bound) / 100.0));
          check(hundredths >= expected - bound && hundredths <= expected + bound, $sformatf(
                "SNR %.2f dB of %s polarization %0d outside its accuracy", real'(hundredths) / 100.0,
                format_name(format), p));
        end
      end
      // Identity taps read the PDL of the AGC gains alone
      rd(REG_AGC_GAIN, data);
      gains = 20.0 * $log10(real'(data[11:0]) / real'(data[27:16]));
      rd(REG_PDL, data);
      reading = real'(data[7:0]) / 10.0;
      note($sformatf("PDL of the identity taps %.1f dB, of the AGC gains %.2f dB", reading, gains));
      check(data[31] == 1'b1 && reading <= ((gains < 0.0) ? -gains : gains) + 0.15,
            "PDL of the identity taps beyond that of the AGC gains");
      link_stop();
    end

    // Rows 6.02 dB apart, with the AGC held at unity gain
    hard_reset(4);
    wr(REG_CTRL, 32'h0);
    for (int i = 0; i < COEF_WORDS; i++) begin
      int unsigned row_col = i / T;
      int unsigned tap = i % T;
      logic [31:0] word = 32'h0;
      if (row_col == 0 && tap == centre) word = 32'h400;
      if (row_col == 3 && tap == centre) word = 32'h200;
      wr(REG_COEF_STAGE + 12'(4 * i), word);
    end
    wr(REG_COEF_CMD, 32'h1);
    wait_clocks(2 * (16 * T + 32));
    expect_reg(REG_AGC_GAIN, 32'h0100_0100, '1, "AGC gains at unity for the staged sets");
    rd(REG_PDL, data);
    note($sformatf("PDL of rows 6.02 dB apart: %0d tenths of a dB", data[7:0]));
    check(data[31] == 1'b1 && data[7:0] >= 58 && data[7:0] <= 62, "PDL of rows 6.02 dB apart");

    // Rows one symbol apart
    for (int i = 0; i < COEF_WORDS; i++) begin
      int unsigned row_col = i / T;
      int unsigned tap = i % T;
      logic [31:0] word = 32'h0;
      if (row_col == 0 && tap == centre - 1) word = 32'h400;
      if (row_col == 3 && tap == centre + 1) word = 32'h400;
      wr(REG_COEF_STAGE + 12'(4 * i), word);
    end
    wr(REG_COEF_CMD, 32'h1);
    wait_clocks(2 * (16 * T + 32));
    rd(REG_DGD, data);
    note($sformatf("DGD of rows one symbol apart: %0d/256 symbol", data[11:0]));
    check(data[31] == 1'b1 && data[11:0] >= 248 && data[11:0] <= 264, "DGD of one symbol");
    rd(REG_PDL, data);
    check(data[7:0] == 8'h0, "PDL of rows of equal power");

    // PDL along the Y axis and at 45 degrees in tracking: 16-QAM at 3 dB,
    // or with +MON_FULL=1 every format and every PDL from 0 to 3 dB
    for (int unsigned format = 0; format < 3; format++) begin
      for (int level = 0; level < 4; level++) begin
        if (!full && (format != 1 || level != 3)) continue;
        for (int at_45 = 0; at_45 < 2; at_45++) begin
          int    low = PDL_LOW[build][format][at_45][level];
          int    high = PDL_HIGH[build][format][at_45][level];
          string what = $sformatf("%s, PDL %0d dB %s", format_name(format), level,
                                  at_45 ? "at 45 degrees" : "on the Y axis");
          monitor_point(format, real'(level), 0.0, at_45[0], pdl_sum, dgd_sum, each);
          note($sformatf("%s reads %.3f dB, expected %.2f to %.2f dB, evaluations PDL/DGD:%s", what,
                         real'(pdl_sum) / (10.0 * MON_EVALUATIONS), real'(low) / 100.0,
                         real'(high) / 100.0, each));
          // Mean in tenths against bounds in hundredths
          check(10 * pdl_sum >= low * MON_EVALUATIONS && 10 * pdl_sum <= high * MON_EVALUATIONS,
                $sformatf("%s outside its accuracy", what));
        end
      end
    end

  endtask

  // DGD in tracking, between the transmitted polarizations alone and
  // followed by a 45-degree rotation, against the expected reading of the
  // monitor accuracy section: half and one symbol, or with +MON_FULL=1 every
  // quarter symbol from 0 to 1
  task automatic test_monitors_dgd();
    int unsigned build = (T == 7) ? 0 : 1;
    bit          full = 1'b0;
    int          pdl_sum;
    int          dgd_sum;
    string       each;

    void'($value$plusargs("MON_FULL=%d", full));
    for (int step = 0; step < 5; step++) begin
      if (!full && step != 2 && step != 4) continue;
      for (int at_45 = 0; at_45 < 2; at_45++) begin
        int    low = DGD_LOW[build][step];
        int    high = DGD_HIGH[build][step];
        string what = $sformatf("DGD %.2f symbol%s", 0.25 * real'(step),
                                at_45 ? " at 45 degrees" : "");
        monitor_point(0, 0.0, 0.25 * real'(step), at_45[0], pdl_sum, dgd_sum, each);
        note($sformatf("%s reads %.4f symbol, expected %.3f to %.3f symbol, evaluations PDL/DGD:%s",
                       what, real'(dgd_sum) / (256.0 * MON_EVALUATIONS), real'(low) / 1000.0,
                       real'(high) / 1000.0, each));
        // Mean in 1/256 symbol against bounds in thousandths
        check(1000 * dgd_sum >= 256 * low * MON_EVALUATIONS
              && 1000 * dgd_sum <= 256 * high * MON_EVALUATIONS,
              $sformatf("%s outside its accuracy", what));
      end
    end
  endtask

  // ===========================================================================
  // cma_modulus
  // ===========================================================================

  // Plain CMA on a clean QPSK link, once with the reset modulus and once
  // with a committed QPSK modulus of 12000; the scoreboard compares every
  // output and register read with the model. The tap gain falls towards
  // sqrt(12000/16384) = 0.856 of the first run, and settled at 0.91 to 0.92
  // in these runs, so the check asks for a fall of at least 5 %.
  task automatic test_cma_modulus();
    real         gain[2];
    int          re;
    int          im;
    logic [31:0] data;
    link_t       link;

    for (int run = 0; run < 2; run++) begin
      start_test();
      wr(REG_ACQ_CMA, 32'h0000_FFFF);
      wr(REG_FREQ, 32'h0000_4640);
      wr(REG_FORMAT, 32'h0);
      if (run == 1) wr(REG_CMA_MOD_A, 32'h547B_2EE0);
      commit_next();
      link        = link_default();
      link.snr_db = 25.0;
      link_start(link);
      wait_blocks((S == 16) ? 1500 : 6000);
      expect_reg(REG_CMA_MOD_A + ACTIVE_OFFSET, (run == 1) ? 32'h547B_2EE0 : 32'h547B_4000, '1,
                 "active CMA_MOD_A");
      expect_reg(REG_STATUS, 32'(ERR_CMA) << 18, 32'h000C_0000, "plain CMA drives adaptation");

      // Root of the mean row energy of the taps
      wr(REG_COEF_CMD, 32'h2);
      gain[run] = 0.0;
      for (int i = 0; i < COEF_WORDS; i++) begin
        rd(REG_COEF_SNAP + 12'(4 * i), data);
        re = int'($signed(data[11:0]));
        im = int'($signed(data[27:16]));
        gain[run] += real'(re * re + im * im);
      end
      gain[run] = $sqrt(gain[run] / 2.0);
      note($sformatf("tap gain %.1f with the QPSK modulus %0d", gain[run],
                     (run == 1) ? 12000 : 16384));
      link_stop();
    end
    check(gain[1] / gain[0] > 0.80 && gain[1] / gain[0] < 0.95, $sformatf(
          "tap gains %.1f and %.1f do not follow the lower modulus", gain[0], gain[1]));
  endtask

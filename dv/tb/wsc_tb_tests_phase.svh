// =============================================================================
// wsc_tb_tests_phase.svh: phase check false alarms and a caught false lock
// =============================================================================

  // ===========================================================================
  // Phase statistic
  // ===========================================================================

  // Every window that the pilot check judges gives its differential mean
  // phase in degrees, atan2(V, U) of the full window sums, read from the
  // check's own judge register
  real             phase_sum = 0.0;
  real             phase_square = 0.0;
  real             phase_largest = 0.0;
  real             phase_last = 0.0;
  longint unsigned phase_windows = 0;

  always @(posedge clk) begin
    if (u_dut.u_pilot.u_check.judge_q === 1'b1) begin : judged
      real ds[2];
      real as[2];
      real degrees;
      for (int o = 0; o < 2; o++) begin
        ds[o] = real'(u_dut.u_pilot.u_check.judge_diff_q[o]);
        as[o] = real'(u_dut.u_pilot.u_check.judge_span_q[o]);
      end
      degrees = $atan2(ds[0] * as[1] - ds[1] * as[0], as[0] * as[1] + ds[0] * ds[1]) / DEGREE;
      phase_last = degrees;
      phase_sum += degrees;
      phase_square += degrees * degrees;
      if (magnitude(degrees) > phase_largest) phase_largest = magnitude(degrees);
      phase_windows++;
    end
  end

  function automatic void phase_restart();
    phase_sum = 0.0;
    phase_square = 0.0;
    phase_largest = 0.0;
    phase_windows = 0;
  endfunction

  // Deviation in degrees of the statistic from pilot noise alone: a corner
  // pilot has the SNR Es/N0 * 3*(sqrt(M)-1)^2/(M-1), its phase error the
  // deviation 1/sqrt(2*SNR), and the difference of two 56-pilot means
  // sqrt(2/56) of that
  function automatic real phase_deviation(input int unsigned format, input real es_n0_db);
    real points = (format == 0) ? 4.0 : (format == 1) ? 16.0 : 64.0;
    real corner = 3.0 * ($sqrt(points) - 1.0) ** 2 / (points - 1.0);
    real snr = $pow(10.0, es_n0_db / 10.0) * corner;
    return $sqrt(2.0 / 56.0) / $sqrt(2.0 * snr) / DEGREE;
  endfunction

  // ===========================================================================
  // phase_alarm
  // ===========================================================================

  // False alarms of the phase check in tracking. Each format acquires on a
  // random unitary matrix (ALARM_JONES 1, or 0 for the identity) at
  // ALARM_ACQ_DB, then the SNR drops to the
  // format's SNR of BER 1e-3 and the slice tracks for ALARM_SYMBOLS symbols
  // per polarization after two frames of settling. ALARM_THRESH, when
  // given, replaces PILOT.PHASE_THRESH. A wrong-data report, a sequencer
  // move or a judged window short of the count fails. The mean of the
  // statistic must lie within ALARM_MEAN derived deviations of zero and its
  // deviation below ALARM_SPREAD times the derived one, each widened by
  // three standard errors of its estimate over the windows counted.
  localparam real ALARM_MEAN = 1.0;
  localparam real ALARM_SPREAD = 1.25;

  task automatic test_phase_alarm();
    longint unsigned symbols = 65536;
    real             acquire_db = 30.0;
    int unsigned     first = 0;
    int unsigned     last = 2;
    int              jones = 1;
    int              thresh = -1;

    if (!$value$plusargs("ALARM_SYMBOLS=%d", symbols)) symbols = 65536;
    if ($value$plusargs("ALARM_ACQ_DB=%f", acquire_db)) begin
    end
    if ($value$plusargs("ALARM_FORMAT=%d", first)) last = first;
    if (!$value$plusargs("ALARM_JONES=%d", jones)) jones = 1;
    if (!$value$plusargs("ALARM_THRESH=%d", thresh)) thresh = -1;
    for (int unsigned format = first; format <= last; format++) begin
      link_t           link = link_default();
      real             snr_db = snr_for_ber(format, TARGET_BER);
      real             derived = phase_deviation(format, snr_db);
      real             threshold;
      real             mean;
      real             deviation;
      real             ber;
      real             mean_bound;
      real             spread_bound;
      longint unsigned windows;
      logic [31:0]     data;
      logic [31:0]     wrong;
      logic [31:0]     moves;
      logic [31:0]     status;
      logic [31:0]     pilots;

      start_test();
      link.format    = format;
      link.jones     = jones;
      link.snr_db    = acquire_db;
      link.chan_seed = seed * 100 + 60 + format;
      link.delay     = rng.range(0, 15);
      if (thresh >= 0) begin
        rd(REG_PILOT, data);
        wr(REG_PILOT, {8'(thresh), data[23:0]});
      end
      acquire_link(link, $sformatf("%s acquisition at %.1f dB", format_name(format), acquire_db));
      wsc_chan_config(link_chan, "snr_db", snr_db);
      wait_blocks(2 * FRAME_BLOCKS);
      rd(REG_PILOT, data);
      threshold = $atan(real'(data[31:24]) * ((format == 0) ? 2.0 : 1.0) / 128.0) / DEGREE;
      wr(REG_CNT_WRONG, 32'h0);
      wr(REG_EVENT, 32'hFFFF_FFFF);
      rd(REG_CNT_SEQ, moves);
      wsc_chan_config(link_chan, "align_after", wsc_chan_stat(link_chan, "blocks_out") * real'(S));
      wsc_chan_config(link_chan, "track_quadrant", 0.0);
      phase_restart();
      wait_blocks(symbols / S);
      windows = phase_windows;
      mean = (windows > 0) ? phase_sum / real'(windows) : 0.0;
      deviation = (windows > 1) ? $sqrt((phase_square - real'(windows) * mean * mean) /
                                        real'(windows - 1)) : 0.0;
      mean_bound = ALARM_MEAN * derived +
                   3.0 * deviation / $sqrt(real'((windows > 0) ? windows : 1));
      spread_bound = ALARM_SPREAD * derived *
                     (1.0 + 3.0 / $sqrt(2.0 * real'((windows > 1) ? windows - 1 : 1)));
      ber = wsc_chan_ber(link_chan);
      rd(REG_CNT_WRONG, wrong);
      rd(REG_STATUS, status);
      rd(REG_PILOT_STAT, pilots);
      expect_reg(REG_CNT_SEQ, moves, '1, $sformatf("%s: sequencer moved while tracking",
                                                    format_name(format)));
      $display(
          "PHASE ALARM %s Es/N0 %.2f dB: %0d symbols, %0d windows judged, %0d wrong-data reports, BER %.3e; statistic mean %.3f deg (bound %.3f), deviation %.3f deg (bound %.3f), largest %.2f deg; derived deviation %.3f deg, threshold %.2f deg (%.1f derived, %.1f measured deviations)",
          format_name(format), snr_db, symbols, windows, wrong, ber, mean, mean_bound, deviation,
          spread_bound, phase_largest, derived, threshold, threshold / derived,
          threshold / ((deviation > 0.0) ? deviation : derived));
      check(status[15:12] == 4'(SEQ_TRACK), $sformatf("%s: sequencer in state %0d after the run",
                                                      format_name(format), status[15:12]));
      check(wrong == 0, $sformatf("%s: %0d wrong-data reports in tracking", format_name(format),
                                  wrong));
      check((pilots & (PILOT_RESOLVED | PILOT_WRONG)) == PILOT_RESOLVED, $sformatf(
            "%s: pilots not resolved after the run, %s", format_name(format),
            pilot_words(pilots)));
      check(windows + 2 >= symbols / FRAME_SYMBOLS, $sformatf(
            "%s: %0d windows judged in %0d frames", format_name(format), windows,
            symbols / FRAME_SYMBOLS));
      check(magnitude(mean) <= mean_bound, $sformatf(
            "%s: mean phase statistic %.3f deg beyond its bound %.3f deg", format_name(format),
            mean, mean_bound));
      check(deviation <= spread_bound, $sformatf(
            "%s: deviation of the phase statistic %.3f deg above its bound %.3f deg (derived %.3f deg)",
            format_name(format), deviation, spread_bound, derived));
      link_stop();
    end
  endtask

  // ===========================================================================
  // dpc_false_caught
  // ===========================================================================

  // The 64-QAM false lock of dpc_false_lock staged at FL_ANGLE, by default 13
  // degrees in the product build and 16 in the layout build, and held in
  // SEQ_DPC. These are the smallest starts from which seed 1 holds the false
  // lock with the reset leakage. From any start of 13 to 24 degrees the set
  // settles near 15 degrees (layout) or 18 degrees (product) within two
  // frames, and whether it stays there for the hold is decided by the noise
  // rather than by the start: the layout build leaves it from 15 and 18
  // degrees with seed 1. A search of no pairs and the hunt follow, the
  // pilots lock on the false state, and the phase check must raise wrong
  // data (WRONG event, CNT_WRONG, PHASE_OK clear) and keep the sequencer out
  // of SEQ_TRACK. A commit of the reset search length and a hunt of two
  // frames then lets the search of the next retry rotate the set out of the
  // false lock, and the slice must track with clean frames. The short hunt
  // is needed because DPC, which runs on in the hunt, can leave the false
  // lock by itself in the product build after some frames.
  task automatic test_dpc_false_caught();
    int              angle_deg = (S == 16) ? -13 : -16;
    int unsigned     hold_frames = (S == 16) ? 8 : 6;
    real             degrees;
    real             held_degrees;
    real             carrier;
    logic [31:0]     data;
    logic [31:0]     pilots;
    logic [31:0]     wrong;
    logic [31:0]     status;
    longint unsigned limit;
    bit              tracked_early = 1'b0;
    real             ber;
    real             bits;
    bit              clean;
    link_t           link;

    if (!$value$plusargs("FL_ANGLE=%d", angle_deg)) angle_deg = (S == 16) ? -13 : -16;
    if (!$value$plusargs("FL_FRAMES=%d", hold_frames)) hold_frames = (S == 16) ? 8 : 6;
    start_test();
    link = still_link(2, 30.0);
    wr(REG_FORMAT, 32'h2);
    wr(REG_ACQ_CMA, {16'(1024 / S), 16'(1024 / S)});
    wr(REG_ACQ_DPC, {16'(1024 / S), 16'hFFFF});
    wr(REG_ACQ_HUNT, {8'h0, 4'd4, 4'd2, 16'(8 * FRAME_BLOCKS)});
    wr(REG_FLS, {16'd256, 16'd0});
    wr(REG_GAINS, {20'h0, 4'(FL64_MU_DPC), 8'h8});
    commit_next();
    stage_turned(real'(angle_deg));
    link_start(link);
    wr(REG_CTRL, 32'hE);
    wait_seq(SEQ_DPC, 8 * 1024 / S, "staged start to SEQ_DPC");

    // Hold: DPC adapts, no search
    for (int frame = 0; frame < int'(hold_frames); frame += 2) begin
      wait_blocks(2 * FRAME_BLOCKS);
      read_differences(degrees, carrier);
      note($sformatf("hold, frame %0d: differential phase %.1f degrees (%.1f at the carrier)",
                     frame + 2, degrees, carrier));
      check(magnitude(quarter_difference(degrees)) > FL64_LEFT, $sformatf(
            "64-QAM left the false lock without a search: %.1f degrees after %0d frames",
            degrees, frame + 2));
    end
    held_degrees = degrees;
    expect_reg(REG_CNT_ROTATE, 32'h0, '1, "no rotation while held");

    // A search of no pairs and the hunt: wrong data, no tracking
    wr(REG_ACQ_DPC, {16'(1024 / S), 16'h1});
    commit_next();
    wait_pilot(PILOT_LOCK | PILOT_WRONG | PILOT_PHASE_OK, PILOT_LOCK | PILOT_WRONG, 12,
               "phase check on the held false lock", pilots);
    read_difference(degrees);
    rd(REG_STATUS, status);
    rd(REG_CNT_WRONG, wrong);
    note($sformatf("held at %.1f degrees, %.1f degrees when judged, phase statistic of the last window %.2f degrees: %s, CNT_WRONG %0d, sequencer state %0d",
                   held_degrees, degrees, phase_last, pilot_words(pilots), wrong,
                   status[15:12]));
    check(wrong >= 1, "no wrong-data report counted");
    expect_reg(REG_EVENT, 32'h1 << EV_WRONG, 32'h1 << EV_WRONG, "WRONG event flag");
    check(status[15:12] != 4'(SEQ_TRACK), "SEQ_TRACK entered in the false lock");
    expect_reg(REG_CNT_ROTATE, 32'h0, '1, "no rotation from a search of no pairs");

    // The search of the reset length at the next retry, then tracking
    wr(REG_FLS, {16'd256, 16'd128});
    wr(REG_ACQ_HUNT, {8'h0, 4'd4, 4'd2, 16'(2 * FRAME_BLOCKS)});
    commit_next();
    limit = u_src.blocks_sent + 16 * FRAME_BLOCKS;
    do begin
      wait_blocks(8);
      @(posedge clk);
      rd(REG_CNT_ROTATE, data);
      rd(REG_STATUS, status);
      if (status[15:12] == 4'(SEQ_TRACK) && data == 0) tracked_early = 1'b1;
    end while (data == 0 && !tracked_early && u_src.blocks_sent < limit);
    if (tracked_early) begin
      read_difference(degrees);
      note($sformatf("SEQ_TRACK with no rotation at %.1f degrees", degrees));
    end
    check(!tracked_early, "SEQ_TRACK reached before the search rotated out of the false lock");
    check(data >= 1, "no rotation from the search after the wrong data");
    wait_seq(SEQ_TRACK, 16 * FRAME_BLOCKS, "tracking after the search");
    read_difference(degrees);
    rd(REG_PILOT_STAT, pilots);
    note($sformatf("after the search: differential phase %.1f degrees, %0d rotations, %s", degrees,
                   data, pilot_words(pilots)));
    check(magnitude(quarter_difference(degrees)) < FL64_TRUE, $sformatf(
          "differential phase %.1f degrees after the search", degrees));
    check((pilots & (PILOT_RESOLVED | PILOT_WRONG)) == PILOT_RESOLVED,
          "pilots not resolved in SEQ_TRACK");
    count_frames(2, ber, bits, clean);
    note($sformatf("tracking: BER %.3e over %.0f bits", ber, bits));
    check(clean, "assignment or quadrant wrong in tracking after the escape");
    check(ber < 1.0e-3, $sformatf("BER %.3e in tracking after the escape", ber));
    link_stop();
  endtask

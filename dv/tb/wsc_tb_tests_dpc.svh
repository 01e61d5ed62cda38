// =============================================================================
// wsc_tb_tests_dpc.svh: differential phase, false locks and full acquisition
// =============================================================================

  // ===========================================================================
  // Helpers
  // ===========================================================================

  localparam real DEGREE = 3.141592653589793 / 180.0;

  import "DPI-C" function real wsc_algo_stat(
    input chandle m,
    input string  key
  );

  // Sequencer state of the double-precision model in tracking
  localparam real ALGO_SEQ_TRACK = 6.0;

  // Differential phase arg M00 - arg M11 in degrees of the sums over taps
  // first to last, on an identity channel; the carrier recovery takes the
  // common phase
  function automatic real tap_difference(input logic [31:0] words[], input int first,
                                         input int last);
    real a_re = 0.0;
    real a_im = 0.0;
    real b_re = 0.0;
    real b_im = 0.0;
    real re;
    real im;
    for (int t = first; t <= last; t++) begin
      a_re += real'(coef_field(words[t][11:0]));
      a_im += real'(coef_field(words[t][27:16]));
      b_re += real'(coef_field(words[3*T+t][11:0]));
      b_im += real'(coef_field(words[3*T+t][27:16]));
    end
    re = a_re * b_re + a_im * b_im;
    im = a_im * b_re - a_re * b_im;
    return $atan2(im, re) / DEGREE;
  endfunction

  // The centre taps alone
  function automatic real centre_difference(input logic [31:0] words[]);
    return tap_difference(words, (T - 1) / 2, (T - 1) / 2);
  endfunction

  // The response at the carrier, the sums over every tap
  function automatic real carrier_difference(input logic [31:0] words[]);
    return tap_difference(words, 0, T - 1);
  endfunction

  // The same, modulo a quarter turn, in [-45, 45)
  function automatic real quarter_difference(input real degrees);
    real value = degrees;
    while (value >= 45.0) value -= 90.0;
    while (value < -45.0) value += 90.0;
    return value;
  endfunction

  function automatic real magnitude(input real value);
    return (value < 0.0) ? -value : value;
  endfunction

  task automatic read_difference(output real degrees);
    real carrier;
    read_differences(degrees, carrier);
  endtask

  // Centre taps and carrier from one snapshot of the set
  task automatic read_differences(output real degrees, output real carrier);
    logic [31:0] words[];
    snapshot_set(words);
    degrees = centre_difference(words);
    carrier = carrier_difference(words);
  endtask

  // Staged start with row 1 turned by the angle (degrees) against row 0,
  // loaded by the sequencer with adaptation off and no block in flight
  task automatic stage_turned(input real degrees);
    stage_rotated(degrees * DEGREE);
  endtask

  // Identity channel of one format at a high SNR, no frequency offset
  function automatic link_t still_link(input int unsigned format, input real snr_db);
    link_t link = link_default();
    link.format = format;
    link.jones  = 0;
    link.snr_db = snr_db;
    link.delay  = rng.range(0, 31);
    return link;
  endfunction

  function automatic string pilot_words(input logic [31:0] data);
    return $sformatf("PILOT_STATUS 0x%08h (lock %0d, wrong %0d, phase ok %0d, quadrants %0d %0d)",
                     data, data[0], data[13], data[14], data[5:4], data[7:6]);
  endfunction

  // ===========================================================================
  // dpc_false_lock
  // ===========================================================================

  // 64-QAM keeps a static DPC false lock near 0.3 rad, 16-QAM none (the
  // acq_false_lock runs). The staged start turns row 0 by 20 degrees
  // against row 1 (FL_ANGLE), and the sequencer stays in SEQ_DPC
  // (ACQ_DPC.DPC at its largest), so no search runs while DPC adapts. The
  // DPC gain is 2^-8, because at the reset 2^-6 the layout build left the
  // false lock for the true one within two frames in every run from 17 to
  // 22 degrees of either sign. The differential phase of the centre taps
  // must stay in the false lock over the hold. A commit of a short DPC
  // duration then lets the sequencer run the search, which must rotate the
  // set out of the false lock and reach SEQ_TRACK with the right assignment
  // and quadrant.
  localparam real FL64_LEFT = 10.0;
  localparam real FL64_TRUE = 4.0;
  localparam int unsigned FL64_MU_DPC = 8;

  task automatic test_dpc_false_lock();
    int          angle_deg = -20;
    int unsigned hold_frames = (S == 16) ? 12 : 8;
    real         snr_db = 30.0;
    int unsigned mu_dpc = FL64_MU_DPC;
    real         degrees;
    real         start_degrees;
    logic [31:0] data;
    logic [31:0] pilots;
    real         ber;
    real         bits;
    bit          clean;
    link_t       link;

    if (!$value$plusargs("FL_ANGLE=%d", angle_deg)) angle_deg = -20;
    if ($value$plusargs("FL_SNR_DB=%f", snr_db)) begin
    end
    if (!$value$plusargs("FL_FRAMES=%d", hold_frames)) hold_frames = (S == 16) ? 12 : 8;
    if (!$value$plusargs("FL_MU_DPC=%d", mu_dpc)) mu_dpc = FL64_MU_DPC;

    start_test();
    link = still_link(2, snr_db);
    wr(REG_FORMAT, 32'h2);
    wr(REG_ACQ_CMA, {16'(1024 / S), 16'(1024 / S)});
    wr(REG_ACQ_DPC, {16'(1024 / S), 16'hFFFF});
    wr(REG_GAINS, {20'h0, 4'(mu_dpc), 8'h8});
    commit_next();
    stage_turned(real'(angle_deg));
    read_difference(start_degrees);
    link_start(link);
    wr(REG_CTRL, 32'hE);
    wait_seq(SEQ_DPC, 8 * 1024 / S, "staged start to SEQ_DPC");

    // Hold: DPC adapts, no search
    for (int frame = 0; frame < int'(hold_frames); frame += 2) begin
      wait_blocks(2 * FRAME_BLOCKS);
      read_difference(degrees);
      rd(REG_PILOT_STAT, pilots);
      note($sformatf("hold, frame %0d: differential phase %.1f degrees, %s", frame + 2, degrees,
                     pilot_words(pilots)));
      check(magnitude(quarter_difference(degrees)) > FL64_LEFT, $sformatf(
            "64-QAM left the false lock without a search: %.1f degrees after %0d frames",
            degrees, frame + 2));
    end
    expect_reg(REG_STATUS, seq_field(SEQ_DPC), STATUS_SEQ_MASK, "held in SEQ_DPC");
    expect_reg(REG_CNT_ROTATE, 32'h0, '1, "no rotation while held");
    expect_reg(REG_EVENT, 32'h0, 32'h1 << EV_FLS_DONE, "no search while held");
    note($sformatf("staged %0d degrees (%.1f in the loaded taps), held at %.1f degrees", angle_deg,
                   start_degrees, degrees));

    // Escape by the search
    wr(REG_ACQ_DPC, {16'(1024 / S), 16'h1});
    commit_next();
    wait_seq(SEQ_TRACK, 16 * FRAME_BLOCKS, "search, settling and hunt after the hold");
    rd(REG_FLS_CMD, data);
    note($sformatf("FLS_CMD 0x%08h after the search", data));
    check(data[24] == 1'b1 && data[25] == 1'b0, "the search requested no rotation");
    rd(REG_CNT_ROTATE, data);
    check(data >= 1, "no rotation applied");
    read_difference(degrees);
    rd(REG_PILOT_STAT, pilots);
    note($sformatf("after the search: differential phase %.1f degrees, %0d rotations, %s",
                   degrees, data, pilot_words(pilots)));
    check(magnitude(quarter_difference(degrees)) < FL64_TRUE, $sformatf(
          "differential phase %.1f degrees after the search", degrees));
    check((pilots & (PILOT_RESOLVED | PILOT_WRONG)) == PILOT_RESOLVED,
          "pilots not resolved in SEQ_TRACK");
    count_frames(2, ber, bits, clean);
    note($sformatf("tracking: BER %.3e over %.0f bits, swap %0.0f, quadrants %0.0f %0.0f", ber,
                   bits, wsc_chan_stat(link_chan, "swap"), wsc_chan_stat(link_chan, "quad_x"),
                   wsc_chan_stat(link_chan, "quad_y")));
    check(clean, "assignment or quadrant wrong in tracking after the escape");
    check(ber < 1.0e-3, $sformatf("BER %.3e in tracking after the escape", ber));
    link_stop();
  endtask

  // ===========================================================================
  // dpc_false_missed
  // ===========================================================================

  // The 64-QAM false lock of dpc_false_lock, held in SEQ_DPC, then a search
  // that finds nothing (FLS.PAIRS 0) and the hunt. The phase check must
  // report wrong data and keep the sequencer out of SEQ_TRACK, as it does
  // for 28 degrees in 16-QAM, because MDDA would hold the false state.
  task automatic test_dpc_false_lock_missed();
    int          angle_deg = -20;
    real         degrees;
    logic [31:0] data;
    logic [31:0] pilots;
    logic [31:0] status;
    logic [31:0] wrong;
    real         ber;
    real         bits;
    bit          clean;
    longint unsigned limit;
    link_t       link;

    if (!$value$plusargs("FL_ANGLE=%d", angle_deg)) angle_deg = -20;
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
    wait_blocks(6 * FRAME_BLOCKS);
    read_difference(degrees);
    note($sformatf("false lock held at %.1f degrees", degrees));
    check(magnitude(quarter_difference(degrees)) > FL64_LEFT, $sformatf(
          "64-QAM left the false lock without a search: %.1f degrees", degrees));

    // A search of no pairs, settling and the hunt, watched in every other
    // clock until SEQ_TRACK, where the differential phase is read
    wr(REG_ACQ_DPC, {16'(1024 / S), 16'h1});
    commit_next();
    limit = u_src.blocks_sent + 12 * FRAME_BLOCKS;
    do begin
      rd(REG_STATUS, status);
    end while (status[15:12] != 4'(SEQ_TRACK) && u_src.blocks_sent < limit);
    read_difference(degrees);
    rd(REG_PILOT_STAT, pilots);
    rd(REG_CNT_WRONG, wrong);
    rd(REG_CNT_ROTATE, data);
    note($sformatf("first SEQ_TRACK after the missed search: state %0d, differential phase %.1f degrees, %s, CNT_WRONG %0d, %0d rotations",
                   status[15:12], degrees, pilot_words(pilots), wrong, data));
    check(data == 0, "a search of no pairs rotated");
    check(status[15:12] != 4'(SEQ_TRACK) || magnitude(quarter_difference(degrees)) < FL64_LEFT,
          $sformatf("SEQ_TRACK entered in the 64-QAM false lock at %.1f degrees", degrees));

    // What MDDA makes of it
    if (status[15:12] == 4'(SEQ_TRACK)) begin
      wait_blocks(4 * FRAME_BLOCKS);
      read_difference(degrees);
      rd(REG_STATUS, status);
      rd(REG_CNT_WRONG, wrong);
      count_frames(2, ber, bits, clean);
      note($sformatf("four frames later: state %0d, differential phase %.1f degrees, CNT_WRONG %0d, then BER %.3e over %.0f bits",
                     status[15:12], degrees, wrong, ber, bits));
    end
    link_stop();
  endtask

  // ===========================================================================
  // dpc_phase_wrong
  // ===========================================================================

  // 16-QAM with output Y 28 degrees from X after a search that found
  // nothing (FLS.PAIRS 0 picks offset 0 at once), adaptation off so the
  // staged angle stays. The corner pilots keep their quadrants, so the
  // pilots lock, and the phase check must report wrong data (WRONG event,
  // PILOT_STATUS.WRONG_DATA, PHASE_OK clear), which keeps the sequencer out
  // of SEQ_TRACK. A commit of the reset search length and the hunt timeout
  // then run the search again, which must rotate the set, and the slice
  // must go on to SEQ_TRACK with clean frames.
  task automatic test_dpc_phase_wrong();
    real             degrees;
    real             carrier;
    logic [31:0]     data;
    logic [31:0]     pilots;
    logic [31:0]     wrong;
    logic [31:0]     status;
    logic [31:0]     search;
    longint unsigned limit;
    real             ber;
    real             bits;
    bit              clean;
    link_t           link;

    start_test();
    link = still_link(1, 25.0);
    wr(REG_FORMAT, 32'h1);
    wr(REG_ACQ_CMA, 32'h0);
    wr(REG_ACQ_DPC, {16'(1024 / S), 16'h0});
    wr(REG_ACQ_HUNT, {8'h0, 4'd4, 4'd2, 16'(8 * FRAME_BLOCKS)});
    wr(REG_FLS, {16'd256, 16'd0});
    commit_next();
    stage_turned(28.0);
    link_start(link);
    wr(REG_CTRL, 32'hC);
    wait_seq(SEQ_HUNT, 4 * FRAME_BLOCKS, "missed search to SEQ_HUNT");
    rd(REG_FLS_CMD, data);
    check(data[24] == 1'b0, "the search of length 0 requested a rotation");
    expect_reg(REG_EVENT, 32'h1 << EV_FLS_DONE, 32'h1 << EV_FLS_DONE, "the first search completed");
    read_difference(degrees);
    note($sformatf("left after the search: differential phase %.1f degrees, FLS_CMD 0x%08h",
                   degrees, data));
    check(magnitude(degrees + 28.0) < 1.0, $sformatf("differential phase %.1f, not -28 degrees",
                                                      degrees));

    // Wrong data from the phase check, and no tracking
    wait_pilot(PILOT_LOCK | PILOT_WRONG | PILOT_PHASE_OK, PILOT_LOCK | PILOT_WRONG, 8,
               "phase check on the 28 degree state", pilots);
    rd(REG_STATUS, status);
    rd(REG_CNT_WRONG, wrong);
    note($sformatf("28 degrees: %s, CNT_WRONG %0d, sequencer state %0d", pilot_words(pilots), wrong,
                   status[15:12]));
    check(wrong >= 1, "no wrong-data report counted");
    expect_reg(REG_EVENT, 32'h1 << EV_WRONG, 32'h1 << EV_WRONG, "WRONG event flag");
    check(status[15:12] == 4'(SEQ_HUNT), "sequencer not held in SEQ_HUNT by the wrong data");
    expect_reg(REG_CNT_ROTATE, 32'h0, '1, "no rotation before the search runs again");

    // The search again, with its reset length, then tracking
    wr(REG_FLS, {16'd256, 16'd128});
    commit_next();
    limit = u_src.blocks_sent + 12 * FRAME_BLOCKS;
    do begin
      wait_blocks(8);
      @(posedge clk);
      rd(REG_CNT_ROTATE, data);
      rd(REG_STATUS, status);
      check(status[15:12] != 4'(SEQ_TRACK) || data != 0,
            "SEQ_TRACK reached with the 28 degree state");
    end while (data == 0 && u_src.blocks_sent < limit);
    check(data >= 1, "no rotation from the search after the wrong data");
    rd(REG_FLS_CMD, search);
    note($sformatf("rotation seen in sequencer state %0d, FLS_CMD 0x%08h, %0d blocks after the commit",
                   status[15:12], search, u_src.blocks_sent - (limit - 12 * FRAME_BLOCKS)));
    wr(REG_CTRL, 32'hE);
    wait_seq(SEQ_TRACK, 16 * FRAME_BLOCKS, "tracking after the search");
    read_differences(degrees, carrier);
    note($sformatf("after the search: differential phase at the carrier %.1f degrees", carrier));
    rd(REG_PILOT_STAT, pilots);
    rd(REG_CNT_SEQ, data);
    note($sformatf("after the search: differential phase %.1f degrees, phase statistic of the last window %.2f degrees, %s, %0d sequencer moves",
                   degrees, tb_top.phase_last, pilot_words(pilots), data));
    check(magnitude(quarter_difference(degrees)) < 3.0, $sformatf(
          "differential phase %.1f degrees after the search", degrees));
    check((pilots & (PILOT_RESOLVED | PILOT_WRONG)) == PILOT_RESOLVED,
          "pilots not resolved in SEQ_TRACK");
    count_frames(2, ber, bits, clean);
    note($sformatf("tracking: BER %.3e over %.0f bits", ber, bits));
    check(clean, "assignment or quadrant wrong in tracking");
    check(ber < 1.0e-3, $sformatf("BER %.3e in tracking", ber));
    link_stop();
  endtask

  // ===========================================================================
  // dpc_lock_rotate
  // ===========================================================================

  // A false-lock rotation while the pilots hold frame lock in SEQ_TRACK.
  // Row 1 starts 8 degrees behind row 0 with adaptation off, which the
  // phase check passes, because the difference is below its 9.75 degrees
  // (PHASE_THRESH 22). The search started by FLS_CMD then turns the
  // difference by its offset in [0, pi/2), here near 82 degrees, so one
  // output moves by a quarter turn against the carrier recovery and its
  // quadrant must be resolved again under the new epoch. The rotation must
  // raise no wrong data and no loss of lock, the sequencer must stay in
  // SEQ_TRACK, and the frames after it must be clean.
  task automatic test_dpc_lock_rotate();
    real         degrees;
    logic [31:0] data;
    logic [31:0] pilots_before;
    logic [31:0] pilots;
    logic [31:0] epoch;
    real         ber;
    real         bits;
    bit          clean;
    link_t       link;

    start_test();
    link = still_link(1, 25.0);
    wr(REG_FORMAT, 32'h1);
    wr(REG_ACQ_CMA, 32'h0);
    wr(REG_ACQ_DPC, {16'(1024 / S), 16'h0});
    wr(REG_FLS, {16'd256, 16'd0});
    commit_next();
    stage_turned(-8.0);
    link_start(link);
    wr(REG_CTRL, 32'hC);
    wait_seq(SEQ_TRACK, 12 * FRAME_BLOCKS, "tracking at 8 degrees");
    count_frames(3, ber, bits, clean);
    check(clean && ber < 1.0e-3, $sformatf("frames before the rotation not clean: BER %.3e", ber));
    rd(REG_PILOT_STAT, pilots_before);
    rd(REG_STATUS, epoch);
    read_difference(degrees);
    note($sformatf("before the rotation: differential phase %.1f degrees, %s", degrees,
                   pilot_words(pilots_before)));
    check((pilots_before & (PILOT_RESOLVED | PILOT_WRONG)) == PILOT_RESOLVED,
          "pilots not resolved before the rotation");
    wr(REG_EVENT, 32'hFFFF_FFFF);
    wr(REG_CNT_WRONG, 32'h0);
    wr(REG_CNT_UNLOCK, 32'h0);
    wr(REG_CNT_ROTATE, 32'h0);

    // The search of the reset length, started by software
    wr(REG_FLS, {16'd256, 16'd128});
    commit_next();
    wait_blocks(FRAME_BLOCKS + 8);
    wr(REG_FLS_CMD, 32'h1);
    do begin
      wait_blocks(4);
      @(posedge clk);
      rd(REG_FLS_CMD, data);
    end while (data[0] == 1'b1);
    wait_clocks(T + 8);
    note($sformatf("FLS_CMD 0x%08h after the search", data));
    check(data[24] == 1'b1 && data[25] == 1'b0, "the search requested no rotation");
    check(data[21:16] >= 6'(32 * 3 / 4), $sformatf(
          "best offset %0d is not the large turn the test needs", data[21:16]));
    expect_reg(REG_CNT_ROTATE, 32'h1, '1, "one rotation applied");
    expect_reg(REG_STATUS, 32'((epoch[11:8] + 1) % 16) << STATUS_EPOCH_SHIFT, 32'h0000_0F00,
               "epoch after the rotation");

    // Locked through the rotation, the quadrant resolved again
    wait_blocks(4 * FRAME_BLOCKS);
    read_difference(degrees);
    rd(REG_PILOT_STAT, pilots);
    note($sformatf("after the rotation: differential phase %.1f degrees, %s", degrees,
                   pilot_words(pilots)));
    check(magnitude(quarter_difference(degrees)) < 3.0, $sformatf(
          "differential phase %.1f degrees after the rotation", degrees));
    check((pilots & (PILOT_RESOLVED | PILOT_WRONG)) == PILOT_RESOLVED,
          "pilots not resolved after the rotation");
    check(pilots[7:4] != pilots_before[7:4], "no quadrant correction moved with the rotation");
    expect_reg(REG_CNT_WRONG, 32'h0, '1, "no wrong data from the rotation");
    expect_reg(REG_CNT_UNLOCK, 32'h0, '1, "no loss of lock from the rotation");
    expect_reg(REG_EVENT, 32'h0, (32'h1 << EV_WRONG) | (32'h1 << EV_UNLOCK) | (32'h1 << EV_LOCK),
               "no WRONG, UNLOCK or LOCK event");
    expect_reg(REG_STATUS, seq_field(SEQ_TRACK), STATUS_SEQ_MASK, "still in SEQ_TRACK");

    // The downstream model keeps the alignment and quadrants found before
    // the rotation, so a quadrant left uncorrected shows as errors
    wsc_chan_restart_count(link_chan);
    wait_blocks(2 * FRAME_BLOCKS);
    ber = wsc_chan_ber(link_chan);
    bits = wsc_chan_stat(link_chan, "bits");
    clean = wsc_chan_stat(link_chan, "swap") == 0.0 && wsc_chan_stat(link_chan, "quad_x") == 0.0 &&
            wsc_chan_stat(link_chan, "quad_y") == 0.0 && bits > 0.0;
    note($sformatf("after the rotation: BER %.3e over %.0f bits", ber, bits));
    check(clean, "assignment or quadrant wrong after the rotation");
    check(ber < 1.0e-3, $sformatf("BER %.3e after the rotation", ber));
    link_stop();
  endtask

  // ===========================================================================
  // acquire_qpsk, acquire_qam16, acquire_qam64
  // ===========================================================================

  // One format from the centre tap through the whole sequence into
  // SEQ_TRACK, on a random unitary matrix with PDL at the SNR at which
  // ideal detection gives a BER of 1e-3. The double-precision model runs
  // its timed sequence on the same samples with the slice's reset gains and
  // durations. Both count the same window of blocks once both track, and
  // the slice must keep the right assignment and quadrant and meet
  //   BER_slice <= FA_RATIO * BER_model + FA_FLOOR_ERRORS / bits.
  // FA_SYMBOLS sets the counted symbols per polarization, FA_PDL_DB the
  // PDL and FA_CHAN_SEED the channel.
  localparam real FA_RATIO = 1.5;
  localparam real FA_FLOOR_ERRORS = 20.0;

  task automatic test_acquire_format(input int unsigned format);
    longint unsigned symbols = (S == 16) ? 65536 : 32768;
    real             pdl_db = 2.0;

    if (!$value$plusargs("FA_SYMBOLS=%d", symbols)) symbols = (S == 16) ? 65536 : 32768;
    if ($value$plusargs("FA_PDL_DB=%f", pdl_db)) begin
    end
    begin
      chan_run_t       run;
      chandle          ch;
      chandle          ch_ref;
      chandle          algo;
      longint unsigned start_blocks;
      longint unsigned acquired;
      int unsigned     state;
      real             observed;
      real             rtl_ber;
      real             rtl_bits;
      real             ref_ber;
      real             ref_bits;
      real             bound;
      logic [31:0]     pilots;
      logic [31:0]     rotations;
      logic [31:0]     freq;
      logic [31:0]     adapt;
      bit              clean;

      start_test();
      wr(REG_FORMAT, 32'(format));
      commit_next();
      run.format = format;
      run.jones = 1;
      run.pdl_db = pdl_db;
      run.snr_db = snr_for_ber(format, TARGET_BER);
      run.chan_seed = seed * 100 + 40 + format;
      if ($value$plusargs("FA_CHAN_SEED=%d", run.chan_seed)) begin
      end
      ch = new_channel(run);
      ch_ref = new_channel(run);
      wsc_chan_config(ch, "align_after", 1.0e9);
      wsc_chan_config(ch_ref, "align_after", 1.0e9);
      algo = wsc_algo_new(S, T);
      if (algo == null) $fatal(1, "TEST FAILED: double-precision model refused S=%0d T=%0d", S, T);
      wsc_algo_config(algo, "mu_shift", 9.0);
      rd(REG_ADAPT, adapt);
      wsc_algo_config(algo, "leak", real'(adapt[12:8]));
      wsc_algo_config(algo, "cma_blocks", real'(16384 / S));
      wsc_algo_config(algo, "seq_qam_blocks", real'(4096 / S));
      wsc_algo_config(algo, "seq_dpc_blocks", real'(4096 / S));
      wsc_algo_config(algo, "seq_settle_blocks", real'(1024 / S));
      wsc_algo_config(algo, "dpc_shift", 6.0);
      wsc_algo_config(algo, "dd_shift", 8.0);
      wsc_algo_config(algo, "freq_en", 1.0);
      wsc_algo_config(algo, "freq_acq_shift", 4.0);
      wsc_algo_config(algo, "sing_en", 1.0);
      wsc_algo_config(algo, "sing_sum", 1.0);
      wsc_algo_config(algo, "sing_shift", 3.0);
      wsc_algo_config(algo, "seq_en", 1.0);
      @(negedge clk);
      u_src.chan = ch;
      u_src.chan_ref = ch_ref;
      u_src.algo = algo;
      u_src.source = SRC_CHAN;
      u_src.observe = 1'b1;
      u_src.set_gap(GAP_NONE);
      start_blocks = u_src.blocks_sent;
      wait_track(start_blocks, 2 * TARGET_SYMBOLS, acquired, state);
      check(acquired != 0, $sformatf("%s: no SEQ_TRACK within %0d symbols, state %0d",
                                     format_name(format), 2 * TARGET_SYMBOLS, state));
      if (acquired != 0) begin
        rd(REG_PILOT_STAT, pilots);
        check((pilots & (PILOT_RESOLVED | PILOT_WRONG)) == PILOT_RESOLVED, $sformatf(
              "%s: pilots not resolved in SEQ_TRACK", format_name(format)));
      end

      // The model's hunt is a fixed dwell, so it may track later than the
      // slice; both then settle for two frames
      while (wsc_algo_stat(algo, "seq_state") != ALGO_SEQ_TRACK &&
             u_src.blocks_sent - start_blocks < 2 * TARGET_SYMBOLS / S) begin
        wait_blocks(4);
      end
      check(wsc_algo_stat(algo, "seq_state") == ALGO_SEQ_TRACK, $sformatf(
            "%s: double-precision model not tracking within %0d symbols", format_name(format),
            2 * TARGET_SYMBOLS));
      $display("ACQUIRE %s: double-precision model tracking after %0d symbols", format_name(format),
               (u_src.blocks_sent - start_blocks) * S);
      wait_blocks(2 * FRAME_BLOCKS);
      observed = wsc_chan_stat(ch, "blocks_out") * real'(S);
      wsc_chan_config(ch, "align_after", observed);
      wsc_chan_config(ch, "track_quadrant", 0.0);
      wsc_chan_config(ch_ref, "align_after", wsc_chan_stat(ch_ref, "blocks_out") * real'(S));
      wait_blocks(symbols / S + 2048 / S);
      drain();
      rtl_ber = wsc_chan_ber(ch);
      rtl_bits = wsc_chan_stat(ch, "bits");
      ref_ber = wsc_chan_ber(ch_ref);
      ref_bits = wsc_chan_stat(ch_ref, "bits");
      clean = wsc_chan_stat(ch, "aligned") != 0.0 && wsc_chan_stat(ch, "swap") == 0.0 &&
              wsc_chan_stat(ch, "quad_x") == 0.0 && wsc_chan_stat(ch, "quad_y") == 0.0;
      bound = FA_RATIO * ref_ber + FA_FLOOR_ERRORS / ((rtl_bits > 0.0) ? rtl_bits : 1.0);
      rd(REG_CNT_ROTATE, rotations);
      rd(REG_FREQ_EST, freq);
      $display(
          "ACQUIRE %s: slice %0d rotations, frequency word %0d; double-precision model %0.0f searches, %0.0f rotations, %0.0f re-initializations, frequency word %0.0f",
          format_name(format), rotations, $signed(freq[23:0]), wsc_algo_stat(algo, "fls_searches"),
          wsc_algo_stat(algo, "fls_rotations"), wsc_algo_stat(algo, "reinits"),
          wsc_algo_stat(algo, "freq_word"));
      $display(
          "ACQUIRE %s PDL %.1f dB Es/N0 %.2f dB: slice %s after %0d symbols, BER %.4e over %.0f bits; double-precision model BER %.4e over %.0f bits; bound %.4e",
          format_name(format), pdl_db, run.snr_db, (acquired != 0) ? "SEQ_TRACK" : "NOT TRACKING",
          acquired, rtl_ber, rtl_bits, ref_ber, ref_bits, bound);
      check(clean, $sformatf("%s: assignment or quadrant wrong in tracking", format_name(format)));
      check(wsc_chan_stat(ch_ref, "aligned") != 0.0, $sformatf(
            "%s: downstream model of the double-precision model never aligned",
            format_name(format)));
      check(rtl_bits >= 0.9 * 2.0 * real'(symbols) * real'(2 * (format + 1)), $sformatf(
            "%s: too few bits counted", format_name(format)));
      check(ref_bits >= 0.9 * 2.0 * real'(symbols) * real'(2 * (format + 1)), $sformatf(
            "%s: too few bits counted for the model", format_name(format)));
      check(rtl_ber <= bound, $sformatf("%s: slice BER %.4e above the bound %.4e",
                                        format_name(format), rtl_ber, bound));
      check(wsc_chan_stat(ch, "format_mismatch") == 0.0, $sformatf(
            "%s: symbols demapped in another format", format_name(format)));
      check(wsc_chan_stat(ch, "hard_llr_conflicts") == 0.0, "hard decisions disagree with LLR signs");
      check(wsc_chan_stat(ch, "unused_lane_errors") == 0.0, "unused lanes not zero");
      @(negedge clk);
      u_src.observe = 1'b0;
      u_src.source = SRC_RANDOM;
      u_src.chan = null;
      u_src.chan_ref = null;
      u_src.algo = null;
      wsc_chan_free(ch);
      wsc_chan_free(ch_ref);
      wsc_algo_free(algo);
      check_block_counts();
    end
  endtask

// =============================================================================
// wsc_tb_tests_acq.svh: acquisition, accuracy and tracking targets
// =============================================================================

  // ===========================================================================
  // Helpers
  // ===========================================================================

  localparam real             TARGET_BER      = 1.0e-3;
  localparam longint unsigned TARGET_SYMBOLS  = 50000;
  localparam real             COEF_UNITY      = 1024.0;

  // Sequencer state from STATUS
  task automatic read_seq(output int unsigned state);
    logic [31:0] data;
    rd(REG_STATUS, data);
    state = int'((data >> STATUS_SEQ_SHIFT) & 32'hF);
  endtask

  // Waits for SEQ_TRACK, polled every 4 blocks; returns the symbols taken
  // since start_blocks, or 0 when the limit passed first
  task automatic wait_track(input longint unsigned start_blocks, input longint unsigned limit,
                            output longint unsigned symbols, output int unsigned last_state);
    symbols = 0;
    read_seq(last_state);
    while (last_state != int'(SEQ_TRACK) && u_src.blocks_sent - start_blocks < limit / S) begin
      wait_blocks(4);
      @(posedge clk);
      read_seq(last_state);
    end
    if (last_state == int'(SEQ_TRACK)) symbols = (u_src.blocks_sent - start_blocks) * S;
  endtask

  // Counts frames of the output against the sent symbols, aligned from now on
  // with the quadrant of each output held fixed, so a wrong assignment or
  // quadrant shows as errors or a swap
  task automatic count_frames(input int unsigned frames, output real ber, output real bits,
                              output bit clean);
    real observed = wsc_chan_stat(link_chan, "blocks_out") * real'(S);
    wsc_chan_config(link_chan, "align_after", observed + 2048.0);
    wsc_chan_config(link_chan, "track_quadrant", 0.0);
    wait_blocks(longint'(frames) * FRAME_BLOCKS);
    bits  = wsc_chan_stat(link_chan, "bits");
    ber   = wsc_chan_ber(link_chan);
    clean = wsc_chan_stat(link_chan, "aligned") != 0.0 && bits > 0.0 &&
            wsc_chan_stat(link_chan, "swap") == 0.0 && wsc_chan_stat(link_chan, "quad_x") == 0.0 &&
            wsc_chan_stat(link_chan, "quad_y") == 0.0;
  endtask

  // Channel of index i of the acquisition set: index 0 is the example matrix
  // of the reference document, the others random unitary matrices with up to
  // 3 dB PDL, each with a frequency offset up to the given bound
  function automatic link_t target_link(input int unsigned index, input int unsigned format,
                                        input real snr_db);
    link_t link = link_default();
    link.format    = format;
    link.snr_db    = snr_db;
    link.chan_seed = seed * 1000 + index;
    link.jones     = (index == 0) ? 2 : 1;
    link.pdl_db    = (index == 0) ? 0.0 : 3.0 * rng.uniform();
    link.delay     = rng.range(0, 15);
    return link;
  endfunction

  // ===========================================================================
  // acq_target
  // ===========================================================================

  // 16-QAM at the SNR of BER 1e-3 from the centre tap, one channel after
  // another from a hard reset with the reset configuration. A channel counts
  // when the sequencer reaches SEQ_TRACK within 50,000 symbols and the next
  // two frames come out with the right assignment and quadrant and a BER
  // below 1e-2. Every channel is printed. CHANNELS sets the count,
  // MAX_MISSES the misses allowed and FOFFSET_MHZ the largest offset.
  // FORMAT=2 runs 64-QAM at its own SNR.
  task automatic test_acq_target();
    int unsigned     channels = 3;
    int unsigned     max_misses = 0;
    int unsigned     foffset_mhz = 200;
    int unsigned     format = 1;
    int unsigned     misses = 0;
    real             snr_db;
    longint unsigned total_symbols = 0;
    int unsigned     acquired = 0;

    if (!$value$plusargs("CHANNELS=%d", channels)) channels = 3;
    if (!$value$plusargs("MAX_MISSES=%d", max_misses)) max_misses = 0;
    if (!$value$plusargs("FOFFSET_MHZ=%d", foffset_mhz)) foffset_mhz = 200;
    if (!$value$plusargs("FORMAT=%d", format)) format = 1;
    check(channels > 0, "no channel to acquire (CHANNELS=0)");
    check(format == 1 || format == 2, $sformatf("FORMAT=%0d is not 16-QAM or 64-QAM", format));
    snr_db = snr_for_ber(format, TARGET_BER);
    for (int unsigned i = 0; i < channels; i++) begin
      link_t           link = target_link(i, format, snr_db);
      real             offset = (2.0 * rng.uniform() - 1.0) * real'(foffset_mhz) * 1.0e6;
      longint unsigned start_blocks;
      longint unsigned symbols;
      int unsigned     state;
      real             ber = 1.0;
      real             bits = 0.0;
      bit              clean = 1'b0;
      logic [31:0]     rotations;
      logic [31:0]     reinits;
      logic [31:0]     freq;
      bit              ok;

      start_test();
      wr(REG_FORMAT, 32'(link.format));
      commit_next();
      link_start(link);
      wsc_chan_config(link_chan, "freq_offset_hz", offset);
      start_blocks = u_src.blocks_sent;
      wait_track(start_blocks, TARGET_SYMBOLS, symbols, state);
      if (symbols != 0) count_frames(2, ber, bits, clean);
      rd(REG_CNT_ROTATE, rotations);
      rd(REG_CNT_REINIT, reinits);
      rd(REG_FREQ_EST, freq);
      ok = symbols != 0 && clean && ber < 1.0e-2;
      if (ok) begin
        acquired++;
        total_symbols += symbols;
      end else begin
        misses++;
      end
      $display(
          "ACQUISITION %s channel %0d seed %0d %s PDL %.2f dB offset %.1f MHz Es/N0 %.2f dB: %s, %s %0d symbols, BER %.3e over %.0f bits, rotations %0d, re-initializations %0d, frequency word %0d",
          format_name(link.format), i, link.chan_seed,
          (link.jones == 2) ? "example matrix" : "random unitary", link.pdl_db, offset / 1.0e6,
          snr_db, ok ? "tracking" : "MISS",
          (symbols != 0) ? "SEQ_TRACK after" : "still in state", (symbols != 0) ? symbols : state,
          ber, bits, rotations, reinits, $signed(freq[23:0]));
      link_stop();
    end
    $display("ACQUISITION %s %0d of %0d channels tracking within %0d symbols, mean %0d symbols, %0d misses",
             format_name(format), acquired, channels, TARGET_SYMBOLS,
             acquired ? total_symbols / acquired : 0, misses);
    check(misses <= max_misses, $sformatf("%0d of %0d channels missed, %0d allowed", misses,
                                          channels, max_misses));
  endtask

  // ===========================================================================
  // acq_false_lock
  // ===========================================================================

  // The slice starts from staged coefficients that hold output Y at a static
  // differential phase of 31 degrees against X, the stable false lock of DPC
  // for 16-QAM (the boundary of its basin lies near 27 degrees). With the search the rotation must remove it and the slice track
  // cleanly. With the search made powerless (a margin no offset can win by)
  // the slice must not reach clean tracking, so only the search escapes.
  // Stages the rotated identity and restarts the sequencer from it with
  // adaptation off, before any channel block, because a soft reset drops the
  // blocks in flight and the downstream model matches blocks by count
  task automatic stage_rotated(input real angle);
    int unsigned c = (T - 1) / 2;
    for (int w = 0; w < 4 * int'(T); w++) wr(REG_COEF_STAGE + 12'(4 * w), 32'h0);
    wr(REG_COEF_STAGE + 12'(4 * c), 32'(int'(COEF_UNITY)));
    wr(REG_COEF_STAGE + 12'(4 * (3 * int'(T) + c)),
       {4'h0, 12'(int'($floor(COEF_UNITY * $sin(angle) + 0.5))), 4'h0,
        12'(int'($floor(COEF_UNITY * $cos(angle) + 0.5)))});
    wr(REG_CTRL, 32'h9);
    wait_clocks(4);
    wr(REG_CTRL, 32'h8);
    drain();
  endtask

  task automatic test_acq_false_lock();
    real         snr_db = snr_for_ber(1, TARGET_BER) + 3.0;
    int unsigned angle_deg = 31;
    int unsigned weight = 0;
    real         angle;

    // FL_SNR_DB, FL_ANGLE and FL_WEIGHT (DPC_WEIGHT) move the start point
    if ($value$plusargs("FL_SNR_DB=%f", snr_db)) begin
    end
    if (!$value$plusargs("FL_ANGLE=%d", angle_deg)) angle_deg = 31;
    if (!$value$plusargs("FL_WEIGHT=%d", weight)) weight = 0;
    angle = real'(angle_deg) * 3.141592653589793 / 180.0;

    for (int run = 0; run < 2; run++) begin
      bit              with_search = (run == 0);
      link_t           link = link_default();
      longint unsigned start_blocks;
      longint unsigned symbols;
      int unsigned     state;
      real             ber = 1.0;
      real             bits = 0.0;
      bit              clean = 1'b0;
      logic [31:0]     rotations;
      logic [31:0]     search;
      logic [31:0]     pilots;
      logic [31:0]     centre[];

      start_test();
      link.format = 1;
      link.snr_db = snr_db;
      // Plain CMA and CMA-QAM cannot move a differential phase, so they are
      // kept short
      wr(REG_FORMAT, 32'(link.format));
      wr(REG_ACQ_CMA, {16'(1024 / S), 16'(1024 / S)});
      if (!with_search) wr(REG_FLS, {16'hFFFF, 16'd128});
      if (weight != 0) wr(REG_GAINS, {15'h0, 1'b1, 4'h0, 4'd6, 4'h0, 4'd8});
      commit_next();
      stage_rotated(angle);
      snapshot_set(centre);
      note($sformatf("staged start: M00 0x%08h M11 0x%08h", centre[(T - 1) / 2],
                     centre[3 * T + (T - 1) / 2]));
      check(centre[3 * T + (T - 1) / 2][27:16] != 12'h0, "the staged rotation was not loaded");
      link_start(link);
      wr(REG_CTRL, 32'hE);
      start_blocks = u_src.blocks_sent;
      wait_track(start_blocks, 2 * TARGET_SYMBOLS, symbols, state);
      if (symbols != 0) count_frames(2, ber, bits, clean);
      rd(REG_CNT_ROTATE, rotations);
      rd(REG_FLS_CMD, search);
      rd(REG_PILOT_STAT, pilots);
      snapshot_set(centre);
      note($sformatf("false lock at %0d degrees, Es/N0 %.1f dB, DPC_WEIGHT %0d, search %s: %s, rotations %0d, last best offset %0d, PILOT_STATUS 0x%08h, centre taps M00 0x%08h M11 0x%08h, BER %.3e over %.0f bits",
                     angle_deg, snr_db, weight, with_search ? "on" : "powerless",
                     (symbols != 0) ? $sformatf("SEQ_TRACK after %0d symbols", symbols)
                                    : $sformatf("state %0d", state), rotations, search[21:16],
                     pilots, centre[(T - 1) / 2], centre[3 * T + (T - 1) / 2], ber, bits));
      if (with_search) begin
        check(rotations != 0, "the search never rotated out of the false lock");
        check(symbols != 0 && clean && ber < 1.0e-3,
              $sformatf("no clean tracking after the search: BER %.3e", ber));
      end else begin
        check(rotations == 0, "a powerless search rotated");
        check(!(symbols != 0 && clean && ber < 1.0e-3),
              "clean tracking reached from the false lock without the search");
      end
      link_stop();
    end
  endtask

  // ===========================================================================
  // acq_slips
  // ===========================================================================

  // QPSK with a sum linewidth of dfT = 1e-3 near the BER 1e-3 SNR slips the
  // carrier quadrant; at least one slip must be corrected, the output must
  // keep the right quadrant over the counted frames and the BER must stay
  // within five times that of ideal detection 1 dB lower.
  task automatic test_acq_slips();
    link_t           link = link_default();
    longint unsigned start_blocks;
    longint unsigned symbols;
    int unsigned     state;
    real             ber;
    real             bits;
    bit              clean;
    logic [31:0]     slips;
    real             bound;
    int unsigned     frames = 32;

    if (!$value$plusargs("FRAMES=%d", frames)) frames = 32;
    start_test();
    link.format = 0;
    link.jones  = 1;
    link.snr_db = 10.0;
    wr(REG_FORMAT, 32'(link.format));
    commit_next();
    link_start(link);
    wsc_chan_config(link_chan, "linewidth", 1.0e-3);
    start_blocks = u_src.blocks_sent;
    wait_track(start_blocks, TARGET_SYMBOLS, symbols, state);
    check(symbols != 0, $sformatf("no SEQ_TRACK with dfT = 1e-3, state %0d", state));
    wr(REG_CNT_SLIP, 32'h0);
    count_frames(frames, ber, bits, clean);
    rd(REG_CNT_SLIP, slips);
    bound = 5.0 * qam_ber(0, link.snr_db - 1.0);
    note($sformatf("dfT 1e-3: %0d slips corrected over %0d frames, BER %.3e over %.0f bits, bound %.3e, quadrants %0.0f %0.0f",
                   slips, frames, ber, bits, bound, wsc_chan_stat(link_chan, "quad_x"),
                   wsc_chan_stat(link_chan, "quad_y")));
    check(slips != 0, "no cycle slip occurred, so no repair was exercised");
    check(clean, "assignment or quadrant wrong after the counted frames");
    check(ber <= bound, $sformatf("BER %.3e above %.3e", ber, bound));
    link_stop();
  endtask

  // ===========================================================================
  // Required SNR against the double-precision model
  // ===========================================================================

  // One point: the slice and the double-precision model take the same
  // samples (two emulators from one seed), acquire, and count `symbols`
  // symbols per polarization in tracking. The model runs its timed version
  // of the sequence with the slice's reset gains and durations.
  task automatic required_point(input int unsigned format, input real snr_db,
                                input real linewidth, input real rotation,
                                input longint unsigned symbols, output real rtl_ber,
                                output real ref_ber);
    chan_run_t    run;
    chandle       ch;
    chandle       ch_ref;
    chandle       algo;
    longint unsigned start_blocks;
    longint unsigned acquired;
    int unsigned  state;
    logic [31:0]  adapt;

    start_test();
    wr(REG_FORMAT, 32'(format));
    commit_next();
    run.format = format;
    run.jones = 1;
    run.pdl_db = 0.0;
    run.snr_db = snr_db;
    run.chan_seed = seed * 100 + int'(snr_db * 10.0);
    ch = new_channel(run);
    ch_ref = new_channel(run);
    wsc_chan_config(ch, "linewidth", linewidth);
    wsc_chan_config(ch_ref, "linewidth", linewidth);
    wsc_chan_config(ch, "align_after", 1.0e9);
    wsc_chan_config(ch_ref, "align_after", 1.0e9);
    // The model takes the slice's reset leakage
    rd(REG_ADAPT, adapt);
    algo = wsc_algo_new(S, T);
    wsc_algo_config(algo, "mu_shift", 9.0);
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
    check(acquired != 0, $sformatf("%s at %.2f dB: no SEQ_TRACK within %0d symbols, state %0d",
                                   format_name(format), snr_db, 2 * TARGET_SYMBOLS, state));
    if (acquired == 0) wait_blocks(2 * FRAME_BLOCKS);
    // The rotation starts once the slice tracks, since the target is the
    // tracking penalty
    wsc_chan_config(ch, "rotation_rad_s", rotation);
    wsc_chan_config(ch_ref, "rotation_rad_s", rotation);
    // both from the same block on, once the model has settled too
    wait_blocks(2 * FRAME_BLOCKS);
    wsc_chan_config(ch, "align_after", wsc_chan_stat(ch, "blocks_out") * real'(S));
    wsc_chan_config(ch_ref, "align_after", wsc_chan_stat(ch_ref, "blocks_out") * real'(S));
    wait_blocks(symbols / S + 2048 / S);
    drain();
    rtl_ber = wsc_chan_ber(ch);
    ref_ber = wsc_chan_ber(ch_ref);
    $display("REQUIRED %s Es/N0 %.2f dB dfT %.1e rotation %.0f rad/s: slice %s BER %.4e over %.0f bits, double-precision model BER %.4e over %.0f bits",
             format_name(format), snr_db, linewidth, rotation,
             (acquired != 0) ? "tracking" : "NOT TRACKING", rtl_ber, wsc_chan_stat(ch, "bits"),
             ref_ber, wsc_chan_stat(ch_ref, "bits"));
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
  endtask

  // SNR at BER 1e-3 from points on a grid, interpolated in log BER between
  // the two points that bracket it; -1 when none do
  function automatic real interpolate_required(input real snr[], input real ber[]);
    for (int i = 1; i < snr.size(); i++) begin
      if (ber[i-1] > TARGET_BER && ber[i] <= TARGET_BER && ber[i] > 0.0) begin
        real f = ($log10(ber[i-1]) + 3.0) / ($log10(ber[i-1]) - $log10(ber[i]));
        return snr[i-1] + f * (snr[i] - snr[i-1]);
      end
    end
    return -1.0;
  endfunction

  task automatic required_snr(input int unsigned format, input real linewidth,
                              input real rotation, input longint unsigned symbols,
                              input real step, output real rtl_required, output real ref_required);
    real ideal = snr_for_ber(format, TARGET_BER);
    real snr[] = new[5];
    real rtl[] = new[5];
    real ref_ber[] = new[5];
    for (int i = 0; i < 5; i++) begin
      snr[i] = ideal - step + step * real'(i);
      required_point(format, snr[i], linewidth, rotation, symbols, rtl[i], ref_ber[i]);
      check(rtl[i] < 0.1, $sformatf("%s at %.2f dB: the slice lost lock, BER %.3e",
                                    format_name(format), snr[i], rtl[i]));
    end
    rtl_required = interpolate_required(snr, rtl);
    ref_required = interpolate_required(snr, ref_ber);
  endtask

  // ===========================================================================
  // target_accuracy and target_tracking
  // ===========================================================================

  // Required SNR at BER 1e-3 of the slice within 0.3 dB of the
  // double-precision model, QPSK and 16-QAM, dfT = 2e-4. SYMBOLS sets the
  // counted symbols per point (the target takes 200,000).
  task automatic test_target_accuracy();
    longint unsigned symbols = 200000;
    if (!$value$plusargs("SYMBOLS=%d", symbols)) symbols = 200000;
    for (int format = 0; format < 2; format++) begin
      real rtl_required;
      real ref_required;
      required_snr(format, 2.0e-4, 0.0, symbols, 0.5, rtl_required, ref_required);
      $display("ACCURACY %s: required Es/N0 slice %.2f dB, double-precision model %.2f dB, difference %.2f dB (target 0.3 dB)",
               format_name(format), rtl_required, ref_required, rtl_required - ref_required);
      check(rtl_required > 0.0 && ref_required > 0.0,
            $sformatf("%s: BER 1e-3 not bracketed", format_name(format)));
      check(rtl_required - ref_required <= 0.3 && ref_required - rtl_required <= 0.3,
            $sformatf("%s: required SNR differs by %.2f dB", format_name(format),
                      rtl_required - ref_required));
    end
  endtask

  // 16-QAM required SNR with a 500 krad/s endless rotation at most 0.5 dB
  // above that without, both on the slice
  task automatic test_target_tracking();
    longint unsigned symbols = 200000;
    real             still_rtl;
    real             still_ref;
    real             moving_rtl;
    real             moving_ref;
    if (!$value$plusargs("SYMBOLS=%d", symbols)) symbols = 200000;
    required_snr(1, 0.0, 0.0, symbols, 0.5, still_rtl, still_ref);
    required_snr(1, 0.0, 5.0e5, symbols, 0.5, moving_rtl, moving_ref);
    $display("TRACKING 16-QAM: required Es/N0 %.2f dB still, %.2f dB at 500 krad/s, penalty %.2f dB (target 0.5 dB); double-precision model %.2f and %.2f dB",
             still_rtl, moving_rtl, moving_rtl - still_rtl, still_ref, moving_ref);
    check(still_rtl > 0.0 && moving_rtl > 0.0, "BER 1e-3 not bracketed");
    check(moving_rtl - still_rtl <= 0.5, $sformatf("tracking penalty %.2f dB",
                                                   moving_rtl - still_rtl));
  endtask

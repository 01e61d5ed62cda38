// =============================================================================
// wsc_tb_tests_targets.svh: phase noise, gain range and loop latency tests
// =============================================================================

  // Model configuration, which the package does not import
  import "DPI-C" function void wsc_algo_config(
    input chandle m,
    input string  key,
    input real    value
  );

  // ===========================================================================
  // Channel runs with phase noise and the double-precision model
  // ===========================================================================

  typedef struct {
    int unsigned     format;
    real             snr_db;
    real             linewidth;
    int unsigned     mu_shift;
    int unsigned     chan_seed;
    longint unsigned acquire_blocks;
    longint unsigned count_symbols;
  } noise_run_t;

  typedef struct {
    bit              aligned;
    bit              ref_aligned;
    longint unsigned aligned_symbols;
    real             ber;
    real             bits;
    real             slips;
    real             ref_ber;
    real             ref_bits;
    real             ref_slips;
  } noise_result_t;

  // Identity matrix, so every symbol error comes from noise, carrier
  // recovery and the adaptation loop
  function automatic chandle noise_channel(input noise_run_t run);
    int unsigned align_blocks = (S == 16) ? 200 : 400;
    chandle      ch = wsc_chan_new(S, run.chan_seed);
    if (ch == null) $fatal(1, "TEST FAILED: channel emulator refused S=%0d", S);
    wsc_chan_config(ch, "format", real'(run.format));
    wsc_chan_config(ch, "jones", 0.0);
    wsc_chan_config(ch, "snr_db", run.snr_db);
    wsc_chan_config(ch, "linewidth", run.linewidth);
    wsc_chan_config(ch, "align_after", real'(align_blocks * S));
    wsc_chan_config(ch, "align_window", 1024.0);
    return ch;
  endfunction

  typedef struct {
    logic [31:0] ctrl;
    logic [31:0] adapt;
    logic [31:0] pattern;
    logic [31:0] bps;
    logic [31:0] llr_scale;
    logic [31:0] agc;
    logic [31:0] freq_word;
  } model_regs_t;

  // The model takes the shadows that the commit at block 0 makes active
  task automatic configure_model(input chandle algo, output model_regs_t regs);
    rd(REG_CTRL, regs.ctrl);
    rd(REG_ADAPT, regs.adapt);
    rd(REG_PATTERN, regs.pattern);
    rd(REG_BPS, regs.bps);
    rd(REG_LLR_SCALE, regs.llr_scale);
    rd(REG_AGC, regs.agc);
    rd(REG_FREQ_WORD, regs.freq_word);
    wsc_algo_config(algo, "mu_shift", real'(regs.adapt[3:0]));
    wsc_algo_config(algo, "leak", real'(regs.adapt[12:8]));
    wsc_algo_config(algo, "slot", real'(regs.pattern[15:0]));
    wsc_algo_config(algo, "step", real'(regs.pattern[19:16]));
    wsc_algo_config(algo, "half", real'(regs.bps[2:0]));
    wsc_algo_config(algo, "adapt_en", real'(regs.ctrl[1]));
    wsc_algo_config(algo, "agc_en", real'(regs.ctrl[2]));
    wsc_algo_config(algo, "agc_target", real'(regs.agc[15:0]));
    wsc_algo_config(algo, "agc_shift", real'(regs.agc[19:16]));
    wsc_algo_config(algo, "agc_window", real'(regs.agc[22:20]));
    wsc_algo_config(algo, "freq_word", real'($signed(regs.freq_word[23:0])));
    wsc_algo_config(algo, "llr_scale_x", real'(regs.llr_scale[7:0]));
    wsc_algo_config(algo, "llr_scale_y", real'(regs.llr_scale[15:8]));
  endtask

  // Hard reset, format and gain committed at block 0, then the same channel
  // blocks into the slice and into the model, each with its own downstream
  // model, until both align, then a counted window over the same blocks
  task automatic noise_run(input noise_run_t run, output noise_result_t result);
    chandle          ch;
    chandle          ch_ref;
    chandle          algo;
    model_regs_t     regs;
    longint unsigned start_blocks;
    longint unsigned count_blocks = (run.count_symbols + S - 1) / S;
    longint unsigned needed;

    // Watchdog stretched to the length of the run
    needed = cycle + run.acquire_blocks + count_blocks + 8 * L + 1000;
    if (max_cycles < needed) max_cycles = needed;

    hard_reset(4);
    blind_only();
    wr(REG_FORMAT, 32'(run.format));
    wr(REG_ADAPT, 32'(run.mu_shift));
    commit_next();

    ch = noise_channel(run);
    ch_ref = noise_channel(run);
    algo = wsc_algo_new(S, T);
    if (algo == null) $fatal(1, "TEST FAILED: double-precision model refused S=%0d T=%0d", S, T);
    configure_model(algo, regs);

    @(negedge clk);
    u_src.chan = ch;
    u_src.chan_ref = ch_ref;
    u_src.algo = algo;
    u_src.source = SRC_CHAN;
    u_src.observe = 1'b1;
    u_src.set_gap(GAP_NONE);
    start_blocks = u_src.blocks_sent;

    // Acquisition of both, polled once per 16 blocks
    result.aligned = 1'b0;
    result.ref_aligned = 1'b0;
    result.aligned_symbols = 0;
    while (u_src.blocks_sent - start_blocks < run.acquire_blocks) begin
      wait_blocks(16);
      @(posedge clk);
      if (!result.aligned && wsc_chan_stat(ch, "aligned") != 0.0) begin
        result.aligned = 1'b1;
        result.aligned_symbols = (u_src.blocks_sent - start_blocks) * S;
      end
      result.ref_aligned = wsc_chan_stat(ch_ref, "aligned") != 0.0;
      if (result.aligned && result.ref_aligned) break;
    end

    // Counted window, the same blocks for both
    if (result.aligned && result.ref_aligned) begin
      wsc_chan_restart_count(ch);
      wsc_chan_restart_count(ch_ref);
      wait_blocks(count_blocks);
    end
    drain();
    result.ber = wsc_chan_ber(ch);
    result.bits = wsc_chan_stat(ch, "bits");
    result.slips = wsc_chan_stat(ch, "slips");
    result.ref_ber = wsc_chan_ber(ch_ref);
    result.ref_bits = wsc_chan_stat(ch_ref, "bits");
    result.ref_slips = wsc_chan_stat(ch_ref, "slips");

    check(wsc_chan_stat(ch, "hard_llr_conflicts") == 0.0, "hard decisions disagree with LLR signs");
    check(wsc_chan_stat(ch, "unused_lane_errors") == 0.0, "unused lanes not zero");
    check(wsc_chan_stat(ch, "format_mismatch") == 0.0,
          "blocks demapped in another format than sent");
    check(wsc_chan_stat(ch, "blocks_out") == wsc_chan_stat(ch_ref, "blocks_out"),
          "slice and model gave different numbers of blocks");

    @(negedge clk);
    u_src.observe = 1'b0;
    u_src.source = SRC_RANDOM;
    u_src.chan = null;
    u_src.chan_ref = null;
    u_src.algo = null;
    wsc_chan_free(ch);
    wsc_chan_free(ch_ref);
    wsc_algo_free(algo);

    // The model ran with the values the slice committed
    expect_reg(REG_ADAPT + ACTIVE_OFFSET, regs.adapt, '1, "active ADAPT of the model run");
    expect_reg(REG_PATTERN + ACTIVE_OFFSET, regs.pattern, '1, "active PATTERN of the model run");
    expect_reg(REG_BPS + ACTIVE_OFFSET, regs.bps, '1, "active BPS of the model run");
    expect_reg(REG_LLR_SCALE + ACTIVE_OFFSET, regs.llr_scale, '1,
               "active LLR_SCALE of the model run");
    expect_reg(REG_AGC + ACTIVE_OFFSET, regs.agc, '1, "active AGC of the model run");
    expect_reg(REG_FREQ_WORD + ACTIVE_OFFSET, regs.freq_word, '1,
               "active FREQ_WORD of the model run");
    expect_reg(REG_CTRL, regs.ctrl, '1, "CTRL of the model run");
    check_block_counts();
  endtask

  function automatic string aligned_word(input bit aligned);
    if (aligned) return "aligned";
    return "not aligned";
  endfunction

  function automatic string noise_summary(input noise_run_t run, input noise_result_t result);
    return $sformatf(
        "%s at Es/N0 %.2f dB, linewidth %.1e, MU_CMA %0d: slice %s, BER %.3e over %.0f bits, %0.0f slips; double-precision model %s, BER %.3e over %.0f bits, %0.0f slips",
        format_name(
            run.format
        ),
        run.snr_db,
        run.linewidth,
        run.mu_shift,
        aligned_word(
            result.aligned
        ),
        result.ber,
        result.bits,
        result.slips,
        aligned_word(
            result.ref_aligned
        ),
        result.ref_ber,
        result.ref_bits,
        result.ref_slips
    );
  endfunction

  // ===========================================================================
  // carrier_noise
  // ===========================================================================

  // Each format 1 dB above the Es/N0 at which ideal detection gives a BER of
  // 1e-3, with Wiener phase noise at a linewidth of 2e-4 times the symbol
  // rate.
  //
  // Absolute bound: the BER of ideal detection at the SNR less an allowance
  // for the blind phase search at this linewidth, 1 dB for QPSK, 2 dB for
  // 16-QAM and 5 dB for 64-QAM, whose outer points sit closest in angle.
  //
  // Relative bound: BER_slice <= 2 * BER_model + 20 errors over the counted
  // bits. Both see the same samples and noise, and each downstream model
  // finds its own quadrant again after a slip, so a slip costs one
  // alignment window in the run where it happens. The slice quantizes the
  // phase-search distances and the coefficients, so its estimates and slips
  // differ from the model's, and the factor of two covers that. The bound is
  // looser than a 0.3 dB difference in required SNR, which needs a sweep.
  localparam real NOISE_LINEWIDTH = 2.0e-4;
  localparam real NOISE_SNR_ABOVE = 1.0;
  localparam real NOISE_RATIO = 2.0;
  localparam real NOISE_FLOOR_ERRORS = 20.0;
  localparam longint unsigned NOISE_SYMBOLS = 200000;

  task automatic test_carrier_noise();
    real           allowance[3] = '{1.0, 2.0, 5.0};
    noise_run_t    run;
    noise_result_t result;
    real           bound;
    real           relative;
    string         name;

    start_test();
    for (int format = 0; format < 3; format++) begin
      name = format_name(format);
      run.format = format;
      run.snr_db = snr_for_ber(format, 1.0e-3) + NOISE_SNR_ABOVE;
      run.linewidth = NOISE_LINEWIDTH;
      run.mu_shift = 10;
      run.chan_seed = seed * 16 + 8 + format;
      run.acquire_blocks = (S == 16) ? 2500 : 4000;
      run.count_symbols = NOISE_SYMBOLS;
      noise_run(run, result);
      bound = qam_ber(format, run.snr_db - allowance[format]);
      relative = NOISE_RATIO * result.ref_ber + NOISE_FLOOR_ERRORS / result.bits;
      note({
           noise_summary(run, result),
           $sformatf("; bound %.3e, relative bound %.3e", bound, relative)
           });
      check(result.aligned, $sformatf("%s: downstream model of the slice never aligned", name));
      check(result.ref_aligned, $sformatf(
            "%s: downstream model of the double-precision model never aligned", name));
      // Pilots are not counted
      check(result.bits >= 2.0 * real'(NOISE_SYMBOLS) * real'(2 * (format + 1)) * 0.9, $sformatf(
            "%s: too few bits counted", name));
      check(result.ref_bits >= 2.0 * real'(NOISE_SYMBOLS) * real'(2 * (format + 1)) * 0.9,
            $sformatf("%s: too few bits counted for the model", name));
      check(result.ber < bound, $sformatf(
            "%s: slice BER %.3e above the bound %.3e", name, result.ber, bound));
      check(result.ref_ber < bound, $sformatf(
            "%s: model BER %.3e above the bound %.3e", name, result.ref_ber, bound));
      check(result.ber <= relative, $sformatf(
            "%s: slice BER %.3e above twice the model BER %.3e and the floor",
            name,
            result.ber,
            result.ref_ber
            ));
    end
  endtask

  // ===========================================================================
  // gain_range
  // ===========================================================================

  localparam logic [31:0] STATUS_GAIN_RANGE = 32'h1 << 4;
  localparam logic [31:0] EVENT_GAIN_RANGE = 32'h1 << EV_GAIN_RANGE;

  // Commit of a gain shift at the next boundary, with STATUS.GAIN_RANGE read
  // in the boundary clock and two clocks later, and the flag and interrupt
  // after it; only the GAIN_RANGE flag is enabled onto irq_o
  task automatic commit_gain(input int unsigned mu, input bit status_before, input bit status_after,
                             input bit event_after);
    logic            [31:0] data;
    longint unsigned        boundary;
    string                  what = $sformatf("MU_CMA %0d", mu);

    avoid_boundary(24);
    wr(REG_ADAPT, 32'(mu));
    commit_next();
    boundary = boundary_clock(0);
    check(boundary > cycle + 2, {"boundary too close for the reads of ", what});
    read_at(boundary, REG_STATUS, data);
    check_eq({"STATUS.GAIN_RANGE in the boundary clock of ", what}, data[4], status_before);
    read_at(boundary + 2, REG_STATUS, data);
    check_eq({"STATUS.GAIN_RANGE after the commit of ", what}, data[4], status_after);
    @(negedge clk);
    check(irq === event_after, {"irq_o after the commit of ", what});
    expect_reg(REG_EVENT, event_after ? EVENT_GAIN_RANGE : 32'h0, EVENT_GAIN_RANGE, {
               "EVENT.GAIN_RANGE after the commit of ", what});
    expect_reg(REG_ADAPT + ACTIVE_OFFSET, 32'(mu), '1, {"active ADAPT after ", what});
  endtask

  // Coefficient words of the snapshot at either end of the 12-bit range
  task automatic saturated_words(output int unsigned count);
    logic [31:0] data;
    count = 0;
    wr(REG_COEF_CMD, 32'h2);
    for (int i = 0; i < COEF_WORDS; i++) begin
      rd(REG_COEF_SNAP + 12'(4 * i), data);
      if (data[11:0] == 12'h7FF || data[11:0] == 12'h801 || data[27:16] == 12'h7FF ||
          data[27:16] == 12'h801) begin
        count++;
      end
    end
  endtask

  // Largest stable gain on the identity channel, judged like
  // formats_identity: ideal BER at the SNR less 3 dB
  localparam real STABLE_SNR = 13.0;
  localparam real STABLE_MARGIN = 3.0;

  task automatic test_gain_range();
    logic            [31:0] data;
    logic            [31:0] accsat_before;
    longint unsigned        commits_before;
    int unsigned            saturated;
    noise_run_t             run;
    noise_result_t          result;
    real                    bound;

    start_test();
    wr(REG_EVENT_MASK, EVENT_GAIN_RANGE);
    expect_reg(REG_STATUS, 32'h0, STATUS_GAIN_RANGE, "STATUS.GAIN_RANGE at reset");
    expect_reg(REG_EVENT, 32'h0, EVENT_GAIN_RANGE, "EVENT.GAIN_RANGE at reset");

    // 2^-9 is in range: no status, no event
    wr(REG_ADAPT, 32'h9);
    commit_next();
    u_src.amplitude = 40;
    source_gap(GAP_NONE);
    wait_blocks(8);
    expect_reg(REG_ADAPT + ACTIVE_OFFSET, 32'h9, '1, "active ADAPT at MU_CMA 9");
    expect_reg(REG_STATUS, 32'h0, STATUS_GAIN_RANGE, "STATUS.GAIN_RANGE at MU_CMA 9");
    expect_reg(REG_EVENT, 32'h0, EVENT_GAIN_RANGE, "EVENT.GAIN_RANGE at MU_CMA 9");
    check(irq === 1'b0, "irq_o high at MU_CMA 9");

    // 2^-2 leaves the stable range
    commit_gain(2, 1'b0, 1'b1, 1'b1);

    // Random samples at 2^-2 until coefficients saturate; the scoreboard
    // compares every output on the way
    rd(REG_CNT_ACCSAT, accsat_before);
    u_src.amplitude = 48;
    wait_blocks((S == 16) ? 400 : 1200);
    saturated_words(saturated);
    note($sformatf(
         "%0d of %0d coefficient words at full scale after %0d blocks at 2^-2",
         saturated,
         COEF_WORDS,
         u_blocks.blocks_in
         ));
    check(saturated > 0, "no coefficient reached full scale at 2^-2");
    rd(REG_CNT_ACCSAT, data);
    note($sformatf("CNT_ACCSAT %0d, %0d before the traffic", data, accsat_before));
    check(data > accsat_before, "no saturated accumulator update in the traffic at 2^-2");
    expect_reg(REG_EVENT, 32'h1 << EV_ACC_SAT, 32'h1 << EV_ACC_SAT, "EVENT.ACC_SAT at 2^-2");
    expect_reg(REG_STATUS, 32'(SEQ_START) << STATUS_SEQ_SHIFT, 32'h0000_F003,
               "adapting without fast loss or LOS at 2^-2");

    // Clear the flag; a commit that stays below 9 raises no event
    wr(REG_EVENT, EVENT_GAIN_RANGE);
    wait_clocks(2);
    check(irq === 1'b0, "irq_o high after the GAIN_RANGE flag was cleared");
    commit_gain(3, 1'b1, 1'b1, 1'b0);

    // Back into range: the status clears and no event
    commit_gain(10, 1'b1, 1'b0, 1'b0);

    // The edge of the range: 9 is in, 8 is out
    commit_gain(9, 1'b0, 1'b0, 1'b0);
    commit_gain(8, 1'b0, 1'b1, 1'b1);
    rd(REG_CNT_COMMIT, data);
    commits_before = u_blocks.commits;
    check_eq("CNT_COMMIT after the gain commits", data, commits_before);
    wr(REG_EVENT, EVENT_GAIN_RANGE);
    drain();

    // Convergence at the largest stable gain from the centre tap on the
    // identity channel
    run.format = 0;
    run.snr_db = STABLE_SNR;
    run.linewidth = 0.0;
    run.mu_shift = CMA_MU_SHIFT_STABLE_MIN;
    run.chan_seed = seed * 16 + 12;
    run.acquire_blocks = (S == 16) ? 2500 : 4000;
    run.count_symbols = 100000;
    noise_run(run, result);
    bound = qam_ber(0, STABLE_SNR - STABLE_MARGIN);
    note({
         noise_summary(run, result),
         $sformatf("; aligned after %0d symbols, bound %.3e", result.aligned_symbols, bound)
         });
    check(result.aligned, "QPSK at the largest stable gain: downstream model never aligned");
    check(result.bits >= 0.9 * 2.0 * 2.0 * 100000.0, "QPSK at the largest stable gain: too few bits counted");
    check(result.ber < bound, $sformatf(
          "QPSK at the largest stable gain: BER %.3e above the bound %.3e", result.ber, bound));
    expect_reg(REG_STATUS, 32'h0, STATUS_GAIN_RANGE, "STATUS.GAIN_RANGE at the largest stable gain");
    expect_reg(REG_EVENT, 32'h0, EVENT_GAIN_RANGE, "EVENT.GAIN_RANGE at the largest stable gain");
  endtask

  // ===========================================================================
  // loop_latency
  // ===========================================================================

  // Clocks of one block through the slice, seen at its pins and, by
  // hierarchical reference, at the butterfly output valid and the active bank
  typedef struct {
    longint unsigned in_clock;
    longint unsigned x_clock;
    longint unsigned use_clock;
    longint unsigned out_clock;
    int unsigned     in_blocks;
    int unsigned     x_rises;
    int unsigned     bank_changes;
    int unsigned     out_rises;
  } loop_trace_t;

  localparam int unsigned BANK_BITS = $bits(u_dut.u_butterfly.active_coef_o);

  task automatic watch_block(input int unsigned clocks, output loop_trace_t trace);
    logic [BANK_BITS-1:0] bank_last;
    logic                 x_last;
    logic                 out_last;

    trace = '{default: 0};
    @(negedge clk);
    bank_last = u_dut.u_butterfly.active_coef_o;
    x_last = u_dut.x_valid;
    out_last = out_valid;
    repeat (clocks) begin
      @(negedge clk);
      if (in_valid === 1'b1) begin
        trace.in_blocks++;
        trace.in_clock = cycle;
      end
      if (u_dut.x_valid === 1'b1 && x_last !== 1'b1) begin
        trace.x_rises++;
        trace.x_clock = cycle;
      end
      if (u_dut.u_butterfly.active_coef_o !== bank_last) begin
        trace.bank_changes++;
        if (trace.bank_changes == 1) trace.use_clock = cycle;
      end
      if (out_valid === 1'b1 && out_last !== 1'b1) begin
        trace.out_rises++;
        trace.out_clock = cycle;
      end
      bank_last = u_dut.u_butterfly.active_coef_o;
      x_last = u_dut.x_valid;
      out_last = out_valid;
    end
  endtask

  // One block after a gap longer than the loop, so that nothing else moves
  // the bank. Each gap also outlasts the watch of the block before it. A gain of 2^-6 makes the increment of a random block move the
  // coefficients, which the measurement needs to see.
  localparam int unsigned LOOP_MU_SHIFT = 6;
  localparam int unsigned LOOP_TARGET = 16;
  localparam int unsigned LATENCY_TARGET = 40;
  localparam int unsigned LOOP_MIN_GAP = 40;

  task automatic test_loop_latency();
    int unsigned     gaps            [6] = '{60, 61, 67, 80, 97, 160};
    loop_trace_t     trace;
    longint unsigned last_block;
    longint unsigned loop;
    longint unsigned latency;
    longint unsigned loop_max = 0;
    longint unsigned latency_max = 0;
    int unsigned     measured = 0;

    start_test();
    wr(REG_ADAPT, 32'(LOOP_MU_SHIFT));
    // Random blocks at this gain can walk the taps close to singular, and a
    // re-initialization would move the bank without a block; FRACTION 0
    // keeps the singularity check to exactly singular sets
    wr(REG_SING, 32'h0000_1F00);
    commit_next();
    u_src.amplitude = 40;
    send_blocks(64);
    last_block = cycle;
    expect_reg(REG_ADAPT + ACTIVE_OFFSET, 32'(LOOP_MU_SHIFT), '1, "active ADAPT");

    foreach (gaps[i]) begin
      wait_until_clock(last_block + gaps[i]);
      fork
        watch_block(L + 16, trace);
        send_blocks(1);
      join
      expect_reg(REG_STATUS, 32'(SEQ_START) << STATUS_SEQ_SHIFT, 32'h0000_F003,
                 "adapting without fast loss or LOS");

      check_eq("blocks entered in the window", trace.in_blocks, 1);
      check(trace.in_clock - last_block - 1 > LOOP_MIN_GAP, "gap before the block too short");
      check_eq("rises of the butterfly output valid", trace.x_rises, 1);
      check_eq("butterfly output clock after the input clock", trace.x_clock - trace.in_clock,
               INGRESS_LAT + BUTTERFLY_LAT);
      check_eq("changes of the active bank from one block", trace.bank_changes, 1);
      check(trace.bank_changes == 0 || trace.use_clock > trace.x_clock,
            "active bank changed before the block reached the butterfly output");
      check_eq("rises of out_valid_o", trace.out_rises, 1);

      loop = trace.use_clock - trace.x_clock;
      latency = trace.out_clock - trace.in_clock;
      note($sformatf(
           "gap %0d: block in at clock %0d, butterfly output %0d, updated bank in use %0d, output %0d: loop %0d clocks, latency %0d clocks",
           trace.in_clock - last_block - 1,
           trace.in_clock,
           trace.x_clock,
           trace.use_clock,
           trace.out_clock,
           loop,
           latency
           ));
      if (trace.bank_changes >= 1 && trace.x_rises == 1) begin
        measured++;
        check_eq("loop latency, butterfly output to updated bank in use", loop, LOOP_LAT_CMA);
        check(loop <= LOOP_TARGET, $sformatf("loop latency %0d above %0d", loop, LOOP_TARGET));
        if (loop > loop_max) loop_max = loop;
      end
      if (trace.out_rises == 1) begin
        check_eq("input to output latency", latency, L);
        check(latency <= LATENCY_TARGET, $sformatf("latency %0d above %0d", latency, LATENCY_TARGET
              ));
        if (latency > latency_max) latency_max = latency;
      end
      last_block = trace.in_clock;
    end

    expect_reg(REG_CNT_REINIT, 32'h0, '1, "no re-initialization during the measurement");
    check_eq("blocks with a measured loop", measured, $size(gaps));
    $display("MEASURED loop_latency %0d clocks", loop_max);
    $display("MEASURED latency %0d clocks", latency_max);
  endtask

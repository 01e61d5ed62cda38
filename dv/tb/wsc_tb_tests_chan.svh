// =============================================================================
// wsc_tb_tests_chan.svh: end-to-end tests on the channel emulator
// =============================================================================

  // ===========================================================================
  // Channel runs
  // ===========================================================================

  typedef struct {
    int unsigned     format;
    int              jones;
    real             pdl_db;
    real             snr_db;
    int unsigned     chan_seed;
    longint unsigned acquire_blocks;
    longint unsigned count_blocks;
    bit              reference;
  } chan_run_t;

  typedef struct {
    bit              aligned;
    longint unsigned aligned_symbols;
    real             ber;
    real             bits;
    real             swap;
    real             format_mismatch;
    real             hard_llr_conflicts;
    real             unused_lane_errors;
    real             saturated;
    real             samples;
    bit              ref_aligned;
    real             ref_ber;
  } chan_result_t;

  // Es/N0 in dB at which ideal detection gives the target BER
  function automatic real snr_for_ber(input int unsigned format, input real target);
    real low = 0.0;
    real high = 40.0;
    repeat (60) begin
      real middle = 0.5 * (low + high);
      if (qam_ber(format, middle) > target) low = middle;
      else high = middle;
    end
    return high;
  endfunction

  // These runs measure the blind path (CMA-QAM, carrier recovery, demapper)
  // against the double-precision model in its default blind mode, so the
  // sequencer stays in SEQ_CMA_QAM and the oscillator takes FREQ_WORD; the
  // whole acquisition is measured by the acquire tests
  task automatic blind_only();
    wr(REG_ACQ_CMA, 32'hFFFF_0000);
    wr(REG_FREQ, 32'h0000_4640);
  endtask

  // Hard reset, the format committed at block 0, then the channel into the
  // slice until the downstream model aligns, then a counted window
  function automatic chandle new_channel(input chan_run_t run);
    int unsigned align_blocks = (S == 16) ? 200 : 400;
    chandle      ch = wsc_chan_new(S, run.chan_seed);
    if (ch == null) $fatal(1, "TEST FAILED: channel emulator refused S=%0d", S);
    wsc_chan_config(ch, "format", real'(run.format));
    wsc_chan_config(ch, "jones", real'(run.jones));
    wsc_chan_config(ch, "pdl_db", run.pdl_db);
    wsc_chan_config(ch, "snr_db", run.snr_db);
    wsc_chan_config(ch, "align_after", real'(align_blocks * S));
    wsc_chan_config(ch, "align_window", 1024.0);
    return ch;
  endfunction

  task automatic chan_run(input chan_run_t run, output chan_result_t result);
    chandle          ch;
    chandle          ch_ref = null;
    chandle          algo = null;
    logic [31:0]     adapt;
    longint unsigned start_blocks;

    hard_reset(4);
    blind_only();
    wr(REG_FORMAT, 32'(run.format));
    commit_next();

    ch = new_channel(run);
    if (run.reference) begin
      ch_ref = new_channel(run);
      algo   = wsc_algo_new(S, T);
      if (algo == null) $fatal(1, "TEST FAILED: double-precision model refused S=%0d T=%0d", S, T);
      rd(REG_ADAPT, adapt);
      wsc_algo_config(algo, "leak", real'(adapt[12:8]));
    end

    @(negedge clk);
    u_src.chan = ch;
    u_src.chan_ref = ch_ref;
    u_src.algo = algo;
    u_src.source = SRC_CHAN;
    u_src.observe = 1'b1;
    u_src.set_gap(GAP_NONE);
    start_blocks = u_src.blocks_sent;

    // Acquisition, polled once per 16 blocks
    result.aligned = 1'b0;
    result.aligned_symbols = 0;
    while (u_src.blocks_sent - start_blocks < run.acquire_blocks) begin
      wait_blocks(16);
      @(posedge clk);
      if (wsc_chan_stat(ch, "aligned") != 0.0) begin
        result.aligned = 1'b1;
        result.aligned_symbols = (u_src.blocks_sent - start_blocks) * S;
        break;
      end
    end

    // Counted window
    if (result.aligned) begin
      wsc_chan_restart_count(ch);
      if (ch_ref != null) wsc_chan_restart_count(ch_ref);
      wait_blocks(run.count_blocks);
    end
    drain();
    result.ber = wsc_chan_ber(ch);
    result.bits = wsc_chan_stat(ch, "bits");
    result.swap = wsc_chan_stat(ch, "swap");
    result.format_mismatch = wsc_chan_stat(ch, "format_mismatch");
    result.hard_llr_conflicts = wsc_chan_stat(ch, "hard_llr_conflicts");
    result.unused_lane_errors = wsc_chan_stat(ch, "unused_lane_errors");
    result.saturated = wsc_chan_stat(ch, "saturated");
    result.samples = wsc_chan_stat(ch, "samples");

    result.ref_aligned = 1'b0;
    result.ref_ber = 1.0;
    if (ch_ref != null) begin
      result.ref_aligned = wsc_chan_stat(ch_ref, "aligned") != 0.0;
      result.ref_ber = wsc_chan_ber(ch_ref);
    end

    @(negedge clk);
    u_src.observe = 1'b0;
    u_src.source = SRC_RANDOM;
    u_src.chan = null;
    u_src.chan_ref = null;
    u_src.algo = null;
    wsc_chan_free(ch);
    if (ch_ref != null) wsc_chan_free(ch_ref);
    if (algo != null) wsc_algo_free(algo);

    // The downstream model observed every block through its own checks
    check(result.hard_llr_conflicts == 0.0, "hard decisions disagree with LLR signs");
    check(result.unused_lane_errors == 0.0, "unused lanes not zero");
    check(result.format_mismatch == 0.0, "blocks demapped in another format than sent");
    check_block_counts();
  endtask

  function automatic string format_name(input int unsigned format);
    return (format == 0) ? "QPSK" : (format == 1) ? "16-QAM" : "64-QAM";
  endfunction

  // ===========================================================================
  // formats_ber
  // ===========================================================================

  // Each format at a good SNR, on a random unitary matrix (jones 1) or the
  // identity (jones 0). The bound is the BER of ideal coherent detection at
  // the SNR less a margin: 3 dB for QPSK and 16-QAM, and 4 dB for 64-QAM,
  // whose 32-phase search grid costs about 1.5 dB at 26 dB.
  task automatic test_formats_ber(input int jones);
    real          snr    [3] = '{13.0, 20.0, 26.0};
    real          margin [3] = '{3.0, 3.0, 4.0};
    chan_run_t    run;
    chan_result_t result;
    real          bound;

    start_test();
    for (int format = 0; format < 3; format++) begin
      run.format = format;
      run.jones = jones;
      run.pdl_db = 0.0;
      run.snr_db = snr[format];
      run.chan_seed = seed * 16 + format;
      run.acquire_blocks = (S == 16) ? 2500 : 4000;
      run.count_blocks = (S == 16) ? 1500 : 3000;
      run.reference = 1'b1;
      chan_run(run, result);
      bound = qam_ber(format, snr[format] - margin[format]);
      note($sformatf(
           "%s at Es/N0 %.1f dB: BER %.3e over %.0f bits, bound %.3e (ideal %.3e), aligned after %0d symbols, swap %0.0f; double-precision model %s, BER %.3e",
           format_name(
               format
           ),
           snr[format],
           result.ber,
           result.bits,
           bound,
           qam_ber(
               format, snr[format]
           ),
           result.aligned_symbols,
           result.swap,
           result.ref_aligned ? "aligned" : "not aligned",
           result.ref_ber
           ));
      check(result.aligned, $sformatf("%s: downstream model never aligned", format_name(format)));
      check(result.bits >= 10.0 / bound, $sformatf("%s: too few bits counted", format_name(format)
            ));
      check(result.ber < bound, $sformatf(
            "%s: BER %.3e above the bound %.3e", format_name(format), result.ber, bound));
    end
  endtask

  // ===========================================================================
  // CMA acquisition
  // ===========================================================================

  // Acquisition from the centre tap counts when the downstream model finds
  // both polarizations within 50,000 symbols and the next window stays below
  // a BER of 1e-2 at the SNR that gives 1e-3 with ideal detection
  localparam real ACQUIRE_BER = 1.0e-2;
  localparam longint unsigned ACQUIRE_SYMBOLS = 50000;

  task automatic acquisition_run(input chan_run_t run, input string label,
                                 inout int unsigned misses);
    chan_result_t result;
    bit           acquired;
    chan_run(run, result);
    acquired = result.aligned && result.ber < ACQUIRE_BER;
    $display(
        "ACQUISITION %s %s: PDL %.2f dB, Es/N0 %.2f dB, %s after %0d symbols, BER %.3e over %.0f bits, swap %0.0f; double-precision model %s, BER %.3e",
        label, format_name(run.format), run.pdl_db, run.snr_db, acquired ? "acquired" : "MISS",
        result.aligned_symbols, result.ber, result.bits, result.swap,
        result.ref_aligned ? "aligned" : "not aligned", result.ref_ber);
    if (!acquired) misses++;
  endtask

  task automatic test_cma_acquisition(input int unsigned format);
    int unsigned channels = 4;
    int unsigned misses = 0;
    chan_run_t   run;

    if (!$value$plusargs("CHANNELS=%d", channels)) channels = 4;
    check(channels > 0, "no channel to acquire (CHANNELS=0)");
    start_test();
    for (int i = 0; i < channels; i++) begin
      run.format = format;
      run.jones = 1;
      run.pdl_db = 3.0 * real'(rng.range(0, 1000)) / 1000.0;
      run.snr_db = snr_for_ber(format, 1.0e-3);
      run.chan_seed = seed * 64 + i;
      run.acquire_blocks = ACQUIRE_SYMBOLS / S;
      run.count_blocks = (S == 16) ? 800 : 2000;
      run.reference = 1'b1;
      acquisition_run(run, $sformatf("channel %0d", run.chan_seed), misses);
    end
    check(misses == 0, $sformatf("%0d of %0d channels not acquired", misses, channels));
  endtask

  task automatic test_cma_example();
    int unsigned misses = 0;
    chan_run_t   run;

    start_test();
    for (int format = 0; format < 2; format++) begin
      run.format = format;
      run.jones = 2;
      run.pdl_db = 0.0;
      run.snr_db = snr_for_ber(format, 1.0e-3);
      run.chan_seed = seed * 64 + format;
      run.acquire_blocks = ACQUIRE_SYMBOLS / S;
      run.count_blocks = (S == 16) ? 800 : 2000;
      run.reference = 1'b1;
      acquisition_run(run, "example matrix", misses);
    end
    check(misses == 0, $sformatf("example matrix not acquired in %0d formats", misses));
  endtask

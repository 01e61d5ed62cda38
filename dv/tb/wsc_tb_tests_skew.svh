// =============================================================================
// wsc_tb_tests_skew.svh: output skew alignment and row centring
// =============================================================================

  // ===========================================================================
  // Helpers
  // ===========================================================================

  localparam int          CENTRE_TAP = int'((T - 1) / 2);
  localparam int          SHIFT_MAX = int'((T - 1) / 4);
  localparam logic [31:0] SKEW_VALID = 32'h0000_0040;

  // Shifts applied, and those applied while the skew report held an epoch
  // other than that of the bank, from the model's registers in every clock
  int unsigned shifts_seen = 0;
  int unsigned stale_shifts = 0;
  bit          shift_watch = 1'b0;

  // The sequence of states and operations is noted for the log
  logic [31:0] watch_last[4] = '{default: '0};

  always @(negedge clk) begin
    logic [31:0] count;
    logic [31:0] skew;
    logic [31:0] status;
    logic [31:0] now[4];
    if (shift_watch && rst_ni) begin
      count = 32'(wsc_dpi_reg(u_sb.model, int'(REG_CNT_SHIFT)));
      skew = 32'(wsc_dpi_reg(u_sb.model, int'(REG_SKEW)));
      status = 32'(wsc_dpi_reg(u_sb.model, int'(REG_STATUS)));
      if (count > shifts_seen) begin
        if (skew[11:8] != status[11:8]) stale_shifts++;
        shifts_seen = count;
      end
      now[0] = status & STATUS_SEQ_MASK;
      now[1] = count;
      now[2] = 32'(wsc_dpi_reg(u_sb.model, int'(REG_CNT_REINIT)));
      now[3] = 32'(wsc_dpi_reg(u_sb.model, int'(REG_CNT_LOAD)));
      if (now != watch_last) begin
        note($sformatf("state %0d shifts %0d reinits %0d loads %0d, SKEW 0x%08h", now[0] >> 12,
                       now[1], now[2], now[3], skew));
        watch_last = now;
      end
    end
  end

  function automatic int signed_field(input logic [2:0] value);
    return int'($signed(value));
  endfunction

  // Row p of the staging window takes unity at its tap on its polarization
  task automatic stage_rows(input int tap0, input int pol0, input int tap1, input int pol1);
    for (int i = 0; i < COEF_WORDS; i++) begin
      int          p = i / (2 * T);
      int          q = (i / T) % 2;
      int          t = i % T;
      logic [31:0] word = 32'h0;
      if (p == 0 && q == pol0 && t == tap0) word = 32'h400;
      if (p == 1 && q == pol1 && t == tap1) word = 32'h400;
      wr(REG_COEF_STAGE + 12'(4 * i), word);
    end
  endtask

  // Staged start with short acquisition steps, held in soft reset until the
  // link runs. 'adapt' clear leaves CTRL.ADAPT_EN off.
  task automatic skew_start(input int tap0, input int pol0, input int tap1, input int pol1,
                            input bit adapt, input real dgd);
    link_t link;
    start_test();
    wr(REG_CTRL, 32'hF);
    stage_rows(tap0, pol0, tap1, pol1);
    wr(REG_ACQ_CMA, {16'(1024 / S), 16'(1024 / S)});
    wr(REG_ACQ_DPC, {16'(1024 / S), 16'(2048 / S)});
    wr(REG_FORMAT, 32'h0);
    commit_next();
    shifts_seen = 0;
    stale_shifts = 0;
    shift_watch = 1'b1;
    wr(REG_CTRL, adapt ? 32'hE : 32'hC);
    link = link_default();
    link.format = 0;
    link.snr_db = 18.0;
    link.dgd = dgd;
    link.delay = rng.range(0, 31);
    link_start(link);
  endtask

  // Tap of the largest energy of each row in the snapshot
  task automatic main_taps(output int taps[2]);
    logic [31:0] words[];
    snapshot_set(words);
    for (int p = 0; p < 2; p++) begin
      longint best = -1;
      taps[p] = -1;
      for (int t = 0; t < T; t++) begin
        longint energy = 0;
        for (int q = 0; q < 2; q++) begin
          logic [31:0] w = words[(2*p+q)*T+t];
          energy += longint'(coef_field(w[11:0])) ** 2 + longint'(coef_field(w[27:16])) ** 2;
        end
        if (energy > best) begin
          best = energy;
          taps[p] = t;
        end
      end
    end
  endtask

  // Tracking with the transmitted assignment and quadrants, the main taps
  // within 'spread' T/2 positions of the centre tap, and the counts given
  task automatic expect_aligned(input string what, input int spread, input int unsigned shifts,
                                input int unsigned loads, input int unsigned reinits);
    int          taps[2];
    logic [31:0] data;
    wait_seq(SEQ_TRACK, 2 * ACQUIRE_SYMBOLS / S, what);
    main_taps(taps);
    for (int p = 0; p < 2; p++) begin
      int offset = taps[p] - CENTRE_TAP;
      check(offset <= spread && offset >= -spread, $sformatf(
            "%s: main tap of row %0d at %0d, centre %0d", what, p, taps[p], CENTRE_TAP));
    end
    link_count_clean(2, what, 1.0e-4);
    rd(REG_PILOT_STAT, data);
    check((data & PILOT_RESOLVED) == PILOT_RESOLVED, {what, ": pilots not resolved"});
    check(data[2] == 1'b0, {what, ": outputs exchanged on an unswapped channel"});
    expect_reg(REG_CNT_SHIFT, 32'(shifts), '1, {what, ": shifts applied"});
    expect_reg(REG_CNT_LOAD, 32'(loads), '1, {what, ": loads applied, a restart loads again"});
    expect_reg(REG_CNT_REINIT, 32'(reinits), '1, {what, ": re-initializations applied"});
    expect_reg(REG_SKEW, 32'h0, SKEW_VALID, {what, ": skew still reported"});
    expect_reg(REG_STATUS, seq_field(SEQ_TRACK), STATUS_SEQ_MASK, {what, ": still in SEQ_TRACK"});
    check_eq({what, ": shifts applied on a report of an older epoch"}, stale_shifts, 0);
  endtask

  // Polls the model every clock until its skew engine runs a split job
  task automatic wait_split_job(input longint unsigned blocks, input string what);
    longint unsigned limit = u_src.blocks_sent + blocks;
    int              engine = 0;
    while (!(engine[8] && engine[7:0] != 0) && u_src.blocks_sent < limit) begin
      @(negedge clk);
      engine = wsc_dpi_skew_engine(u_sb.model);
    end
    check(engine[8] == 1'b1, {what, ": no shift computed for the skewed outputs"});
  endtask

  // ===========================================================================
  // skew_shift
  // ===========================================================================

  // Rows staged on X and Y with main taps off the centre so that output 1
  // comes SKEW symbols after output 0: the skew is reported in SEQ_HUNT, one
  // shift moves both main taps onto the centre, and the outputs lock and
  // track with no second shift and no restart
  task automatic test_skew_shift();
    int          skew;
    int          row0;
    int          row1;
    logic [31:0] data;
    if (!$value$plusargs("SKEW=%d", skew)) skew = 1;
    check(skew != 0 && skew >= -SHIFT_MAX && skew <= SHIFT_MAX, $sformatf(
          "SKEW %0d outside the shift range of T = %0d", skew, T));
    // Output p is late by its row's offset in symbols
    row0 = (skew > 0) ? -(skew / 2) : (-skew + 1) / 2;
    row1 = row0 + skew;
    note($sformatf("rows staged at taps %0d and %0d", CENTRE_TAP + 2 * row0,
                   CENTRE_TAP + 2 * row1));
    skew_start(CENTRE_TAP + 2 * row0, 0, CENTRE_TAP + 2 * row1, 1, 1'b1, 0.0);
    expect_aligned($sformatf("skew %0d", skew), 0, 1, 1, 0);
    rd(REG_SKEW, data);
    check_eq("SKEW.SHIFT_X", signed_field(data[18:16]), -row0);
    check_eq("SKEW.SHIFT_Y", signed_field(data[22:20]), -row1);
    link_stop();
  endtask

  // ===========================================================================
  // skew_restart
  // ===========================================================================

  // Rows staged one symbol further apart than a shift can take, with
  // adaptation off so that the skew stays: the skew is reported in SEQ_HUNT
  // and restarts acquisition with no shift applied
  task automatic test_skew_restart();
    int              skew = SHIFT_MAX + 1;
    int              row0 = -(skew / 2);
    int              row1 = row0 + skew;
    longint unsigned limit;
    logic [31:0]     status;
    logic [31:0]     report = '0;
    skew_start(CENTRE_TAP + 2 * row0, 0, CENTRE_TAP + 2 * row1, 1, 1'b0, 0.0);
    limit = u_src.blocks_sent + 2 * ACQUIRE_SYMBOLS / S;
    do begin
      @(negedge clk);
      status = 32'(wsc_dpi_reg(u_sb.model, int'(REG_STATUS)));
      if ((status & STATUS_SEQ_MASK) == seq_field(SEQ_HUNT)) begin
        report = 32'(wsc_dpi_reg(u_sb.model, int'(REG_SKEW)));
      end
    end while ((status & STATUS_SEQ_MASK) != seq_field(SEQ_RESTART) &&
               u_src.blocks_sent < limit);
    check((status & STATUS_SEQ_MASK) == seq_field(SEQ_RESTART),
          "skew beyond the shift range: acquisition not restarted");
    check((report & SKEW_VALID) != 0 && int'($signed(report[5:0])) == skew, $sformatf(
          "skew report 0x%08h before the restart, expected a skew of %0d", report, skew));
    expect_reg(REG_CNT_SHIFT, 32'h0, '1, "a shift applied for a skew beyond the shift range");
    link_stop();
  endtask

  // ===========================================================================
  // skew_dgd
  // ===========================================================================

  // A skewed staged start on a channel with half a symbol of DGD: the rows
  // also absorb the DGD, so the main taps end within one T/2 position of
  // the centre
  task automatic test_skew_dgd();
    skew_start(CENTRE_TAP, 0, CENTRE_TAP + 2, 1, 1'b1, 0.5);
    expect_aligned("skew on DGD", 1, 1, 1, 0);
    link_stop();
  endtask

  // ===========================================================================
  // dup_centre
  // ===========================================================================

  // Both rows on X, row 0 off the centre (taps 5 and 3 at T = 7, 7 and 3 at
  // T = 11). The re-initialization centres row 0 before it forms row 1, so
  // both main taps end on the centre tap with no shift.
  task automatic test_dup_centre();
    int tap0 = (T == 7) ? 5 : CENTRE_TAP + 2;
    skew_start(tap0, 0, 3, 0, 1'b1, 0.0);
    expect_aligned("duplicate start", 0, 0, 1, 1);
    expect_reg(REG_CNT_SING, 32'h1, '1, "one singularity");
    link_stop();
  endtask

  // ===========================================================================
  // skew_load, skew_reinit, skew_los
  // ===========================================================================

  // A software load of the same skewed set while the shift is computed or
  // pending: the load is applied, no shift comes from the report of the old
  // epoch, and the report of the new epoch gives the one shift
  task automatic test_skew_load();
    logic [31:0] cancels;
    skew_start(CENTRE_TAP, 0, CENTRE_TAP + 2, 1, 1'b1, 0.0);
    wait_split_job(2 * ACQUIRE_SYMBOLS / S, "before the load");
    rd(REG_CNT_CANCEL, cancels);
    // The write lands before the clock in which the shift would apply
    wait_clocks(rng.range(0, 5 * T - 6));
    wr(REG_COEF_CMD, 32'h1);
    wait_clocks(8);
    expect_reg(REG_CNT_LOAD, 32'h2, '1, "load applied");
    note($sformatf("%0d shifts before the load landed", shifts_seen));
    expect_aligned("after the load", 0, 1, 2, 0);
    link_stop();
  endtask

  // A singularity while the shift is computed: with adaptation off, the
  // staged rows reach SEQ_HUNT unchanged, and adaptation is switched on
  // once the shift is being computed. The centre-tap check finds row 1
  // empty there, the re-initialization holds back and replaces the shift,
  // and it centres row 0 and puts row 1 on its complement.
  task automatic test_skew_reinit();
    skew_start(CENTRE_TAP, 0, CENTRE_TAP + 2, 1, 1'b0, 0.0);
    wr(REG_SING, 32'h0000_0120);
    commit_next();
    wait_split_job(2 * ACQUIRE_SYMBOLS / S, "before the re-initialization");
    wr(REG_CTRL, 32'hE);
    expect_aligned("after the re-initialization", 0, 0, 1, 1);
    link_stop();
  endtask

  // Loss of signal while the shift is computed: the computation is dropped,
  // the sequencer waits out the loss in SEQ_HUNT, and once the signal is
  // back and the pilots are seen again one shift aligns the outputs
  task automatic test_skew_los();
    logic [31:0] data;
    skew_start(CENTRE_TAP, 0, CENTRE_TAP + 2, 1, 1'b1, 0.0);
    wr(REG_LOS_TIME, {16'd64, 16'd32});
    commit_next();
    wait_split_job(2 * ACQUIRE_SYMBOLS / S, "before the loss");
    wsc_chan_config(link_chan, "mute", 1.0);
    wait_clocks(5 * T + 2);
    note($sformatf("%0d shifts applied in the %0d clocks after the signal was cut", shifts_seen,
                   5 * T + 2));
    do begin
      @(posedge clk);
      rd(REG_STATUS, data);
    end while (data[1] == 1'b0);
    expect_reg(REG_STATUS, seq_field(SEQ_HUNT), STATUS_SEQ_MASK, "SEQ_HUNT frozen in LOS");
    wait_blocks(FRAME_BLOCKS / 4);
    wsc_chan_config(link_chan, "mute", 0.0);
    expect_aligned("after the loss", 0, 1, 1, 0);
    expect_reg(REG_EVENT, 32'h1 << EV_LOS_SET, 32'h1 << EV_LOS_SET, "LOS declared");
    link_stop();
  endtask

  // ===========================================================================
  // dup_cma
  // ===========================================================================

  localparam int unsigned DUP_CHANNELS = 6;

  // In-band delays of both rows in quarter taps, from the model's active
  // bank and AGC gains by the tap-monitor arithmetic
  function automatic void model_row_delays(output int delay[2]);
    int coef_re[44];
    int coef_im[44];
    int gains[2];
    int result[5];
    for (int i = 0; i < 44; i++) begin
      logic [31:0] word = (i < COEF_WORDS) ? 32'(wsc_dpi_coef(u_sb.model, i)) : 32'h0;
      coef_re[i] = coef_field(word[11:0]);
      coef_im[i] = coef_field(word[27:16]);
    end
    gains[0] = wsc_dpi_agc_gain(u_sb.model, 0);
    gains[1] = wsc_dpi_agc_gain(u_sb.model, 1);
    wsc_dpi_mon_taps(T, coef_re, coef_im, gains, result);
    delay[0] = result[3];
    delay[1] = result[4];
  endfunction

  // A duplicate-polarization start reached by CMA from the centre-tap
  // identity, not staged: QPSK on a channel with one symbol of DGD between
  // the transmitted polarizations and a random unitary matrix. Channels are
  // taken from DUP_CHANNEL on (seed * 100 without it) until the slice
  // declares a singularity and, in the last clock before the
  // re-initialization is applied, its rows lie at in-band delays at least
  // 1.5 taps apart, the rows of one polarization whose outputs are a symbol
  // apart. The re-initialization centres row 0 on its in-band delay, and the
  // slice reaches tracking with the transmitted assignment and quadrants and
  // both main taps within one T/2 position of the centre.
  localparam int DUP_APART = 6;

  task automatic test_dup_cma();
    link_t           link;
    int              delay[2];
    int              last_delay[2];
    int              taps[2];
    int unsigned     first = seed * 100;
    bit              found = 1'b0;
    longint unsigned limit;
    logic [31:0]     count;
    logic [31:0]     status;
    logic [31:0]     data;

    void'($value$plusargs("DUP_CHANNEL=%d", first));
    for (int k = 0; k < int'(DUP_CHANNELS) && !found; k++) begin
      start_test();
      wr(REG_CTRL, 32'h7);
      wr(REG_ACQ_CMA, {16'(1024 / S), 16'(1024 / S)});
      wr(REG_ACQ_DPC, {16'(1024 / S), 16'(2048 / S)});
      wr(REG_FORMAT, 32'h0);
      commit_next();
      wr(REG_CTRL, 32'h6);
      link = link_default();
      link.format = 0;
      link.snr_db = 18.0;
      link.jones = 1;
      link.dgd = 1.0;
      link.chan_seed = first + k;
      link.delay = rng.range(0, 31);
      link_start(link);

      // Up to the first singularity, or tracking without one
      limit = u_src.blocks_sent + ACQUIRE_SYMBOLS / S;
      do begin
        @(negedge clk);
        count = 32'(wsc_dpi_reg(u_sb.model, int'(REG_CNT_SING)));
        status = 32'(wsc_dpi_reg(u_sb.model, int'(REG_STATUS)));
      end while (count == 0 && (status & STATUS_SEQ_MASK) != seq_field(SEQ_TRACK) &&
                 u_src.blocks_sent < limit);
      if (count != 0) begin
        // The delays of the bank that the re-initialization replaces
        model_row_delays(last_delay);
        do begin
          delay = last_delay;
          @(negedge clk);
          count = 32'(wsc_dpi_reg(u_sb.model, int'(REG_CNT_REINIT)));
          if (count == 0) model_row_delays(last_delay);
        end while (count == 0 && u_src.blocks_sent < limit);
        note($sformatf("channel %0d: singularity, rows at in-band delays %0d and %0d quarter taps before the re-initialization",
                       link.chan_seed, delay[0], delay[1]));
        found = count != 0 && (delay[0] - delay[1] >= DUP_APART || delay[1] - delay[0] >= DUP_APART);
      end else begin
        note($sformatf("channel %0d: no singularity, sequencer state %0d", link.chan_seed,
                       status[15:12]));
      end
      if (!found) link_stop();
    end
    check(found, $sformatf(
          "no duplicate start with the rows a symbol apart reached by CMA in %0d channels",
          DUP_CHANNELS));
    if (!found) return;

    wait_seq(SEQ_TRACK, 2 * ACQUIRE_SYMBOLS / S, "duplicate start reached by CMA");
    rd(REG_CNT_REINIT, data);
    check(data >= 1, "no re-initialization of the duplicate start");
    main_taps(taps);
    for (int p = 0; p < 2; p++) begin
      int offset = taps[p] - CENTRE_TAP;
      check(offset >= -1 && offset <= 1, $sformatf(
            "duplicate start: main tap of row %0d at %0d, centre %0d", p, taps[p], CENTRE_TAP));
    end
    link_count_clean(2, "duplicate start reached by CMA", 1.0e-4);
    rd(REG_PILOT_STAT, data);
    check((data & PILOT_RESOLVED) == PILOT_RESOLVED, "duplicate start: pilots not resolved");
    expect_reg(REG_STATUS, seq_field(SEQ_TRACK), STATUS_SEQ_MASK, "duplicate start: still in SEQ_TRACK");
    link_stop();
  endtask

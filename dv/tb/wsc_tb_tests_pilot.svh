// =============================================================================
// wsc_tb_tests_pilot.svh: pilot lock, quadrants, frames and format outage
// =============================================================================

  // ===========================================================================
  // Link to the channel emulator with upstream transforms
  // ===========================================================================

  localparam logic [31:0] PILOT_LOCK = 32'h0000_0001;
  localparam logic [31:0] PILOT_NUMBER_VALID = 32'h0000_0002;
  localparam logic [31:0] PILOT_SWAP = 32'h0000_0004;
  localparam logic [31:0] PILOT_WRONG = 32'h0000_2000;
  localparam logic [31:0] PILOT_PHASE_OK = 32'h0000_4000;
  localparam logic [31:0] PILOT_RESOLVED = PILOT_LOCK | PILOT_NUMBER_VALID | PILOT_PHASE_OK;

  localparam logic [31:0] STATUS_FRAME_STALE = 32'h0000_0040;

  typedef struct {
    int unsigned format;
    real         snr_db;
    int          jones;
    real         pdl_db;
    real         dgd;
    int unsigned chan_seed;
    int unsigned first_frame;
    int          switch_frame;
    int unsigned switch_format;
    int unsigned switch_every;
    int          switch_later[3];
    int          switch_last[2];
    bit          switch_repeat;
    int unsigned delay;
    bit          swap;
    int unsigned turns_x;
    int unsigned turns_y;
    bit          duplicate;
    gap_e        gaps;
  } link_t;

  chandle link_chan = null;

  function automatic link_t link_default();
    link_t link;
    link.format        = 0;
    link.snr_db        = 99.0;
    link.jones         = 0;
    link.pdl_db        = 0.0;
    link.dgd           = 0.0;
    link.chan_seed     = seed;
    link.first_frame   = 0;
    link.switch_frame  = -1;
    link.switch_format = 0;
    link.switch_every  = 1;
    link.switch_later  = '{-1, -1, -1};
    link.switch_last   = '{-1, -1};
    link.switch_repeat = 1'b0;
    link.delay         = 0;
    link.swap          = 1'b0;
    link.turns_x       = 0;
    link.turns_y       = 0;
    link.duplicate     = 1'b0;
    link.gaps          = GAP_NONE;
    return link;
  endfunction

  // No adaptation, the sequencer held in CMA-QAM, the frequency word from
  // FREQ_WORD; committed with the format at block 0
  task automatic quiet_slice(input int unsigned format);
    wr(REG_CTRL, 32'h4);
    wr(REG_ACQ_CMA, 32'hFFFF_0000);
    wr(REG_FREQ, 32'h0000_4640);
    wr(REG_FORMAT, 32'(format));
    commit_next();
  endtask

  task automatic link_start(input link_t link);
    chandle ch = wsc_chan_new(S, link.chan_seed);
    if (ch == null) $fatal(1, "TEST FAILED: channel emulator refused S=%0d", S);
    wsc_chan_config(ch, "format", real'(link.format));
    wsc_chan_config(ch, "first_frame", real'(link.first_frame));
    if (link.switch_frame >= 0) begin
      wsc_chan_config(ch, "switch_frame", real'(link.switch_frame));
      wsc_chan_config(ch, "switch_format", real'(link.switch_format));
      wsc_chan_config(ch, "switch_every", real'(link.switch_every));
      wsc_chan_config(ch, "switch_format_2", real'(link.switch_later[0]));
      wsc_chan_config(ch, "switch_format_3", real'(link.switch_later[1]));
      wsc_chan_config(ch, "switch_format_4", real'(link.switch_later[2]));
      wsc_chan_config(ch, "switch_format_5", real'(link.switch_last[0]));
      wsc_chan_config(ch, "switch_format_6", real'(link.switch_last[1]));
      wsc_chan_config(ch, "switch_repeat", real'(link.switch_repeat));
    end
    wsc_chan_config(ch, "jones", real'(link.jones));
    wsc_chan_config(ch, "pdl_db", link.pdl_db);
    wsc_chan_config(ch, "dgd", link.dgd);
    wsc_chan_config(ch, "snr_db", link.snr_db);
    wsc_chan_config(ch, "delay_max", real'((12 + link.delay + S > 64) ? 64 : 12 + link.delay + S));
    wsc_chan_config(ch, "align_after", 1.0e9);
    @(negedge clk);
    u_src.symbol_delay     = link.delay;
    u_src.lane_swap        = link.swap;
    u_src.lane_turns[0]    = link.turns_x;
    u_src.lane_turns[1]    = link.turns_y;
    u_src.lane_duplicate   = link.duplicate;
    u_src.chan             = ch;
    u_src.source           = SRC_CHAN;
    u_src.observe          = 1'b1;
    u_src.set_gap(link.gaps);
    u_blocks.predict_frames = 1'b0;
    link_chan = ch;
  endtask

  task automatic link_stop();
    drain();
    @(negedge clk);
    u_src.observe        = 1'b0;
    u_src.source         = SRC_RANDOM;
    u_src.chan           = null;
    u_src.symbol_delay   = 0;
    u_src.lane_swap      = 1'b0;
    u_src.lane_turns[0]  = 0;
    u_src.lane_turns[1]  = 0;
    u_src.lane_duplicate = 1'b0;
    for (int p = 0; p < NUM_POL; p++) u_src.delay_line[p].delete();
    check(wsc_chan_stat(link_chan, "hard_llr_conflicts") == 0.0,
          "hard decisions disagree with LLR signs");
    check(wsc_chan_stat(link_chan, "unused_lane_errors") == 0.0, "unused lanes not zero");
    wsc_chan_free(link_chan);
    link_chan = null;
    check_block_counts();
  endtask

  // Reads PILOT_STATUS every few blocks until the masked bits match
  task automatic wait_pilot(input logic [31:0] mask, input logic [31:0] value,
                            input int unsigned frames, input string what,
                            output logic [31:0] data);
    longint unsigned limit = u_src.blocks_sent + longint'(frames) * FRAME_BLOCKS;
    rd(REG_PILOT_STAT, data);
    while ((data & mask) != value && u_src.blocks_sent < limit) begin
      wait_blocks(8);
      @(posedge clk);
      rd(REG_PILOT_STAT, data);
    end
    check((data & mask) == value, $sformatf(
          "%s: PILOT_STATUS 0x%08h, wanted 0x%08h under mask 0x%08h within %0d frames", what,
          data, value, mask, frames));
  endtask

  // Lets the downstream model align from now on and counts a window of
  // frames, then checks an error-free, unrotated and unswapped output
  task automatic link_count_clean(input int unsigned frames, input string what,
                                  input real max_ber = 0.0);
    real observed = wsc_chan_stat(link_chan, "blocks_out") * real'(S);
    wsc_chan_config(link_chan, "align_after", observed + 512.0);
    wait_blocks(longint'(frames) * FRAME_BLOCKS + (L + 1024 / S));
    check(wsc_chan_stat(link_chan, "aligned") != 0.0, {what, ": downstream model did not align"});
    check(wsc_chan_stat(link_chan, "bits") > 0.0, {what, ": no bit counted"});
    check(wsc_chan_ber(link_chan) <= max_ber, $sformatf(
          "%s: %0.0f bit errors in %0.0f bits", what, wsc_chan_stat(link_chan, "bit_errors"),
          wsc_chan_stat(link_chan, "bits")));
    check(wsc_chan_stat(link_chan, "swap") == 0.0, {what, ": output X carries transmitted Y"});
    check(wsc_chan_stat(link_chan, "quad_x") == 0.0 && wsc_chan_stat(link_chan, "quad_y") == 0.0,
          $sformatf("%s: output rotated by %0.0f and %0.0f quarter turns", what,
                    wsc_chan_stat(link_chan, "quad_x"), wsc_chan_stat(link_chan, "quad_y")));
    check(wsc_chan_stat(link_chan, "format_mismatch") == 0.0, $sformatf(
          "%s: %0.0f symbols demapped in another format than sent", what,
          wsc_chan_stat(link_chan, "format_mismatch")));
  endtask

  // Waits until the frame counter follows the received frame numbers:
  // FRAME.NUMBER equals the received number of the last block or the next
  task automatic wait_realigned(input string what);
    logic [31:0]     frame;
    logic [31:0]     pilot;
    logic [31:0]     status;
    longint unsigned limit = u_src.blocks_sent + 3 * FRAME_BLOCKS;
    do begin
      wait_blocks(8);
      @(posedge clk);
      rd(REG_PILOT_STAT, pilot);
      rd(REG_FRAME, frame);
      rd(REG_STATUS, status);
    end while (!(pilot[1] && !status[6] &&
                 (frame[15:0] == pilot[31:16] || frame[15:0] == 16'(pilot[31:16] + 1))) &&
               u_src.blocks_sent < limit);
    check(pilot[1] && (frame[15:0] == pilot[31:16] || frame[15:0] == 16'(pilot[31:16] + 1)),
          $sformatf("%s: FRAME 0x%08h does not follow the received frame number of PILOT_STATUS 0x%08h",
                    what, frame, pilot));
    check(!status[6], {what, ": frame number still stale"});
  endtask

  // Reads and clears a counter
  task automatic take_counter(input logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);
    rd(addr, data);
    wr(addr, 32'h0);
  endtask

  // ===========================================================================
  // pilot_lock
  // ===========================================================================

  // Lock from several pilot positions, with random quarter turns on both
  // lanes and input gaps. The first run, with no delay, gives the position
  // that the others must move by their delay; the quadrant corrections must
  // undo the turns exactly on this noise-free identity channel.
  task automatic test_pilot_lock();
    int unsigned delays[4];
    int unsigned base_position = 0;
    logic [31:0] data;
    link_t       link;

    delays[0] = 0;
    delays[1] = rng.range(1, 7);
    delays[2] = rng.range(8, 19);
    delays[3] = rng.range(20, 31);
    start_test();
    foreach (delays[i]) begin
      if (i > 0) hard_reset(4);
      quiet_slice(0);
      link         = link_default();
      link.delay   = delays[i];
      link.turns_x = rng.range(0, 3);
      link.turns_y = rng.range(0, 3);
      link.gaps    = (i == 0) ? GAP_NONE : GAP_RANDOM;
      u_src.random_idle_permille = rng.range(50, 400);
      link_start(link);

      wait_pilot(PILOT_RESOLVED | PILOT_WRONG, PILOT_RESOLVED, 12, "pilot lock", data);
      note($sformatf("delay %0d symbols, turns %0d and %0d: PILOT_STATUS 0x%08h", delays[i],
                     link.turns_x, link.turns_y, data));
      if (i == 0) base_position = data[12:8];
      check_eq("POSITION moves with the delay", data[12:8], (base_position + delays[i]) % 32);
      check_eq("QUAD_X undoes the turns", data[5:4], (4 - link.turns_x) % 4);
      check_eq("QUAD_Y undoes the turns", data[7:6], (4 - link.turns_y) % 4);
      check(data[2] == 1'b0, "SWAP set without a swap");
      expect_reg(REG_STATUS, 32'h0000_0020, 32'h0000_0060, "STATUS.FRAME_LOCK, not stale");
      expect_reg(REG_EVENT, 32'h1 << EV_LOCK, (32'h1 << EV_LOCK) | (32'h1 << EV_UNLOCK) |
                 (32'h1 << EV_WRONG), "LOCK event only");
      link_count_clean(3, $sformatf("delay %0d", delays[i]));
      expect_reg(REG_CNT_WRONG, 32'h0, '1, "no wrong data");
      expect_reg(REG_CNT_UNLOCK, 32'h0, '1, "no loss of lock");
      link_stop();
    end
  endtask

  // ===========================================================================
  // pilot_quadrants
  // ===========================================================================

  // Each of the four quarter turns on each polarization, in four runs
  task automatic test_pilot_quadrants();
    int unsigned turns[4][2] = '{'{0, 1}, '{1, 3}, '{2, 0}, '{3, 2}};
    logic [31:0] data;
    link_t       link;

    start_test();
    foreach (turns[i]) begin
      if (i > 0) hard_reset(4);
      quiet_slice(1);
      link         = link_default();
      link.format  = 1;
      link.snr_db  = 30.0;
      link.turns_x = turns[i][0];
      link.turns_y = turns[i][1];
      link.delay   = rng.range(0, 31);
      link_start(link);
      wait_pilot(PILOT_RESOLVED | PILOT_WRONG, PILOT_RESOLVED, 12, "lock with turns", data);
      check_eq("QUAD_X", data[5:4], (4 - turns[i][0]) % 4);
      check_eq("QUAD_Y", data[7:6], (4 - turns[i][1]) % 4);
      link_count_clean(2, $sformatf("turns %0d and %0d", turns[i][0], turns[i][1]), 1.0e-4);
      link_stop();
    end
  endtask

  // ===========================================================================
  // pilot_swap
  // ===========================================================================

  // Exchanged lanes: the pilot unit reports and undoes the swap, with no
  // wrong data at any time
  task automatic test_pilot_swap();
    logic [31:0] data;
    link_t       link;

    start_test();
    quiet_slice(0);
    link         = link_default();
    link.swap    = 1'b1;
    link.turns_x = rng.range(0, 3);
    link.turns_y = rng.range(0, 3);
    link.delay   = rng.range(0, 31);
    link_start(link);
    wait_pilot(PILOT_RESOLVED | PILOT_SWAP, PILOT_RESOLVED | PILOT_SWAP, 12, "swapped lock", data);
    check_eq("QUAD_X of the swapped lanes", data[5:4], (4 - link.turns_y) % 4);
    check_eq("QUAD_Y of the swapped lanes", data[7:6], (4 - link.turns_x) % 4);
    link_count_clean(3, "swapped lanes");
    expect_reg(REG_CNT_WRONG, 32'h0, '1, "no wrong data on a swapped channel");
    expect_reg(REG_EVENT, 32'h0, 32'h1 << EV_WRONG, "no WRONG flag");
    link_stop();
  endtask

  // ===========================================================================
  // pilot_relock
  // ===========================================================================

  // Lock, then the pilots move by a few symbols: lock is lost after UNLOCK
  // bad sync words, the target frame numbers go stale, and lock returns at
  // the new position. Then a slip of both lanes, then one lane turned alone,
  // which is wrong data.
  task automatic test_pilot_relock();
    logic [31:0] data;
    logic [31:0] count;
    int unsigned position;
    int unsigned shift = rng.range(1, 31);
    link_t       link;

    start_test();
    wr(REG_EVENT_MASK, (32'h1 << EV_UNLOCK) | (32'h1 << EV_SLIP) | (32'h1 << EV_WRONG));
    quiet_slice(0);
    link       = link_default();
    link.delay = rng.range(0, 8);
    link_start(link);
    wait_pilot(PILOT_RESOLVED, PILOT_RESOLVED, 12, "first lock", data);
    position = data[12:8];
    check(irq === 1'b0, "irq_o high before any masked event");

    // Pilots move
    @(negedge clk);
    u_src.symbol_delay = link.delay + shift;
    wait_pilot(PILOT_LOCK, 32'h0, 6, "loss of lock", data);
    wait_clocks(4);
    expect_reg(REG_EVENT, 32'h1 << EV_UNLOCK, 32'h1 << EV_UNLOCK, "UNLOCK flag");
    check(irq === 1'b1, "irq_o low with the UNLOCK flag set and enabled");
    expect_reg(REG_STATUS, STATUS_FRAME_STALE, STATUS_FRAME_STALE | 32'h20, "stale, no lock");
    take_counter(REG_CNT_UNLOCK, count);
    check_eq("one loss of lock", count, 1);
    wait_pilot(PILOT_RESOLVED, PILOT_RESOLVED, 12, "second lock", data);
    check_eq("new POSITION", data[12:8], (position + shift) % 32);
    wait_realigned("after the second lock");
    expect_reg(REG_STATUS, 32'h20, 32'h20, "locked");

    // Misjudged pilots before the loss of lock may have raised WRONG
    wr(REG_EVENT, 32'hFFFF_FFFF);
    wait_clocks(2);
    check(irq === 1'b0, "irq_o high after the flags were cleared");

    // Both lanes turn by the same quarter: a cycle slip
    @(negedge clk);
    u_src.lane_turns[0] = 1;
    u_src.lane_turns[1] = 1;
    wait_blocks(2 * FRAME_BLOCKS);
    rd(REG_PILOT_STAT, data);
    check_eq("QUAD_X after the slip", data[5:4], 3);
    check_eq("QUAD_Y after the slip", data[7:6], 3);
    take_counter(REG_CNT_SLIP, count);
    check_eq("one slip", count, 1);
    expect_reg(REG_EVENT, 32'h1 << EV_SLIP, 32'h1 << EV_SLIP, "SLIP flag");
    expect_reg(REG_CNT_SLIP, 32'h0, '1, "CNT_SLIP cleared by the write");
    wr(REG_EVENT, 32'h1 << EV_SLIP);

    // One lane turns alone: every pilot of it errs, which is wrong data
    @(negedge clk);
    u_src.lane_turns[1] = 2;
    wait_pilot(PILOT_WRONG, PILOT_WRONG, 4, "wrong data", data);
    wait_clocks(2);
    expect_reg(REG_EVENT, 32'h1 << EV_WRONG, 32'h1 << EV_WRONG, "WRONG flag");
    rd(REG_CNT_WRONG, count);
    check(count >= 1, "CNT_WRONG not counted");
    check(irq === 1'b1, "irq_o low with the WRONG flag set and enabled");
    link_stop();
  endtask

  // ===========================================================================
  // format_outage
  // ===========================================================================

  // The emulated transmitter switches format at its own frame number, chosen
  // here in advance. Software learns the received frame number, writes the
  // shadow format and commits for that target frame. Then the input stops
  // for longer than L clocks and falls to LOS between the commit and the
  // target, after the pilots were moved onto the first symbol of a block.
  task automatic test_format_outage();
    logic [31:0]     data;
    logic [31:0]     status;
    int unsigned     first = rng.range(0, 65535);
    int unsigned     target;
    int unsigned     position;
    int unsigned     delay;
    int unsigned     to_format = rng.range(0, 1) ? 2 : 0;
    longint unsigned los_blocks;
    link_t           link;

    start_test();
    target = (first + 40) % 65536;

    // Find where the pilots fall, then shift them onto a block start
    quiet_slice(1);
    link               = link_default();
    link.format        = 1;
    link.snr_db        = 35.0;
    link.first_frame   = first;
    link.switch_frame  = target;
    link.switch_format = to_format;
    link_start(link);
    wait_pilot(PILOT_LOCK, PILOT_LOCK, 8, "lock to find the pilots", data);
    position = data[12:8];
    delay = (S - position % S) % S;
    @(negedge clk);
    u_src.symbol_delay = delay;
    if (delay != 0) wait_pilot(PILOT_LOCK, 32'h0, 6, "loss of lock after the shift", data);
    wait_pilot(PILOT_RESOLVED, PILOT_RESOLVED, 12, "lock at a block start", data);
    check_eq("pilots at a block start", data[8+:$clog2(S)], 0);
    wsc_chan_config(link_chan, "align_after", wsc_chan_stat(link_chan, "blocks_out") * real'(S));
    wait_realigned("before the commit");
    rd(REG_FRAME, data);
    note($sformatf("frame %0d, target %0d, switch to format %0d", data[15:0], target, to_format));
    check(16'(target - data[15:0]) > 2 && 16'(target - data[15:0]) < 16'h8000,
          "target frame already near or passed before the commit");

    // Commit for the target frame
    wr(REG_FORMAT, 32'(to_format));
    wr(REG_COMMIT, {16'(target), 16'h0003});
    expect_reg(REG_COMMIT, {16'(target), 16'h0003}, 32'hFFFF_0007, "commit pending for the target");

    // An input gap of several L: nothing applies
    source_gap(GAP_IDLE);
    wait_clocks(4 * L + rng.range(0, 50));
    expect_reg(REG_STATUS, 32'h4, 32'h4, "commit pending through a long gap");
    source_gap(GAP_NONE);

    // Loss of signal for a few frames, then the link comes back
    wsc_chan_config(link_chan, "mute", 1.0);
    los_blocks = 0;
    do begin
      wait_blocks(16);
      @(posedge clk);
      rd(REG_STATUS, status);
      los_blocks += 16;
    end while (status[1] == 1'b0 && los_blocks < 4 * FRAME_BLOCKS);
    check(status[1] == 1'b1, "no LOS from a muted link");
    check(status[2] == 1'b1, "commit applied by the loss of signal");
    wait_blocks(FRAME_BLOCKS);
    wsc_chan_config(link_chan, "mute", 0.0);
    wait_pilot(PILOT_LOCK, PILOT_LOCK, 8, "lock after the outage", data);
    rd(REG_STATUS, status);
    check(status[2] == 1'b1, "commit applied before the frame number was known again");
    wait_realigned("after the outage");
    rd(REG_FRAME, data);
    check(16'(target - data[15:0]) > 1 && 16'(target - data[15:0]) < 16'h8000,
          $sformatf("target frame %0d passed during the outage (frame %0d)", target, data[15:0]));

    // Through the target and a few frames more
    do begin
      wait_blocks(16);
      @(posedge clk);
      rd(REG_STATUS, status);
    end while (status[2] == 1'b1 && u_src.blocks_sent < 400 * FRAME_BLOCKS);
    check(status[2] == 1'b0, "commit never applied");
    check_eq("active format", status[17:16], to_format);
    wait_blocks(3 * FRAME_BLOCKS);
    check(wsc_chan_stat(link_chan, "aligned") != 0.0, "downstream model did not align");
    check(wsc_chan_stat(link_chan, "format_mismatch") == 0.0, $sformatf(
          "%0.0f symbols demapped in another format than sent",
          wsc_chan_stat(link_chan, "format_mismatch")));
    check(wsc_chan_stat(link_chan, "block_format") == real'(to_format),
          "transmitter did not switch");
    expect_reg(REG_CNT_COMMIT, 32'h2, '1, "the block-0 commit and the target commit");
    link_stop();
  endtask

  // ===========================================================================
  // dup_sync
  // ===========================================================================

  // Both butterfly rows on polarization X, one symbol apart: both outputs
  // carry the X sync word, the pilot unit reports a duplicate, and the
  // re-initialization puts row 1 on the orthogonal complement of row 0
  task automatic test_dup_sync();
    int unsigned centre = (T - 1) / 2;
    logic [31:0] data;
    logic [31:0] count;
    link_t       link;

    start_test();
    quiet_slice(0);
    for (int i = 0; i < COEF_WORDS; i++) begin
      logic [31:0] word = 32'h0;
      int unsigned row_col = i / T;
      int unsigned tap = i % T;
      if (row_col == 0 && tap == centre) word = 32'h400;
      if (row_col == 2 && tap == centre + 2) word = 32'h400;
      wr(REG_COEF_STAGE + 12'(4 * i), word);
    end
    wr(REG_COEF_CMD, 32'h1);
    wait_clocks(6);
    expect_reg(REG_STATUS, 32'h1 << STATUS_EPOCH_SHIFT, 32'h0000_0F00, "rows on X loaded");

    link = link_default();
    link_start(link);
    do begin
      wait_blocks(16);
      @(posedge clk);
      rd(REG_CNT_REINIT, count);
    end while (count == 0 && u_src.blocks_sent < 8 * FRAME_BLOCKS);
    check(count == 1, "no re-initialization from the duplicate sync word");
    rd(REG_CNT_SING, count);
    check_eq("one singularity report", count, 1);
    expect_reg(REG_EVENT, (32'h1 << EV_SINGULAR) | (32'h1 << EV_REINIT),
               (32'h1 << EV_SINGULAR) | (32'h1 << EV_REINIT), "SINGULAR and REINIT flags");

    // Row 1 is now the identity row of Y
    wait_clocks(8);
    wr(REG_COEF_CMD, 32'h2);
    for (int i = 0; i < COEF_WORDS; i++) begin
      logic [31:0] word = 32'h0;
      int unsigned row_col = i / T;
      int unsigned tap = i % T;
      if (row_col == 0 && tap == centre) word = 32'h400;
      if (row_col == 3 && tap == T - 1 - centre) word = 32'h400;
      expect_reg(REG_COEF_SNAP + 12'(4 * i), word, '1, "row 1 re-initialized");
    end
    expect_reg(REG_COEF_CMD, 32'h2 << 8, 32'h0000_0F00, "snapshot epoch after the load and re-initialization");

    // Then the pilots lock as usual, with no further report
    wait_pilot(PILOT_RESOLVED, PILOT_RESOLVED, 12, "lock after the re-initialization", data);
    link_count_clean(2, "after the re-initialization");
    expect_reg(REG_CNT_SING, 32'h1, '1, "no further singularity");
    link_stop();
  endtask

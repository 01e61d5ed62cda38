// =============================================================================
// wsc_tb_tests_cover.svh: directed sequencer, load, rotation and SNR cases
// =============================================================================

  // ===========================================================================
  // Model registers held in every clock
  // ===========================================================================

  // The scoreboard steps the model at the falling edge of clock c, so two
  // time units after the next rising edge the model holds the registers of
  // clock c + 1, which is then the value of cycle
  typedef struct {
    longint unsigned clock;
    logic [31:0]     status;
    logic [31:0]     loads;
    logic [31:0]     reinits;
    logic [31:0]     moves;
    logic [31:0]     cancels;
    logic [31:0]     events;
  } held_t;

  bit    held_on = 1'b0;
  held_t held[$];

  always @(posedge clk) begin
    #2;
    if (held_on) begin
      held.push_back('{clock: cycle,
                       status: wsc_dpi_reg(u_sb.model, int'(REG_STATUS)),
                       loads: wsc_dpi_reg(u_sb.model, int'(REG_CNT_LOAD)),
                       reinits: wsc_dpi_reg(u_sb.model, int'(REG_CNT_REINIT)),
                       moves: wsc_dpi_reg(u_sb.model, int'(REG_CNT_SEQ)),
                       cancels: wsc_dpi_reg(u_sb.model, int'(REG_CNT_CANCEL)),
                       events: wsc_dpi_reg(u_sb.model, int'(REG_EVENT))});
    end
  end

  task automatic held_start();
    @(posedge clk);
    held.delete();
    held_on = 1'b1;
  endtask

  task automatic held_stop();
    @(posedge clk);
    #3 held_on = 1'b0;
  endtask

  function automatic seq_state_e held_state(input int i);
    return seq_state_e'(held[i].status[15:12]);
  endfunction

  function automatic bit held_los(input int i);
    return held[i].status[1];
  endfunction

  function automatic bit held_load_pending(input int i);
    return held[i].status[3];
  endfunction

  function automatic string held_line(input int i);
    return $sformatf("clock %0d: state %s LOS %0b load pending %0b epoch %0d loads %0d moves %0d",
                     held[i].clock, held_state(i).name(), held_los(i), held_load_pending(i),
                     held[i].status[11:8], held[i].loads, held[i].moves);
  endfunction

  // First recorded clock from 'from' on that holds the state, or -1
  function automatic int held_find_state(input seq_state_e state, input int from = 0);
    for (int i = from; i < held.size(); i++) begin
      if (held_state(i) == state) return i;
    end
    return -1;
  endfunction

  // Index of every clock whose operation raised the counter: the counter
  // is held raised from the next clock
  function automatic void held_rises(input int which, ref int rises[$]);
    rises.delete();
    for (int i = 1; i < held.size(); i++) begin
      logic [31:0] current = (which == 0) ? held[i].loads : (which == 1) ? held[i].reinits :
          held[i].cancels;
      logic [31:0] previous = (which == 0) ? held[i-1].loads :
          (which == 1) ? held[i-1].reinits : held[i-1].cancels;
      if (current != previous) rises.push_back(i - 1);
    end
  endfunction

  task automatic expect_state(input seq_state_e state, input string what);
    expect_reg(REG_STATUS, seq_field(state), STATUS_SEQ_MASK, what);
  endtask

  task automatic stage_centre(input logic [31:0] x_word, input logic [31:0] y_word);
    for (int i = 0; i < COEF_WORDS; i++) begin
      logic [31:0] word = 32'h0;
      if (i == (T - 1) / 2) word = x_word;
      if (i == 3 * T + (T - 1) / 2) word = y_word;
      wr(REG_COEF_STAGE + 12'(4 * i), word);
    end
  endtask

  // Commit at the next frame boundary with blocks flowing, then idle
  task automatic commit_applied(input string what);
    logic [31:0] data;
    commit_next();
    source_gap(GAP_NONE);
    do begin
      wait_blocks(4);
      @(posedge clk);
      rd(REG_COMMIT, data);
    end while (data[0] && u_src.blocks_sent < 4 * FRAME_BLOCKS + 1000);
    check(!data[0], {what, ": commit still pending"});
  endtask

  // ===========================================================================
  // load_at_ack
  // ===========================================================================

  // A software load left pending through a soft reset is applied in the
  // first clock after it, which is the clock in which the sequencer leaves
  // SEQ_IDLE for SEQ_INIT with INIT_STAGED and requests a load of its own.
  // The request in the clock of the acknowledge stays pending once, so a
  // second load follows in the next clock, and SEQ_INIT moves on with it.
  task automatic test_load_at_ack();
    logic [31:0] words[];
    logic [31:0] data;
    int          rises[$];
    int          first;

    start_test();
    wr(REG_CTRL, 32'hF);
    stage_centre(32'h0000_0300, 32'h0000_0300);
    wr(REG_COEF_CMD, 32'h1);
    wait_clocks(8);
    expect_reg(REG_STATUS, 32'h0000_0008, 32'h0000_F008,
               "load pending and SEQ_IDLE in soft reset");
    expect_reg(REG_CNT_LOAD, 32'h0, '1, "no load applied in soft reset");

    held_start();
    wr(REG_CTRL, 32'hE);
    wait_clocks(24);
    held_stop();

    held_rises(0, rises);
    check(rises.size() == 2, $sformatf("%0d loads applied after the soft reset, expected 2",
                                       rises.size()));
    if (rises.size() == 2) begin
      first = rises[0];
      note({"first load: ", held_line(first)});
      note({"second load: ", held_line(rises[1])});
      check(rises[1] == first + 1, "the two loads are not applied in consecutive clocks");
      check(first > 0 && held_state(first - 1) == SEQ_IDLE,
            "the software load is not applied in the first clock after the soft reset");
      check(held_state(first) == SEQ_IDLE && held_state(first + 1) == SEQ_INIT,
            "the sequencer did not move to SEQ_INIT in the clock of the first load");
      check(held_load_pending(first) && held_load_pending(first + 1),
            "a load not pending in the clock it was applied");
      check(first + 2 < held.size() && !held_load_pending(first + 2),
            "a load still pending after the second acknowledge");
      check(first + 2 < held.size() && held_state(first + 2) == SEQ_CMA,
            "SEQ_INIT did not move on with the second load");
    end

    expect_reg(REG_CNT_LOAD, 32'h2, '1, "two loads counted");
    expect_reg(REG_STATUS, 32'h2 << STATUS_EPOCH_SHIFT, 32'h0000_0F08,
               "epoch 2 and no load pending");
    expect_state(SEQ_CMA, "SEQ_CMA after SEQ_INIT");
    snapshot_set(words);
    foreach (words[i]) begin
      logic [31:0] want = (i == (T - 1) / 2 || i == 3 * T + (T - 1) / 2) ? 32'h0000_0300 : 32'h0;
      check(words[i] == want, $sformatf("snapshot word %0d 0x%08h, staged 0x%08h", i, words[i],
                                        want));
    end
    rd(REG_CNT_SEQ, data);
    note($sformatf("%0d sequencer moves", data));
    send_blocks(2 * FRAME_BLOCKS);
  endtask

  // ===========================================================================
  // init_los
  // ===========================================================================

  // LOS held in SEQ_INIT. With GAP_LIMIT.CLOCKS of 1 and a DEBOUNCE of 1,
  // the first step of the loss-of-signal detector after a soft reset
  // counts an idle clock, raises fast loss and declares LOS, so LOS is held
  // from the clock in which the sequencer holds SEQ_INIT. The staged load
  // is still applied under LOS, the state stays SEQ_INIT for the whole
  // loss, and rule 6 moves on at the end of the first clock without LOS.
  // Adaptation is off, so the snapshot shows the staged set.
  task automatic test_init_los();
    logic [31:0] words[];
    int          rises[$];
    int          init;
    int          clear_at;

    start_test();
    wr(REG_GAP_LIMIT, 32'h1);
    wr(REG_LOS_TIME, 32'h0010_0001);
    commit_applied("GAP_LIMIT and LOS_TIME");
    expect_reg(REG_GAP_LIMIT + 12'h100, 32'h1, '1, "active GAP_LIMIT");
    expect_reg(REG_LOS_TIME + 12'h100, 32'h0010_0001, '1, "active LOS_TIME");
    source_gap(GAP_IDLE);
    wait_clocks(L + 8);

    wr(REG_CTRL, 32'hD);
    stage_centre(32'h0000_02C0, 32'h0000_0340);
    wait_clocks(8);
    expect_reg(REG_STATUS, 32'h0, 32'h0000_F003, "SEQ_IDLE without LOS in soft reset");

    held_start();
    wr(REG_CTRL, 32'hC);
    wait_clocks(300);
    expect_reg(REG_STATUS, seq_field(SEQ_INIT) | 32'h3 | (32'h1 << STATUS_EPOCH_SHIFT),
               STATUS_SEQ_MASK | 32'h0000_0F0B, "SEQ_INIT frozen under LOS after its load");

    // Good blocks end LOS after RESUME of them
    source_gap(GAP_NONE);
    wait_blocks(40);
    held_stop();

    init = held_find_state(SEQ_INIT);
    check(init >= 0, "SEQ_INIT never held");
    if (init >= 0) begin
      note({"SEQ_INIT entered: ", held_line(init)});
      check(held_los(init), "LOS not held in the first clock of SEQ_INIT");
      held_rises(0, rises);
      check(rises.size() == 1, $sformatf("%0d loads applied, expected 1", rises.size()));
      if (rises.size() == 1) begin
        note({"load applied: ", held_line(rises[0])});
        check(held_state(rises[0]) == SEQ_INIT && held_los(rises[0]),
              "the staged load was not applied in SEQ_INIT under LOS");
      end
      clear_at = -1;
      for (int i = init; i < held.size() && clear_at < 0; i++) begin
        if (!held_los(i)) clear_at = i;
        else check(held_state(i) == SEQ_INIT, {"state moved under LOS: ", held_line(i)});
      end
      check(clear_at > init + 300, "LOS ended before the good blocks");
      if (clear_at > 0 && clear_at + 1 < held.size()) begin
        note({"first clock without LOS: ", held_line(clear_at)});
        check(held_state(clear_at) == SEQ_INIT,
              "SEQ_INIT left before the first clock without LOS");
        check(held_state(clear_at + 1) == SEQ_CMA,
              "SEQ_INIT did not move on at the end of the first clock without LOS");
        check(held[clear_at + 1].moves == held[clear_at].moves + 1,
              "the move out of SEQ_INIT is not one SEQ event");
      end
    end

    expect_reg(REG_STATUS, seq_field(SEQ_CMA) | (32'h1 << STATUS_EPOCH_SHIFT),
               STATUS_SEQ_MASK | 32'h0000_0F0B, "SEQ_CMA with no LOS after the loss");
    snapshot_set(words);
    foreach (words[i]) begin
      logic [31:0] want = (i == (T - 1) / 2) ? 32'h0000_02C0 :
          (i == 3 * T + (T - 1) / 2) ? 32'h0000_0340 : 32'h0;
      check(words[i] == want, $sformatf("snapshot word %0d 0x%08h, staged 0x%08h", i, words[i],
                                        want));
    end
  endtask

  // ===========================================================================
  // rotate_stale
  // ===========================================================================

  // The search of op_collide requests a rotation at a fixed offset from its
  // start. A load applied one clock before the request, in the clock in
  // which the search decides, moves the accumulators' epoch, so the request
  // carries an old epoch: it is dropped and counted as a CANCEL, the
  // rotation is never applied, and FLS_CMD reads ROTATED and CANCELLED.
  // Then a load inside the six picking clocks restarts the search, which
  // ends K pairs after the restart and rotates.
  task automatic test_rotate_stale();
    logic [31:0]     data;
    logic            err;
    longint unsigned start_clock;
    longint unsigned done_offset;
    longint unsigned load_clock;
    longint unsigned done_clock;
    longint unsigned applied_clock;
    longint unsigned request_clock;
    logic [31:0]     epoch_before;
    logic [31:0]     cancels;
    logic [31:0]     rotations;
    link_t           link;

    start_test();
    wr(REG_CTRL, 32'h4);
    wr(REG_ACQ_CMA, 32'hFFFF_0000);
    wr(REG_FREQ, 32'h0000_4640);
    wr(REG_FLS, 32'h0000_0040);
    wr(REG_FORMAT, 32'h1);
    commit_next();
    link        = link_default();
    link.format = 1;
    link.jones  = 2;
    link.snr_db = 30.0;
    link_start(link);
    wait_blocks(64);
    wr(REG_EVENT_MASK, 32'h1 << EV_FLS_DONE);

    // Offset of the request from the start, with the rotation applied
    start_clock = cycle + 4;
    wait_until_clock(start_clock - 1);
    apb.transfer_now(1'b1, REG_FLS_CMD, 32'h1, 4'hF, data, err);
    @(negedge clk);
    for (int i = 0; i < 4 * FRAME_BLOCKS && irq !== 1'b1; i++) @(negedge clk);
    check(irq === 1'b1, "no FLS_DONE within four frames");
    done_offset = cycle - 1 - start_clock;
    wait_clocks(T + 8);
    rd(REG_FLS_CMD, data);
    check(data[24] == 1'b1 && data[25] == 1'b0, $sformatf(
          "first search: FLS_CMD 0x%08h, expected a rotation that was applied", data));
    expect_reg(REG_CNT_ROTATE, 32'h1, '1, "first rotation applied");

    // Back to the identity set
    wr(REG_COEF_CMD, 32'h1);
    wait_clocks(8);
    wr(REG_EVENT, 32'hFFFF_FFFF);
    rd(REG_STATUS, epoch_before);
    rd(REG_CNT_CANCEL, cancels);

    // The load in the clock of the decision, one before the request
    held_start();
    start_clock = cycle + 4;
    wait_until_clock(start_clock - 1);
    apb.transfer_now(1'b1, REG_FLS_CMD, 32'h1, 4'hF, data, err);
    load_clock = start_clock + done_offset - 1;
    wait_until_clock(load_clock - 2);
    apb.transfer_now(1'b1, REG_COEF_CMD, 32'h1, 4'hF, data, err);
    wait_clocks(T + 8);
    held_stop();
    applied_clock = 0;
    request_clock = 0;
    for (int i = 1; i < held.size(); i++) begin
      if (held[i].loads != held[i-1].loads && applied_clock == 0) applied_clock = held[i].clock - 1;
      if (held[i].events[EV_FLS_DONE] && request_clock == 0) request_clock = held[i].clock - 1;
    end
    note($sformatf("load applied in clock %0d, rotation requested in clock %0d", applied_clock,
                   request_clock));
    check(applied_clock == load_clock, "the load was not applied in the planned clock");
    check(request_clock == applied_clock + 1,
          "the load was not applied in the clock before the rotation request");
    rd(REG_FLS_CMD, data);
    note($sformatf("FLS_CMD 0x%08h after the search that met the load", data));
    check(data[24] == 1'b1, "the search requested no rotation, so no old epoch was driven");
    check(data[25] == 1'b1, "FLS_CMD.CANCELLED clear for a request of an old epoch");
    expect_reg(REG_CNT_CANCEL, cancels + 1, '1, "request of an old epoch counted as a CANCEL");
    expect_reg(REG_EVENT, 32'h1 << EV_CANCEL, 32'h1 << EV_CANCEL, "CANCEL flag");
    expect_reg(REG_CNT_ROTATE, 32'h1, '1, "no rotation of an old epoch applied");
    expect_reg(REG_STATUS, 32'((epoch_before[11:8] + 1) % 16) << STATUS_EPOCH_SHIFT,
               32'h0020_0F00, "epoch moved by the load alone, no rotation pending");

    // A load inside the picking clocks restarts the search
    wait_clocks(8);
    wr(REG_EVENT, 32'hFFFF_FFFF);
    rd(REG_CNT_ROTATE, rotations);
    start_clock = cycle + 4;
    wait_until_clock(start_clock - 1);
    apb.transfer_now(1'b1, REG_FLS_CMD, 32'h1, 4'hF, data, err);
    load_clock = start_clock + done_offset - 4;
    wait_until_clock(load_clock - 2);
    apb.transfer_now(1'b1, REG_COEF_CMD, 32'h1, 4'hF, data, err);
    @(negedge clk);
    done_clock = 0;
    for (int i = 0; i < 4 * FRAME_BLOCKS && done_clock == 0; i++) begin
      if (irq === 1'b1) done_clock = cycle;
      @(negedge clk);
    end
    note($sformatf("search with a load in its picking clocks: FLS_DONE in clock %0d, %0d after the load, %0d for an undisturbed search",
                   done_clock, done_clock - load_clock, done_offset));
    check(done_clock != 0, "the restarted search never ended");
    check(done_clock > start_clock + done_offset + 1,
          "the search ended as if the load had not met its picking clocks");
    check(done_clock >= load_clock + 64, "the restarted search ended before 64 new pairs");
    wait_clocks(T + 8);
    rd(REG_FLS_CMD, data);
    check(data[24] == 1'b1 && data[25] == 1'b0,
          $sformatf("restarted search: FLS_CMD 0x%08h, expected an applied rotation", data));
    expect_reg(REG_CNT_ROTATE, rotations + 1, '1, "the restarted search rotated once");
    link_stop();
  endtask

  // ===========================================================================
  // seq_reinit
  // ===========================================================================

  // Re-initializations applied in SEQ_HUNT and in SEQ_SEARCH. A staged set
  // with both rows on polarization X is declared singular about 100 clocks
  // after its load. From SEQ_HUNT rule 3 moves to SEQ_SEARCH with one SEQ
  // event and a new search. In SEQ_SEARCH the state is kept, with no SEQ
  // event, and the search starts again, so it ends K pairs after the
  // re-initialization. Random input, so the pilots never lock.
  task automatic wait_reinit(input logic [31:0] count, input string what);
    logic [31:0] data;
    int          polls = 0;
    do begin
      wait_clocks(16);
      rd(REG_CNT_REINIT, data);
      polls++;
    end while (data < count && polls < 200);
    check(data >= count, $sformatf("%s: %0d re-initializations, expected %0d", what, data,
                                   count));
  endtask

  task automatic test_seq_reinit();
    logic [31:0]     data;
    int              rises[$];
    int              at;
    longint unsigned reinit_clock;
    longint unsigned done_clock;

    start_test();
    wr(REG_ACQ_CMA, 32'h0);
    wr(REG_ACQ_DPC, 32'h0);
    wr(REG_FLS, 32'hFFFF_0010);
    commit_applied("acquisition durations and FLS");
    wr(REG_CTRL, 32'hF);
    stage_centre(32'h0000_02D4, 32'h0);
    wr(REG_COEF_STAGE + 12'(4 * (2 * T + (T - 1) / 2)), 32'h0000_02D4);

    // Singular start, declared in SEQ_HUNT
    held_start();
    wr(REG_CTRL, 32'hE);
    wait_reinit(1, "singular start");
    wait_clocks(200);
    held_stop();
    held_rises(1, rises);
    check(rises.size() == 1, $sformatf("%0d re-initializations, expected 1", rises.size()));
    if (rises.size() == 1) begin
      at = rises[0];
      note({"re-initialization applied: ", held_line(at)});
      check(held_state(at) == SEQ_HUNT, "the first re-initialization did not fall in SEQ_HUNT");
      check(at + 1 < held.size() && held_state(at + 1) == SEQ_SEARCH,
            "a re-initialization in SEQ_HUNT did not move to SEQ_SEARCH");
      check(at + 1 < held.size() && held[at+1].moves == held[at].moves + 1,
            "the move from SEQ_HUNT to SEQ_SEARCH is not one SEQ event");
      check(held_find_state(SEQ_SETTLE, at + 1) > 0,
            "no completed search after the re-initialization in SEQ_HUNT");
    end

    // A longer search, and the singular set loaded again in it
    wr(REG_FLS, 32'hFFFF_0800);
    commit_applied("FLS.PAIRS of 2048");
    source_gap(GAP_NONE);
    wait_seq(SEQ_HUNT, 8 * FRAME_BLOCKS, "hunt before the second load");
    wr(REG_COEF_CMD, 32'h1);
    wait_reinit(2, "singular set loaded in SEQ_HUNT");
    expect_state(SEQ_SEARCH, "SEQ_SEARCH after the second re-initialization");
    wait_clocks(200);
    held_start();
    wr(REG_COEF_CMD, 32'h1);
    wait_reinit(3, "singular set loaded in SEQ_SEARCH");
    wait_clocks(4);
    held_stop();
    held_rises(1, rises);
    check(rises.size() == 1, $sformatf("%0d re-initializations, expected 1", rises.size()));
    reinit_clock = 0;
    if (rises.size() == 1) begin
      at = rises[0];
      reinit_clock = held[at].clock;
      note({"re-initialization applied: ", held_line(at)});
      check(held_state(at) == SEQ_SEARCH,
            "the third re-initialization did not fall in SEQ_SEARCH");
      check(at + 1 < held.size() && held_state(at + 1) == SEQ_SEARCH,
            "a re-initialization in SEQ_SEARCH left the state");
      check(at + 1 < held.size() && held[at+1].moves == held[at].moves,
            "a re-initialization in SEQ_SEARCH counted a SEQ event");
    end
    wr(REG_EVENT, 32'h1 << EV_FLS_DONE);
    wr(REG_EVENT_MASK, 32'h1 << EV_FLS_DONE);
    done_clock = 0;
    @(negedge clk);
    for (int i = 0; i < 4000 && done_clock == 0; i++) begin
      if (irq === 1'b1) done_clock = cycle;
      @(negedge clk);
    end
    note($sformatf("search done in clock %0d, %0d clocks after the re-initialization",
                   done_clock, done_clock - reinit_clock));
    check(done_clock != 0, "the search restarted by the re-initialization never ended");
    check(done_clock >= reinit_clock + 2048,
          "the search ended less than K pairs after the re-initialization");
    wait_clocks(4);
    rd(REG_STATUS, data);
    check(data[15:12] == 4'(SEQ_SETTLE) || data[15:12] == 4'(SEQ_HUNT),
          $sformatf("state %0d after the restarted search", data[15:12]));
    drain();
  endtask

  // ===========================================================================
  // hunt_restart
  // ===========================================================================

  // Hunts of 8 blocks with RETRIES of 1 on random input: the first hunt
  // searches again, the second restarts acquisition through SEQ_RESTART
  // with an identity load, although a staged set was loaded, and H starts
  // from zero after it, so the next round does the same.
  task automatic test_hunt_restart();
    logic [31:0]  words[];
    seq_state_e   expected[$];
    seq_state_e   seen[$];
    int           hunt_from;
    int           hunt_count;
    int           rises[$];

    start_test();
    wr(REG_CTRL, 32'h4);
    wr(REG_ACQ_CMA, 32'h0);
    wr(REG_ACQ_DPC, 32'h0);
    wr(REG_ACQ_HUNT, 32'h0041_0008);
    wr(REG_FLS, 32'hFFFF_0010);
    stage_centre(32'h0000_0300, 32'h0000_0300);
    wr(REG_COEF_CMD, 32'h1);
    wait_clocks(4);
    snapshot_set(words);
    check(words[(T - 1) / 2] == 32'h0000_0300, "staged set not loaded");
    commit_applied("acquisition durations and FLS");
    source_gap(GAP_NONE);

    held_start();
    wait_blocks(600);
    held_stop();

    // States in order of entry, and the length of every hunt seen whole
    hunt_count = 0;
    hunt_from = -1;
    for (int i = 0; i < held.size(); i++) begin
      if (i == 0 || held_state(i) != held_state(i - 1)) begin
        if (seen.size() > 0 && seen[$] == SEQ_HUNT && hunt_from >= 0) begin
          check(i - hunt_from == 8, $sformatf("a hunt of %0d clocks with a block in every clock",
                                              i - hunt_from));
          hunt_count++;
        end
        seen.push_back(held_state(i));
        if (held_state(i) == SEQ_HUNT) hunt_from = i;
      end
    end
    while (seen.size() > 0 && seen[0] != SEQ_RESTART) void'(seen.pop_front());
    expected = '{SEQ_RESTART, SEQ_CMA_QAM, SEQ_DPC, SEQ_SEARCH, SEQ_SETTLE, SEQ_HUNT, SEQ_SEARCH,
                 SEQ_SETTLE, SEQ_HUNT, SEQ_RESTART};
    check(hunt_count >= 4, $sformatf("%0d hunts in 600 blocks", hunt_count));
    check(seen.size() >= expected.size(), $sformatf("%0d states after the first SEQ_RESTART",
                                                     seen.size()));
    for (int i = 0; i < expected.size() && i < seen.size(); i++) begin
      check(seen[i] == expected[i], $sformatf("state %0d of a round is %s, expected %s", i,
                                              seen[i].name(), expected[i].name()));
    end

    // Every SEQ_RESTART applies one load, of the identity
    held_rises(0, rises);
    foreach (rises[i]) begin
      check(held_state(rises[i]) == SEQ_RESTART,
            {"a load applied outside SEQ_RESTART: ", held_line(rises[i])});
    end
    check(rises.size() >= 2, $sformatf("%0d loads in 600 blocks", rises.size()));
    snapshot_set(words);
    foreach (words[i]) begin
      check(words[i] == identity_word(T, i), $sformatf(
            "snapshot word %0d 0x%08h after SEQ_RESTART, identity 0x%08h", i, words[i],
            identity_word(T, i)));
    end
    drain();
  endtask

  // ===========================================================================
  // snr_zero
  // ===========================================================================

  // A quarter-scale set (256 at the centre taps of both rows) turns a
  // constant input of 91 on every sample into X = (91, 91), which the
  // carrier recovery keeps at the phase of its test phase 16, so Z lies
  // exactly on the QPSK levels of plus and minus 91 and the SNR window has
  // an error power of zero, which reads 255. With a window of one block any
  // non-zero error reads below 255, because 8*91^2 over 1 is 48.2 dB, so an
  // input of 94 must read less.
  task automatic snr_window(input int value, output logic [31:0] data);
    @(negedge clk);
    u_src.constant_sample = value;
    source_gap(GAP_NONE);
    wait_blocks(64);
    source_gap(GAP_IDLE);
    wait_clocks(L + 16);
    rd(REG_SNR, data);
  endtask

  task automatic test_snr_zero();
    logic [31:0] data;

    start_test();
    wr(REG_CTRL, 32'h0);
    wr(REG_ACQ_CMA, 32'hFFFF_0000);
    wr(REG_FREQ, 32'h0000_4640);
    wr(REG_FORMAT, 32'h0);
    wr(REG_MON, 32'h0);
    commit_applied("QPSK and an SNR window of one block");
    expect_reg(REG_MON + 12'h100, 32'h0, '1, "active MON");
    expect_reg(REG_AGC_GAIN, 32'h0100_0100, '1, "unity AGC gains with the AGC off");
    stage_centre(32'h0000_0100, 32'h0000_0100);
    wr(REG_COEF_CMD, 32'h1);
    wait_clocks(4);
    expect_reg(REG_CNT_LOAD, 32'h1, '1, "quarter-scale set loaded");

    snr_window(91, data);
    note($sformatf("constant input 91: SNR 0x%08h", data));
    check(data[31] == 1'b1, "SNR not valid after the window");
    check(data[7:0] == 8'd255 && data[15:8] == 8'd255,
          $sformatf("SNR %0d and %0d for Z on the levels, expected 255 for a zero error",
                    data[7:0], data[15:8]));
    snr_window(94, data);
    note($sformatf("constant input 94: SNR 0x%08h", data));
    check(data[31] == 1'b1, "SNR not valid after the second window");
    check(data[7:0] < 8'd255 && data[15:8] < 8'd255,
          $sformatf("SNR %0d and %0d off the levels, expected below 255", data[7:0], data[15:8]));
    u_src.constant_sample = 0;
  endtask

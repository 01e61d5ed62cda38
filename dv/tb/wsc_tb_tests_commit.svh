// =============================================================================
// wsc_tb_tests_commit.svh: shadow commit tests at boundaries and gaps
// =============================================================================

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // A write whose access phase is the clock of a frame boundary at least
  // margin clocks ahead; the input must carry a block in every clock
  task automatic write_at_boundary(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] value,
                                   input int unsigned margin, output longint unsigned boundary);
    logic [31:0] data;
    logic        err;
    boundary = boundary_clock(margin);
    wait_until_clock(boundary - 1);
    apb.transfer_now(1'b1, addr, value, 4'hF, data, err);
    check(err === 1'b0, $sformatf("write 0x%03h in the boundary clock refused", addr));
  endtask

  task automatic read_at(input longint unsigned clock, input logic [APB_ADDR_W-1:0] addr,
                         output logic [31:0] data);
    logic err;
    wait_until_clock(clock - 1);
    apb.transfer_now(1'b0, addr, '0, '0, data, err);
    check(err === 1'b0, $sformatf("read 0x%03h refused", addr));
  endtask

  // Keeps the next few clocks free of boundaries, so that a write lands
  // before the boundary it is meant for
  task automatic avoid_boundary(input int unsigned clocks);
    if (u_blocks.blocks_to_boundary() < clocks) begin
      wait_blocks(u_blocks.blocks_to_boundary() + 2);
      @(posedge clk);
    end
  endtask

  // Returns two clocks after the boundary block of the given frame
  task automatic wait_frame(input logic [15:0] frame);
    while (!(u_blocks.boundaries > 0 && u_blocks.last_boundary_frame == frame)) @(posedge clk);
    wait_clocks(2);
  endtask

  task automatic wait_past(input longint unsigned clock);
    if (cycle <= clock) wait_until_clock(clock + 1);
  endtask

  task automatic expect_active_format(input int unsigned format, input string what);
    expect_reg(REG_FORMAT + ACTIVE_OFFSET, 32'(format), '1, what);
    expect_reg(REG_STATUS, 32'(format) << STATUS_FORMAT_SHIFT, 32'h0003_0000, what);
  endtask

  task automatic expect_commits(input longint unsigned count, input string what);
    check_eq({"predicted commits ", what}, u_blocks.commits, count);
    expect_reg(REG_CNT_COMMIT, 32'(count), '1, {"CNT_COMMIT ", what});
  endtask

  // ===========================================================================
  // commit_boundary
  // ===========================================================================

  task automatic test_commit_boundary();
    logic            [31:0] data;
    longint unsigned        boundary;
    longint unsigned        commits = 0;
    longint unsigned        counter_base;
    logic            [15:0] frame;
    int unsigned            formats      [3] = '{2, 0, 1};

    start_test();
    wr(REG_EVENT_MASK, 32'h1 << EV_COMMIT);
    u_src.amplitude = 40;
    source_gap(GAP_NONE);
    wait_blocks(10);

    // Next boundary: the copy happens at the end of the boundary clock
    avoid_boundary(16);
    wr(REG_FORMAT, 32'h0);
    wr(REG_LLR_SCALE, 32'h0000_1830);
    expect_active_format(FMT_QAM16, "before the first commit");
    commit_next();
    boundary = boundary_clock(0);
    expect_reg(REG_STATUS, 32'h4, 32'h4, "COMMIT_PEND before the boundary");
    expect_reg(REG_COMMIT, 32'h1, 32'h5, "COMMIT.REQUEST before the boundary");
    read_at(boundary, REG_FORMAT + ACTIVE_OFFSET, data);
    check_eq("active FORMAT read in the boundary clock", data, 32'h1);
    read_at(boundary + 2, REG_FORMAT + ACTIVE_OFFSET, data);
    check_eq("active FORMAT read after the boundary clock", data, 32'h0);
    commits++;
    expect_reg(REG_LLR_SCALE + ACTIVE_OFFSET, 32'h1830, '1, "active LLR_SCALE");
    expect_reg(REG_STATUS, 32'h0, 32'h4, "COMMIT_PEND after the boundary");
    expect_reg(REG_EVENT, 32'h1 << EV_COMMIT, 32'h1 << EV_COMMIT, "EVENT.COMMIT");
    expect_commits(commits, "after the first commit");
    check(irq === 1'b1, "irq_o low with the COMMIT flag enabled");

    // Every format end to end
    foreach (formats[i]) begin
      wr(REG_FORMAT, 32'(formats[i]));
      commit_next();
      wait_blocks(FRAME_BLOCKS + 2);
      commits++;
      expect_active_format(formats[i], "after a format change");
    end
    expect_commits(commits, "after the format changes");

    // Target frame two boundaries ahead
    rd(REG_FRAME, data);
    frame = data[15:0];
    wr(REG_FORMAT, 32'h2);
    wr(REG_COMMIT, {frame + 16'd2, 16'h0003});
    wait_frame(frame + 16'd1);
    expect_reg(REG_COMMIT, 32'h1, 32'h1, "commit pending one boundary before its target");
    expect_active_format(FMT_QAM16, "one boundary before the target");

    // Shadow write while the commit is pending: the boundary takes the latest
    wr(REG_FORMAT, 32'h0);
    wait_frame(frame + 16'd2);
    commits++;
    expect_active_format(FMT_QPSK, "at the target frame, shadow written while pending");
    check_eq("frame of the targeted commit", u_blocks.last_commit_frame, frame + 16'd2);

    // Target already passed: the next boundary
    rd(REG_FRAME, data);
    frame = data[15:0];
    wr(REG_FORMAT, 32'h1);
    wr(REG_COMMIT, {frame - 16'd5, 16'h0003});
    wait_blocks(FRAME_BLOCKS + 2);
    commits++;
    expect_active_format(FMT_QAM16, "target five frames back");
    rd(REG_FRAME, data);
    frame = data[15:0];
    wr(REG_FORMAT, 32'h2);
    wr(REG_COMMIT, {frame - 16'h7FFE, 16'h0003});
    wait_blocks(FRAME_BLOCKS + 2);
    commits++;
    expect_active_format(FMT_QAM64, "target 2^15 - 1 frames back");

    // Target half the frame space ahead waits
    rd(REG_FRAME, data);
    frame = data[15:0];
    wr(REG_FORMAT, 32'h0);
    wr(REG_COMMIT, {frame + 16'h7FFF, 16'h0003});
    wait_blocks(2 * FRAME_BLOCKS + 2);
    expect_active_format(FMT_QAM64, "target 2^15 - 1 frames ahead");
    expect_reg(REG_COMMIT, 32'h1, 32'h1, "far target still pending");

    // A new request replaces the pending one
    wr(REG_COMMIT, 32'h0000_0001);
    wait_blocks(FRAME_BLOCKS + 2);
    commits++;
    expect_active_format(FMT_QPSK, "replaced request at the next boundary");
    wait_blocks(FRAME_BLOCKS);
    expect_commits(commits, "one commit from two requests");
    expect_reg(REG_STATUS, 32'h0, 32'h4, "nothing pending after the replaced request");

    // Cancel, with REQUEST in the same write, and alone
    avoid_boundary(16);
    wr(REG_FORMAT, 32'h1);
    commit_next();
    wr(REG_COMMIT, 32'h0000_0005);
    expect_reg(REG_COMMIT, 32'h0, 32'h5, "cancelled with REQUEST set");
    wait_blocks(FRAME_BLOCKS + 2);
    avoid_boundary(16);
    commit_next();
    wr(REG_COMMIT, 32'h0000_0004);
    wait_blocks(FRAME_BLOCKS + 2);
    expect_active_format(FMT_QPSK, "after two cancels");
    expect_commits(commits, "after two cancels");

    // Shadow write in the commit clock: the commit copies the old shadow
    avoid_boundary(8);
    commit_next();
    write_at_boundary(REG_FORMAT, 32'h2, 4, boundary);
    commits++;
    wait_past(boundary + 1);
    expect_active_format(FMT_QAM16, "shadow written in the commit clock");
    expect_reg(REG_FORMAT, 32'h2, '1, "shadow keeps the write of the commit clock");
    commit_next();
    wait_blocks(FRAME_BLOCKS + 2);
    commits++;
    expect_active_format(FMT_QAM64, "the shadow of the commit clock at the next commit");

    // Request in the clock of a boundary with nothing pending: next boundary
    wr(REG_FORMAT, 32'h0);
    write_at_boundary(REG_COMMIT, 32'h1, 4, boundary);
    read_at(boundary + 2, REG_FORMAT + ACTIVE_OFFSET, data);
    check_eq("no commit at the boundary of the request", data, 32'h2);
    wait_blocks(FRAME_BLOCKS + 2);
    commits++;
    expect_active_format(FMT_QPSK, "request of a boundary clock at the next boundary");

    // Request in the clock of a boundary with one pending: both apply
    avoid_boundary(8);
    wr(REG_FORMAT, 32'h1);
    commit_next();
    write_at_boundary(REG_COMMIT, 32'h1, 4, boundary);
    commits++;
    wait_past(boundary + 1);
    expect_active_format(FMT_QAM16, "pending commit at the boundary of a new request");
    expect_reg(REG_COMMIT, 32'h1, 32'h1, "new request pending after the boundary");
    wr(REG_FORMAT, 32'h2);
    wait_blocks(FRAME_BLOCKS + 2);
    commits++;
    expect_active_format(FMT_QAM64, "new request at the following boundary");
    expect_commits(commits, "after requests in boundary clocks");

    // Cancel in the clock of a boundary: the commit still applies
    avoid_boundary(8);
    wr(REG_FORMAT, 32'h0);
    commit_next();
    write_at_boundary(REG_COMMIT, 32'h4, 4, boundary);
    commits++;
    wait_past(boundary + 1);
    expect_active_format(FMT_QPSK, "cancel in the boundary clock");
    expect_reg(REG_COMMIT, 32'h0, 32'h1, "nothing pending after a late cancel");

    // Counter and flag accesses in the clock of the commit event
    avoid_boundary(8);
    wr(REG_FORMAT, 32'h1);
    commit_next();
    write_at_boundary(REG_CNT_COMMIT, 32'hFFFF_FFFF, 4, boundary);
    commits++;
    counter_base = commits - 1;
    expect_reg(REG_CNT_COMMIT, 32'h1, '1, "counter written in the clock of its event");
    wr(REG_EVENT, 32'h1 << EV_COMMIT);
    expect_reg(REG_EVENT, 32'h0, 32'h1 << EV_COMMIT, "EVENT.COMMIT cleared");
    avoid_boundary(8);
    wr(REG_FORMAT, 32'h2);
    commit_next();
    write_at_boundary(REG_EVENT, 32'h1 << EV_COMMIT, 4, boundary);
    commits++;
    expect_reg(REG_EVENT, 32'h1 << EV_COMMIT, 32'h1 << EV_COMMIT,
               "flag cleared in the clock of its event");
    wr(REG_EVENT, 32'h1 << EV_COMMIT);
    avoid_boundary(8);
    wr(REG_FORMAT, 32'h1);
    commit_next();
    boundary = boundary_clock(4);
    read_at(boundary, REG_CNT_COMMIT, data);
    check_eq("CNT_COMMIT read in the clock of its event", data, 32'h2);
    read_at(boundary + 2, REG_CNT_COMMIT, data);
    check_eq("CNT_COMMIT read after its event", data, 32'h3);
    commits++;
    wr(REG_EVENT, 32'h1 << EV_COMMIT);
    avoid_boundary(8);
    wr(REG_FORMAT, 32'h0);
    commit_next();
    boundary = boundary_clock(4);
    read_at(boundary, REG_EVENT, data);
    check_eq("EVENT.COMMIT read in the clock of its event", data[EV_COMMIT], 0);
    read_at(boundary + 2, REG_EVENT, data);
    check_eq("EVENT.COMMIT read after its event", data[EV_COMMIT], 1);
    commits++;

    // Gain outside the stable range
    wr(REG_ADAPT, 32'h0000_0006);
    commit_next();
    wait_blocks(FRAME_BLOCKS + 2);
    commits++;
    expect_reg(REG_STATUS, 32'h10, 32'h10, "GAIN_RANGE at MU_CMA 6");
    expect_reg(REG_EVENT, 32'h1 << EV_GAIN_RANGE, 32'h1 << EV_GAIN_RANGE, "EVENT.GAIN_RANGE");
    wr(REG_ADAPT, 32'h0000_0009);
    commit_next();
    wait_blocks(FRAME_BLOCKS + 2);
    commits++;
    expect_reg(REG_STATUS, 32'h0, 32'h10, "GAIN_RANGE at MU_CMA 9");

    // The prediction of the block checker saw as many commits as the slice
    rd(REG_CNT_COMMIT, data);
    check_eq("CNT_COMMIT since its clear against predicted commits", data, commits - counter_base);
    check_eq("predicted commits", u_blocks.commits, commits);
  endtask

  // ===========================================================================
  // commit_gap
  // ===========================================================================

  task automatic test_commit_gap();
    logic            [31:0] data;
    longint unsigned        commits = 0;
    longint unsigned        resumed;
    int unsigned            gap;

    start_test();
    u_src.amplitude = 40;
    source_gap(GAP_NONE);
    wait_blocks(FRAME_BLOCKS / 2 + rng.range(0, FRAME_BLOCKS / 4));

    // Commit requested inside a gap longer than L
    wr(REG_FORMAT, 32'h0);
    source_gap(GAP_IDLE);
    wait_clocks(L + 4);
    commit_next();
    gap = rng.range(3 * L, 10 * L);
    wait_clocks(gap);
    expect_reg(REG_COMMIT, 32'h1, 32'h1, "commit pending in a long gap");
    expect_active_format(FMT_QAM16, "in a long gap");
    check_eq("no predicted commit in the gap", u_blocks.commits, commits);
    source_gap(GAP_NONE);
    resumed = cycle;
    wait_blocks(FRAME_BLOCKS + 2);
    commits++;
    expect_active_format(FMT_QPSK, "after the boundary that followed the gap");
    check(u_blocks.last_commit_clock > resumed, "commit applied before blocks resumed");
    expect_commits(commits, "after the long gap");

    // Commit requested just before a gap
    wait_blocks(rng.range(4, FRAME_BLOCKS - 8));
    wr(REG_FORMAT, 32'h2);
    commit_next();
    source_gap(GAP_IDLE);
    wait_clocks(rng.range(3 * L, 10 * L));
    expect_active_format(FMT_QPSK, "request before a long gap");
    source_gap(GAP_RANDOM);
    wait_blocks(FRAME_BLOCKS + 2);
    commits++;
    expect_active_format(FMT_QAM64, "after the boundary with random gaps");

    // Loss of signal from an idle input: the commit waits for blocks
    wr(REG_GAP_LIMIT, 32'(2 * L));
    wr(REG_LOS_TIME, 32'h0008_0020);
    commit_next();
    wait_blocks(FRAME_BLOCKS + 2);
    commits++;
    source_gap(GAP_IDLE);
    wait_clocks(2 * L + 32 + 12);
    expect_reg(REG_STATUS, 32'h3, 32'h3, "LOS after the idle input");
    wr(REG_FORMAT, 32'h1);
    commit_next();
    wait_clocks(rng.range(4 * L, 12 * L));
    expect_reg(REG_STATUS, 32'h7, 32'h7, "commit pending in LOS");
    expect_active_format(FMT_QAM64, "in LOS from an idle input");
    source_gap(GAP_NONE);
    resumed = cycle;
    wait_blocks(FRAME_BLOCKS + 2);
    commits++;
    expect_active_format(FMT_QAM16, "after LOS and the next boundary");
    expect_reg(REG_STATUS, 32'h0, 32'h7, "LOS ended and nothing pending");
    check(u_blocks.last_commit_clock > resumed, "commit applied before blocks resumed");

    // Loss of signal from low blocks: the boundaries still come
    @(negedge clk);
    u_src.amplitude = 0;
    wait_clocks(60);
    expect_reg(REG_STATUS, 32'h3, 32'h3, "LOS from low blocks");
    wr(REG_FORMAT, 32'h0);
    commit_next();
    wait_blocks(FRAME_BLOCKS + 2);
    commits++;
    expect_active_format(FMT_QPSK, "boundary of low blocks in LOS");
    expect_reg(REG_STATUS, 32'h3, 32'h3, "still LOS");
    @(negedge clk);
    u_src.amplitude = 40;
    wait_blocks(30);
    expect_reg(REG_STATUS, 32'h0, 32'h3, "LOS ended");
    expect_commits(commits, "at the end");
  endtask

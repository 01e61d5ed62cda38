// =============================================================================
// wsc_tb_tests_basic.svh: smoke, register, gap, reset, load and LOS tests
// =============================================================================

  // ===========================================================================
  // Register table
  // ===========================================================================

  typedef struct packed {
    logic [APB_ADDR_W-1:0] addr;
    logic [31:0]           mask;
    logic [31:0]           reset;
  } reg_info_t;

  localparam int unsigned NUM_RW = 29;
  localparam int unsigned FIRST_SHADOW = 2;

  function automatic reg_info_t rw_reg(input int unsigned index);
    case (index)
      0:       return '{REG_CTRL, 32'h0000_000F, 32'h0000_0006};
      1:       return '{REG_EVENT_MASK, 32'h001F_FFFF, 32'h0000_0000};
      2:       return '{REG_FORMAT, 32'h0000_0003, 32'h0000_0001};
      3:       return '{REG_ADAPT, 32'h0000_1F0F, 32'h0000_0A09};
      4:       return '{REG_PATTERN, 32'h000F_FFFF, pattern_reset(S)};
      5:       return '{REG_BPS, 32'h0000_0007, 32'h0000_0002};
      6:       return '{REG_LLR_SCALE, 32'h0000_FFFF, 32'h0000_2020};
      7:       return '{REG_RING_QPSK, 32'h0000_FFFF, 32'h0000_4000};
      8:       return '{REG_RING16_A, 32'hFFFF_FFFF, 32'h4000_0CCD};
      9:       return '{REG_RING16_B, 32'h0000_FFFF, 32'h0000_7333};
      10:      return '{REG_RING64_A, 32'hFFFF_FFFF, 32'h134D_030C};
      11:      return '{REG_RING64_B, 32'hFFFF_FFFF, 32'h5111_2DB7};
      12:      return '{REG_RING64_C, 32'hFFFF_FFFF, 32'h9555_70C3};
      13:      return '{REG_AGC, 32'h007F_FFFF, 32'h0030_0400};
      14:      return '{REG_LOS, 32'h0001_FFFF, 32'h0001_0040};
      15:      return '{REG_GAP_LIMIT, 32'h0000_FFFF, 32'h0000_1000};
      16:      return '{REG_LOS_TIME, 32'hFFFF_FFFF, 32'h0040_0100};
      17:      return '{REG_FREQ_WORD, 32'h00FF_FFFF, 32'h0000_0000};
      18:      return '{REG_GAINS, 32'h0001_0F0F, 32'h0000_0608};
      19:      return '{REG_ACQ_CMA, 32'hFFFF_FFFF, {16'(4096 / S), 16'(16384 / S)}};
      20:      return '{REG_ACQ_DPC, 32'hFFFF_FFFF, {16'(1024 / S), 16'(4096 / S)}};
      21:      return '{REG_ACQ_HUNT, 32'h00FF_FFFF, {8'h00, 4'd4, 4'd2, 16'(8192 / S)}};
      22:      return '{REG_FLS, 32'hFFFF_FFFF, 32'h0100_0080};
      23:      return '{REG_FREQ, 32'h0000_FFF1, 32'h0000_4641};
      24:      return '{REG_PILOT, 32'hFFFF_7777, 32'h1610_2233};
      25:      return '{REG_SING, 32'h0000_1FFF, 32'h0000_1420};
      26:      return '{REG_MON, 32'h0000_001F, 32'h0000_0008};
      27:      return '{REG_CMA_MOD_A, 32'hFFFF_FFFF, 32'h547B_4000};
      default: return '{REG_CMA_MOD_B, 32'h0000_FFFF, 32'h0000_5862};
    endcase
  endfunction

  function automatic bit gain_legal(input logic [3:0] shift);
    return shift >= MU_SHIFT_MIN && shift <= MU_SHIFT_MAX;
  endfunction

  function automatic bit reg_legal(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] value);
    case (addr)
      REG_FORMAT: return value[1:0] != 2'd3;
      REG_ADAPT:  return gain_legal(value[3:0]);
      REG_BPS:    return value[2:0] <= BPS_HALF_MAX;
      REG_GAINS:  return gain_legal(value[3:0]) && gain_legal(value[11:8]);
      REG_ACQ_HUNT: return value[23:20] != 4'd0;
      REG_MON:    return value[3:0] <= 4'd12;
      default:    return 1'b1;
    endcase
  endfunction

  function automatic logic [31:0] random_legal(input logic [APB_ADDR_W-1:0] addr);
    logic [31:0] value = rng.word();
    case (addr)
      REG_FORMAT: value[1:0] = 2'(rng.range(0, 2));
      REG_ADAPT:  value[3:0] = 4'(rng.range(MU_SHIFT_MIN, MU_SHIFT_MAX));
      REG_BPS:    value[2:0] = 3'(rng.range(0, BPS_HALF_MAX));
      REG_GAINS: begin
        value[3:0]  = 4'(rng.range(MU_SHIFT_MIN, MU_SHIFT_MAX));
        value[11:8] = 4'(rng.range(MU_SHIFT_MIN, MU_SHIFT_MAX));
      end
      REG_ACQ_HUNT: value[23:20] = 4'(rng.range(1, 15));
      REG_MON:    value[3:0] = 4'(rng.range(0, 12));
      REG_CTRL:   value[0] = 1'b0;
      default:    ;
    endcase
    return value;
  endfunction

  localparam logic [31:0] STATUS_FORMAT_SHIFT = 16;
  localparam logic [31:0] STATUS_SEQ_SHIFT = 12;
  localparam logic [31:0] STATUS_EPOCH_SHIFT = 8;

  function automatic logic [31:0] status_value(input int unsigned format, input int unsigned seq,
                                               input int unsigned epoch, input bit commit_pend,
                                               input bit load_pend);
    return (32'(format) << 16) | (32'(seq) << 12) | (32'(epoch) << 8) |
           (32'(load_pend) << 3) | (32'(commit_pend) << 2);
  endfunction

  localparam logic [31:0] STATUS_CONTROL_MASK = 32'h0003_FF1F;

  // ===========================================================================
  // smoke
  // ===========================================================================

  task automatic test_smoke();
    longint unsigned blocks = (S == 16) ? 300 : 700;
    start_test();
    expect_reg(REG_CTRL, 32'h6, '1, "CTRL");
    expect_reg(REG_STATUS, status_value(FMT_QAM16, SEQ_START, 0, 0, 0), '1, "STATUS");

    u_src.amplitude = 40;
    send_blocks(blocks);
    drain();

    check_block_counts();
    check_eq("blocks out", u_blocks.blocks_out, blocks);
    check_eq("frame starts", u_blocks.frame_starts_out, (blocks + FRAME_BLOCKS - 1) / FRAME_BLOCKS);
    expect_reg(REG_FRAME, {7'b0, 9'(blocks % FRAME_BLOCKS), 16'(blocks / FRAME_BLOCKS)}, '1,
               "FRAME");
    expect_reg(REG_STATUS, status_value(FMT_QAM16, SEQ_START, 0, 0, 0), 32'h0003_F00F, "STATUS");
    check(u_sb.compared_blocks == blocks, "scoreboard did not compare every block");
  endtask

  // ===========================================================================
  // registers
  // ===========================================================================

  task automatic test_registers();
    logic      [          31:0] expected [NUM_RW];
    logic      [          31:0] data;
    logic      [          31:0] value;
    logic      [          31:0] merged;
    logic      [          31:0] stage    [    ];
    logic      [APB_ADDR_W-1:0] unmapped [     $];
    logic      [APB_ADDR_W-1:0] aligned  [     $];
    logic      [APB_ADDR_W-1:0] read_only[     $];
    logic      [APB_ADDR_W-1:0] addr;
    logic      [           3:0] strb;
    reg_info_t                  info;

    start_test();

    // Reset values
    for (int i = 0; i < NUM_RW; i++) begin
      info = rw_reg(i);
      expected[i] = info.reset;
      expect_reg(info.addr, info.reset, '1, "reset value");
      if (i >= FIRST_SHADOW)
        expect_reg(info.addr + ACTIVE_OFFSET, info.reset, '1, "active reset value");
    end
    expect_reg(REG_STATUS, status_value(FMT_QAM16, SEQ_START, 0, 0, 0), '1, "STATUS");
    expect_reg(REG_COMMIT, 32'h0, 32'h0000_0007, "COMMIT");
    expect_reg(REG_FRAME, 32'h0, '1, "FRAME");
    expect_reg(REG_COEF_CMD, 32'h0, '1, "COEF_CMD");
    expect_reg(REG_EVENT, 32'h1 << EV_SEQ, '1, "EVENT after the sequencer left SEQ_IDLE");
    expect_reg(REG_AGC_GAIN, 32'h0100_0100, '1, "AGC_GAIN");
    for (logic [APB_ADDR_W-1:0] a = REG_CNT_RSAT; a <= REG_CNT_ZSAT; a += 4) begin
      expect_reg(a, (a == REG_CNT_SEQ) ? 32'h1 : 32'h0, '1, "counter");
    end
    expect_reg(REG_SKEW, 32'h0, '1, "SKEW");
    expect_reg(REG_CNT_SHIFT, 32'h0, '1, "CNT_SHIFT");
    for (int i = 0; i < COEF_WORDS; i++) begin
      expect_reg(REG_COEF_STAGE + 12'(4 * i), identity_word(T, i), '1, "staging identity");
      expect_reg(REG_COEF_SNAP + 12'(4 * i), 32'h0, '1, "snapshot reset");
    end

    // Read-only registers refuse writes and keep their value
    read_only = '{
        REG_ID,
        REG_BUILD,
        REG_STATUS,
        REG_FRAME,
        REG_AGC_GAIN,
        REG_PILOT_STAT,
        REG_FREQ_EST,
        REG_SNR,
        REG_PDL,
        REG_DGD,
        REG_SKEW
    };
    for (int i = FIRST_SHADOW; i < NUM_RW; i++) read_only.push_back(rw_reg(i).addr + ACTIVE_OFFSET);
    read_only.push_back(REG_COEF_SNAP);
    read_only.push_back(REG_COEF_SNAP + 12'(4 * (COEF_WORDS - 1)));
    read_only.push_back(REG_COEF_SNAP + 12'(4 * rng.range(1, COEF_WORDS - 2)));
    foreach (read_only[i]) begin
      rd(read_only[i], value);
      wr(read_only[i], rng.word(), 4'hF, 1'b1);
      expect_reg(read_only[i], value, '1, "read-only after a refused write");
    end

    // Unmapped addresses
    for (logic [APB_ADDR_W-1:0] a = 12'h0EC; a <= 12'h0FC; a += 4) begin
      if (a != REG_SKEW && a != REG_CNT_SHIFT) unmapped.push_back(a);
    end
    for (logic [APB_ADDR_W-1:0] a = 12'h100; a <= 12'h13C; a += 4) unmapped.push_back(a);
    for (logic [APB_ADDR_W-1:0] a = 12'h180; a <= 12'h1BC; a += 4) unmapped.push_back(a);
    for (logic [APB_ADDR_W-1:0] a = 12'h1EC; a <= 12'h1FC; a += 4) unmapped.push_back(a);
    unmapped.push_back(12'h200);
    unmapped.push_back(12'h3FC);
    unmapped.push_back(REG_COEF_STAGE + 12'(4 * COEF_WORDS));
    unmapped.push_back(12'h5FC);
    unmapped.push_back(REG_COEF_SNAP + 12'(4 * COEF_WORDS));
    unmapped.push_back(12'h7FC);
    unmapped.push_back(12'h800);
    unmapped.push_back(12'hFFC);
    repeat (8) unmapped.push_back(12'(4 * rng.range(12'h200 / 4, 12'h3FC / 4)));
    repeat (4) unmapped.push_back(REG_COEF_STAGE + 12'(4 * rng.range(COEF_WORDS, 127)));
    repeat (4) unmapped.push_back(REG_COEF_SNAP + 12'(4 * rng.range(COEF_WORDS, 127)));
    repeat (8) unmapped.push_back(12'(4 * rng.range(12'h800 / 4, 12'hFFC / 4)));
    foreach (unmapped[i]) begin
      rd(unmapped[i], data, 1'b1);
      wr(unmapped[i], rng.word(), 4'(rng.range(1, 15)), 1'b1);
    end

    // Misaligned addresses, reads and writes
    aligned = '{
        REG_ID,
        REG_CTRL,
        REG_COMMIT,
        REG_COEF_CMD,
        REG_EVENT,
        REG_FORMAT,
        REG_LOS_TIME,
        REG_CNT_SEQ,
        REG_COEF_STAGE,
        REG_COEF_SNAP
    };
    aligned.push_back(REG_FORMAT + ACTIVE_OFFSET);
    foreach (aligned[i]) begin
      for (int offset = 1; offset < 4; offset++) begin
        rd(aligned[i] + 12'(offset), data, 1'b1);
        wr(aligned[i] + 12'(offset), rng.word(), 4'hF, 1'b1);
      end
    end
    expect_reg(REG_CTRL, 32'h6, '1, "CTRL after misaligned writes");
    expect_reg(REG_FORMAT, 32'h1, '1, "FORMAT after misaligned writes");
    expect_reg(REG_COMMIT, 32'h0, 32'h1, "no commit from misaligned writes");
    expect_reg(REG_COEF_CMD, 32'h0, 32'h1, "no load from misaligned writes");
    expect_reg(REG_CNT_SEQ, 32'h1, '1, "CNT_SEQ kept by misaligned writes");
    expect_reg(REG_COEF_STAGE, identity_word(T, 0), '1, "staging word 0 after misaligned writes");

    // Full writes read back under the field mask, shadows leave the active copy alone
    for (int i = 0; i < NUM_RW; i++) begin
      info  = rw_reg(i);
      value = random_legal(info.addr);
      wr(info.addr, value);
      expected[i] = value & info.mask;
      expect_reg(info.addr, expected[i], '1, "read back");
      if (i >= FIRST_SHADOW)
        expect_reg(info.addr + ACTIVE_OFFSET, info.reset, '1, "active before commit");
    end

    // Byte strobes, including writes whose strobed bytes would be illegal
    repeat (3) begin
      for (int i = 0; i < NUM_RW; i++) begin
        info  = rw_reg(i);
        value = random_legal(info.addr);
        if (rng.chance(1, 3)) value = rng.word();
        if (info.addr == REG_CTRL) value[0] = 1'b0;
        strb   = 4'(rng.range(0, 15));
        merged = merge_strobed(expected[i], value, strb) & info.mask;
        if (reg_legal(info.addr, merged)) begin
          wr(info.addr, value, strb);
          expected[i] = merged;
        end else begin
          wr(info.addr, value, strb, 1'b1);
        end
        expect_reg(info.addr, expected[i], '1, $sformatf("after a write with strobes %b", strb));
      end
    end

    // Illegal field values
    for (int i = 0; i < NUM_RW; i++) begin
      info = rw_reg(i);
      if (info.addr == REG_FORMAT) begin
        wr(REG_FORMAT, 32'h3, 4'hF, 1'b1);
        wr(REG_FORMAT, 32'hFFFF_FFFF, 4'hF, 1'b1);
        expect_reg(REG_FORMAT, expected[i], '1, "FORMAT after format 3");
        wr(REG_FORMAT, 32'h3, 4'hE);
        expect_reg(REG_FORMAT, expected[i], '1, "FORMAT after an unstrobed format 3");
      end
      if (info.addr == REG_ADAPT) begin
        for (int mu = 0; mu < 16; mu++) begin
          if (mu < MU_SHIFT_MIN || mu > MU_SHIFT_MAX) begin
            wr(REG_ADAPT, (expected[i] & ~32'hF) | 32'(mu), 4'hF, 1'b1);
          end
        end
        expect_reg(REG_ADAPT, expected[i], '1, "ADAPT after illegal gains");
        wr(REG_ADAPT, 32'h0000_0302);
        expected[i] = 32'h0000_0302;
        wr(REG_ADAPT, 32'h0000_000C);
        expected[i] = 32'h0000_000C;
        expect_reg(REG_ADAPT, expected[i], '1, "ADAPT at MU_CMA 12");
        wr(REG_ADAPT, 32'h0000_050F, 4'h2);
        expected[i] = 32'h0000_050C;
        expect_reg(REG_ADAPT, expected[i], '1, "ADAPT LEAK written beside an unstrobed MU_CMA");
      end
      if (info.addr == REG_GAINS) begin
        for (int mu = 0; mu < 16; mu++) begin
          if (!gain_legal(4'(mu))) begin
            wr(REG_GAINS, (expected[i] & ~32'hF) | 32'(mu), 4'hF, 1'b1);
            wr(REG_GAINS, (expected[i] & ~32'hF00) | (32'(mu) << 8), 4'hF, 1'b1);
          end
        end
        expect_reg(REG_GAINS, expected[i], '1, "GAINS after illegal gains");
        wr(REG_GAINS, 32'h0001_0C02);
        expected[i] = 32'h0001_0C02;
        expect_reg(REG_GAINS, expected[i], '1, "GAINS at the range ends");
      end
      if (info.addr == REG_ACQ_HUNT) begin
        wr(REG_ACQ_HUNT, expected[i] & ~32'h00F0_0000, 4'hF, 1'b1);
        wr(REG_ACQ_HUNT, 32'h0, 4'h4, 1'b1);
        expect_reg(REG_ACQ_HUNT, expected[i], '1, "ACQ_HUNT after CONFIRM 0");
        wr(REG_ACQ_HUNT, 32'h0, 4'h3);
        expected[i] = expected[i] & 32'hFFFF_0000;
        expect_reg(REG_ACQ_HUNT, expected[i], '1, "ACQ_HUNT HUNT written beside CONFIRM");
      end
      if (info.addr == REG_MON) begin
        for (int window = 13; window < 16; window++) begin
          wr(REG_MON, 32'(window), 4'hF, 1'b1);
        end
        expect_reg(REG_MON, expected[i], '1, "MON after illegal windows");
        wr(REG_MON, 32'h1C);
        expected[i] = 32'h1C;
        expect_reg(REG_MON, expected[i], '1, "MON at SNR_WINDOW 12");
      end
      if (info.addr == REG_BPS) begin
        for (int half = 5; half < 8; half++) wr(REG_BPS, 32'(half), 4'hF, 1'b1);
        expect_reg(REG_BPS, expected[i], '1, "BPS after illegal windows");
        wr(REG_BPS, 32'h4);
        expected[i] = 32'h4;
        expect_reg(REG_BPS, 32'h4, '1, "BPS at HALF 4");
      end
    end

    // Staging window, full writes and strobes
    stage = new[COEF_WORDS];
    foreach (stage[i]) begin
      value = rng.word();
      if (i == 0) value = 32'h0800_0800;
      if (i == 1) value = 32'h07FF_0801;
      stage[i] = value & 32'h0FFF_0FFF;
      wr(REG_COEF_STAGE + 12'(4 * i), value);
    end
    repeat (6) begin
      int i = rng.range(0, COEF_WORDS - 1);
      value = rng.word();
      strb = 4'(rng.range(0, 15));
      stage[i] = merge_strobed(stage[i], value, strb) & 32'h0FFF_0FFF;
      wr(REG_COEF_STAGE + 12'(4 * i), value, strb);
    end
    foreach (stage[i]) expect_reg(REG_COEF_STAGE + 12'(4 * i), stage[i], '1, "staging read back");

    // Load without input data, then a snapshot of the loaded bank
    wr(REG_COEF_CMD, 32'h1, 4'hE);
    expect_reg(REG_STATUS, 32'h0, 32'h0000_0F08, "no load from an unstrobed LOAD");
    wr(REG_COEF_CMD, 32'h1);
    expect_reg(REG_COEF_CMD, 32'h0, 32'h1, "LOAD done in the clock after the write");
    expect_reg(REG_STATUS, 32'h1 << STATUS_EPOCH_SHIFT, 32'h0000_0F08, "epoch after a load");
    wait_clocks(4);
    wr(REG_COEF_CMD, 32'h2);
    expect_reg(REG_COEF_CMD, 32'h1 << 8, 32'h0000_0F03, "SNAP_EPOCH");
    foreach (stage[i]) begin
      value = stage[i];
      if (value[11:0] == 12'h800) value[11:0] = 12'h801;
      if (value[27:16] == 12'h800) value[27:16] = 12'h801;
      expect_reg(REG_COEF_SNAP + 12'(4 * i), value, '1, "snapshot of the loaded set");
    end
    expect_reg(REG_EVENT, (32'h1 << EV_SEQ) | (32'h1 << EV_LOAD), '1, "EVENT after a load");
    expect_reg(REG_CNT_LOAD, 32'h1, '1, "CNT_LOAD");

    // W1C needs the flag's byte strobed
    wr(REG_EVENT, 32'h0);
    wr(REG_EVENT, 32'h1 << EV_LOAD, 4'hE);
    wr(REG_EVENT, 32'h1 << EV_SEQ, 4'hD);
    expect_reg(REG_EVENT, (32'h1 << EV_SEQ) | (32'h1 << EV_LOAD), '1,
               "EVENT after unstrobed clears");
    wr(REG_EVENT, 32'h1 << EV_LOAD, 4'h1);
    expect_reg(REG_EVENT, 32'h1 << EV_SEQ, '1, "EVENT after clearing LOAD");
    wr(REG_EVENT, 32'hFFFF_FFFF, 4'h2);
    expect_reg(REG_EVENT, 32'h0, '1, "EVENT after clearing SEQ");

    // Interrupt follows flag and mask
    wr(REG_EVENT_MASK, 32'h1 << EV_LOAD);
    expected[1] = 32'h1 << EV_LOAD;
    wait_clocks(2);
    check(irq === 1'b0, "irq_o high with no flag set");
    wr(REG_COEF_CMD, 32'h1);
    wait_clocks(3);
    check(irq === 1'b1, "irq_o low with the LOAD flag set and enabled");
    wr(REG_EVENT_MASK, 32'h0);
    wait_clocks(3);
    check(irq === 1'b0, "irq_o high with the LOAD flag masked");
    wr(REG_EVENT_MASK, 32'h1 << EV_LOAD);
    wait_clocks(3);
    check(irq === 1'b1, "irq_o low after unmasking the LOAD flag");
    wr(REG_EVENT, 32'h1 << EV_LOAD);
    wait_clocks(3);
    check(irq === 1'b0, "irq_o high after the LOAD flag was cleared");

    // Counters clear on any write
    expect_reg(REG_CNT_LOAD, 32'h2, '1, "CNT_LOAD after two loads");
    wr(REG_CNT_LOAD, rng.word());
    expect_reg(REG_CNT_LOAD, 32'h0, '1, "CNT_LOAD after a write");
    wr(REG_CNT_SEQ, rng.word(), 4'h4);
    expect_reg(REG_CNT_SEQ, 32'h0, '1, "CNT_SEQ after a one-byte write");
    expect_reg(REG_STATUS, 32'h2 << STATUS_EPOCH_SHIFT, 32'h0000_0F00, "epoch after two loads");

    // Commit command: request, replace, cancel and strobes
    wr(REG_COMMIT, 32'h1, 4'hE);
    expect_reg(REG_COMMIT, 32'h0, 32'h5, "no request from an unstrobed REQUEST");
    wr(REG_COMMIT, 32'h0005_0003);
    expect_reg(REG_COMMIT, 32'h1, 32'h5, "COMMIT pending");
    expect_reg(REG_STATUS, 32'h4, 32'h4, "STATUS.COMMIT_PEND");
    wr(REG_COMMIT, 32'h5);
    expect_reg(REG_COMMIT, 32'h0, 32'h5, "COMMIT after CANCEL with REQUEST");
    expect_reg(REG_STATUS, 32'h0, 32'h4, "STATUS.COMMIT_PEND after CANCEL");
    expect_reg(REG_CNT_CANCEL, 32'h0, '1, "a commit cancel is not a coefficient cancel");

    // Everything kept its value through the refused accesses
    for (int i = 0; i < NUM_RW; i++) begin
      info = rw_reg(i);
      expect_reg(info.addr, expected[i], '1, "final value");
      if (i >= FIRST_SHADOW)
        expect_reg(info.addr + ACTIVE_OFFSET, info.reset, '1, "active before commit");
    end

    // One block commits every shadow at once
    wr(REG_CTRL, 32'h6);
    expected[0] = 32'h6;
    commit_next();
    send_blocks(1);
    wait_clocks(2);
    for (int i = FIRST_SHADOW; i < NUM_RW; i++) begin
      info = rw_reg(i);
      expect_reg(info.addr + ACTIVE_OFFSET, expected[i], '1, "active after commit");
    end
    expect_reg(REG_STATUS, 32'(expected[2][1:0]) << STATUS_FORMAT_SHIFT, 32'h0003_000C,
               "STATUS.FORMAT after commit");
    expect_reg(REG_CNT_COMMIT, 32'h1, '1, "CNT_COMMIT");
    drain();
    check_eq("blocks out", u_blocks.blocks_out, 1);
  endtask

  // ===========================================================================
  // gaps
  // ===========================================================================

  task automatic test_gaps();
    longint unsigned per_mode = (S == 16) ? 240 : 500;
    gap_e modes[5] = '{GAP_NONE, GAP_SINGLE, GAP_LONG, GAP_BACK_TO_BACK, GAP_RANDOM};
    start_test();

    foreach (modes[m]) begin
      longint unsigned idle_before = u_src.clocks_idle;
      longint unsigned gap_before;
      u_src.amplitude = rng.range(20, 60);
      u_src.random_idle_permille = rng.range(50, 700);
      source_gap(modes[m]);
      wait_blocks(per_mode);
      note($sformatf(
           "gap mode %s: %0d idle clocks, longest gap %0d",
           modes[m].name(),
           u_src.clocks_idle - idle_before,
           u_src.longest_gap
           ));
      case (modes[m])
        GAP_NONE:   check(u_src.longest_gap == 0, "gaps in mode none");
        GAP_SINGLE: check(u_src.longest_gap == 1, "single gaps not single");
        GAP_LONG:   check(u_src.longest_gap > L, "no gap longer than L");
        default:    check(u_src.clocks_idle > idle_before, "no gap");
      endcase
    end
    drain();

    check_block_counts();
    check_eq("frame starts", u_blocks.frame_starts_out,
             (u_blocks.blocks_in + FRAME_BLOCKS - 1) / FRAME_BLOCKS);
    expect_reg(REG_FRAME, {
               7'b0, 9'(u_blocks.blocks_in % FRAME_BLOCKS), 16'(u_blocks.blocks_in / FRAME_BLOCKS)},
               '1, "FRAME after gaps");
    check(u_blocks.checked > 0, "latency checker checked nothing");
  endtask

  // ===========================================================================
  // resets
  // ===========================================================================

  task automatic test_resets();
    logic            [31:0] data;
    logic                   err;
    logic            [31:0] stage_word;
    logic            [31:0] snap_word;
    longint unsigned        events_before;
    longint unsigned        blocks_before;
    longint unsigned        release_clock;
    longint unsigned        clear_clock;
    int unsigned            reset_clocks;

    start_test();

    // Hard reset: state away from its reset values, with traffic
    wr(REG_FORMAT, 32'h0);
    commit_next();
    wr(REG_EVENT_MASK, 32'h7FF);
    wr(REG_LLR_SCALE, 32'h1111);
    stage_word = 32'h0123_0456;
    wr(REG_COEF_STAGE, stage_word);
    u_src.amplitude = 40;
    source_gap(GAP_RANDOM);
    wait_blocks(FRAME_BLOCKS + 20);
    wr(REG_COEF_CMD, 32'h2);
    expect_reg(REG_FORMAT + ACTIVE_OFFSET, 32'h0, '1, "active FORMAT before the hard reset");
    check(u_blocks.commits == 1, "commit before the hard reset did not apply");

    // Blocks keep arriving through the reset, and in its first clock
    source_gap(GAP_NONE);
    reset_clocks = rng.range(2, 6);
    wait_clocks(rng.range(0, 5));
    @(posedge clk);
    #(rng.range(1, 4)) rst_ni = 1'b0;
    repeat (reset_clocks - 1) @(posedge clk);
    release_clock = cycle + 1;
    blocks_before = u_blocks.blocks_in;
    fork
      begin
        @(posedge clk);
        rst_ni <= 1'b1;
      end
      apb.transfer_now(1'b0, REG_STATUS, '0, '0, data, err);
    join
    check(err === 1'b0, "APB read in the first clock after hard reset failed");
    check_eq("STATUS in the first clock after hard reset", data, status_value(
             FMT_QAM16, SEQ_IDLE, 0, 0, 0));
    check_eq("first block after hard reset", u_blocks.last_boundary_clock, release_clock);

    // The snapshot window was cleared, and the bank holds the identity until
    // the first update reaches it
    expect_reg(REG_COEF_SNAP + 12'(4 * ((T - 1) / 2)), 32'h0, '1, "snapshot after hard reset");
    expect_reg(REG_COEF_SNAP + 12'(4 * (3 * T + (T - 1) / 2)), 32'h0, '1,
               "snapshot after hard reset");
    expect_reg(REG_COEF_CMD, 32'h0, '1, "COEF_CMD after hard reset");
    wr(REG_COEF_CMD, 32'h2);
    for (int i = 0; i < COEF_WORDS; i++) begin
      expect_reg(REG_COEF_SNAP + 12'(4 * i), identity_word(T, i), '1, "bank after hard reset");
    end

    // What the hard reset cleared
    for (int i = 0; i < NUM_RW; i++) begin
      expect_reg(rw_reg(i).addr, rw_reg(i).reset, '1, "after hard reset");
      if (i >= FIRST_SHADOW) begin
        expect_reg(rw_reg(i).addr + ACTIVE_OFFSET, rw_reg(i).reset, '1, "active after hard reset");
      end
    end
    source_gap(GAP_IDLE);
    expect_reg(REG_COEF_STAGE, identity_word(T, 0), '1, "staging after hard reset");
    expect_reg(REG_CNT_COMMIT, 32'h0, '1, "CNT_COMMIT after hard reset");
    expect_reg(REG_CNT_SEQ, 32'h1, '1, "CNT_SEQ after hard reset");
    expect_reg(REG_EVENT, 32'h1 << EV_SEQ, 32'h0000_07FC, "EVENT after hard reset");
    expect_reg(REG_STATUS, status_value(FMT_QAM16, SEQ_START, 0, 0, 0), STATUS_CONTROL_MASK,
               "STATUS after hard reset");
    drain();
    check_block_counts();

    // Soft reset: build up state that it must keep
    wr(REG_FORMAT, 32'h2);
    wr(REG_ADAPT, 32'h0000_0209);
    commit_next();
    wr(REG_EVENT_MASK, 32'h0000_0555);
    stage_word = 32'h0321_0fed;
    wr(REG_COEF_STAGE + 12'(4 * (COEF_WORDS - 1)), stage_word);
    source_gap(GAP_RANDOM);
    wait_blocks(FRAME_BLOCKS + 10);
    check(u_blocks.commits >= 2, "commit before the soft reset did not apply");
    wr(REG_COEF_CMD, 32'h2);
    rd(REG_COEF_SNAP + 12'(4 * ((T - 1) / 2)), snap_word);
    wr(REG_FORMAT, 32'h0);
    wr(REG_LLR_SCALE, 32'h0000_3344);
    wr(REG_COMMIT, 32'h7FFF_0003);
    rd(REG_CNT_COMMIT, data);
    events_before = data;

    // Set the soft reset in mid-traffic
    wr(REG_CTRL, 32'h7);
    wait_clocks(L + 2);
    check(out_valid === 1'b0, "out_valid_o high L clocks into soft reset");
    expect_reg(REG_CTRL, 32'h7, '1, "CTRL in soft reset");
    expect_reg(REG_FRAME, 32'h0, '1, "FRAME in soft reset");
    expect_reg(REG_AGC_GAIN, 32'h0100_0100, '1, "AGC_GAIN in soft reset");
    expect_reg(REG_STATUS, status_value(FMT_QAM64, SEQ_IDLE, 0, 1, 0), STATUS_CONTROL_MASK,
               "STATUS in soft reset");
    expect_reg(REG_FORMAT, 32'h0, '1, "shadow FORMAT kept");
    expect_reg(REG_FORMAT + ACTIVE_OFFSET, 32'h2, '1, "active FORMAT kept");
    expect_reg(REG_ADAPT + ACTIVE_OFFSET, 32'h0000_0209, '1, "active ADAPT kept");
    expect_reg(REG_LLR_SCALE, 32'h3344, '1, "shadow LLR_SCALE kept");
    expect_reg(REG_EVENT_MASK, 32'h0555, '1, "EVENT_MASK kept");
    expect_reg(REG_EVENT, 32'h1 << EV_COMMIT, 32'h1 << EV_COMMIT, "EVENT.COMMIT kept");
    expect_reg(REG_CNT_COMMIT, 32'(events_before), '1, "CNT_COMMIT kept");
    expect_reg(REG_COEF_STAGE + 12'(4 * (COEF_WORDS - 1)), stage_word, '1, "staging kept");
    expect_reg(REG_COEF_SNAP + 12'(4 * ((T - 1) / 2)), snap_word, '1, "snapshot kept");
    expect_reg(REG_COMMIT, 32'h1, 32'h1, "commit pending through soft reset");
    wr(REG_COEF_CMD, 32'h2);
    expect_reg(REG_COEF_CMD, 32'h0, 32'h0000_0F01, "SNAP_EPOCH in soft reset");
    for (int i = 0; i < COEF_WORDS; i++) begin
      expect_reg(REG_COEF_SNAP + 12'(4 * i), identity_word(T, i), '1, "bank in soft reset");
    end

    // Requests in soft reset wait for its end
    wr(REG_COEF_CMD, 32'h1);
    wr(REG_COEF_CMD, 32'h1);
    expect_reg(REG_COEF_CMD, 32'h1, 32'h1, "LOAD pending in soft reset");
    wr(REG_COMMIT, 32'h0000_0001);
    expect_reg(REG_STATUS, status_value(FMT_QAM64, SEQ_IDLE, 0, 1, 1), STATUS_CONTROL_MASK,
               "STATUS with a load and a commit pending in soft reset");
    rd(REG_CNT_LOAD, data);
    events_before = data;
    wait_clocks(rng.range(0, 20));

    // Clear it; a block follows in the next clock, and an APB access
    source_gap(GAP_NONE);
    blocks_before = u_blocks.blocks_in;
    wr(REG_CTRL, 32'h6);
    clear_clock = cycle - 1;
    rd(REG_STATUS, data);
    check_eq("STATUS after soft reset: load and commit applied in its first clock",
             data & STATUS_CONTROL_MASK, status_value(FMT_QPSK, SEQ_START, 0, 0, 0
             ) & STATUS_CONTROL_MASK);
    rd(REG_STATUS, data);
    check_eq("STATUS.EPOCH once the bank took the load of the first clock", data[11:8], 1);
    check_eq("first block after soft reset", u_blocks.last_boundary_clock, clear_clock + 1);
    check_eq("block 0 after soft reset", u_blocks.blocks_in - blocks_before >= 1, 1);
    expect_reg(REG_COEF_CMD, 32'h0, 32'h1, "COEF_CMD.LOAD after the pending load");
    expect_reg(REG_CNT_LOAD, 32'(events_before + 1), '1, "one load from two requests");
    expect_reg(REG_FORMAT + ACTIVE_OFFSET, 32'h0, '1, "commit applied at block 0");
    expect_reg(REG_LLR_SCALE + ACTIVE_OFFSET, 32'h3344, '1, "LLR_SCALE committed at block 0");
    wait_blocks(FRAME_BLOCKS + 5);
    drain();
    check_block_counts();
  endtask

  // ===========================================================================
  // coef_load
  // ===========================================================================

  task automatic write_stage(ref logic [31:0] words[], input bit extremes);
    foreach (words[i]) begin
      logic [11:0] re = 12'(rng.range(-600, 600));
      logic [11:0] im = 12'(rng.range(-600, 600));
      if (extremes && i == 0) re = 12'h800;
      if (extremes && i == 1) im = 12'h800;
      if (extremes && i == 2) re = 12'h7FF;
      words[i] = {4'h0, im, 4'h0, re};
      wr(REG_COEF_STAGE + 12'(4 * i), {4'(rng.word()), im, 4'(rng.word()), re});
    end
  endtask

  function automatic logic [31:0] loaded_word(input logic [31:0] word);
    logic [31:0] value = word & 32'h0FFF_0FFF;
    if (value[11:0] == 12'h800) value[11:0] = 12'h801;
    if (value[27:16] == 12'h800) value[27:16] = 12'h801;
    return value;
  endfunction

  task automatic expect_snapshot(ref logic [31:0] words[], input int unsigned epoch,
                                 input string what);
    expect_reg(REG_COEF_CMD, 32'(epoch) << 8, 32'h0000_0F03, {"SNAP_EPOCH ", what});
    foreach (words[i]) expect_reg(REG_COEF_SNAP + 12'(4 * i), loaded_word(words[i]), '1, what);
  endtask

  // Load at a write in clock c: applied in c + 1, so nothing is pending in
  // c + 2, and STATUS.EPOCH follows the active bank, which takes the set in
  // c + 4
  task automatic load_and_check(input int unsigned epoch_after, input string what);
    logic [31:0] data;
    wr(REG_COEF_CMD, 32'h1);
    rd(REG_STATUS, data);
    check_eq({"STATUS.LOAD_PEND in the clock after a load ", what}, data[3], 0);
    check_eq({"STATUS.EPOCH before the bank takes a load ", what}, data[11:8], 4'(epoch_after - 1));
    rd(REG_STATUS, data);
    check_eq({"STATUS.EPOCH when the bank takes a load ", what}, data[11:8], 4'(epoch_after));
    expect_reg(REG_COEF_CMD, 32'h0, 32'h1, {"COEF_CMD.LOAD after a load ", what});
  endtask

  task automatic soft_reset_exit(output longint unsigned clear_clock);
    wr(REG_CTRL, 32'h0000_000D);
    wait_clocks(2);
    wr(REG_CTRL, 32'h0000_000C);
    clear_clock = cycle - 1;
  endtask

  task automatic test_coef_load();
    logic            [31:0] set_a        [];
    logic            [31:0] set_b        [];
    logic            [31:0] data;
    logic            [31:0] epoch_status;
    int unsigned            epoch = 0;
    logic            [31:0] loads;
    int unsigned            load_delay;
    longint unsigned        clear_clock;
    logic                   err;

    set_a = new[COEF_WORDS];
    set_b = new[COEF_WORDS];
    start_test();

    // Adaptation off, so the bank holds exactly what was loaded
    wr(REG_CTRL, 32'h4);
    wr(REG_GAP_LIMIT, 32'(8 * L));
    wr(REG_LOS_TIME, 32'h0008_0020);
    commit_next();
    u_src.amplitude = 40;
    source_gap(GAP_RANDOM);
    write_stage(set_a, 1'b1);

    // Load during traffic
    load_and_check(++epoch, "during traffic");
    expect_reg(REG_EVENT, 32'h1 << EV_LOAD, 32'h1 << EV_LOAD, "EVENT.LOAD");
    wait_clocks(4);
    wr(REG_COEF_CMD, 32'h2);
    expect_snapshot(set_a, epoch, "after a load during traffic");

    // Load and snapshot in one write: the snapshot holds the bank before the load
    write_stage(set_b, 1'b0);
    wr(REG_COEF_CMD, 32'h3);
    epoch++;
    expect_snapshot(set_a, epoch - 1, "of a load and snapshot in one write");
    wr(REG_COEF_CMD, 32'h2);
    expect_snapshot(set_b, epoch, "after the load of the combined write");

    // Load during a gap longer than L
    write_stage(set_a, 1'b0);
    source_gap(GAP_IDLE);
    wait_clocks(L + 8);
    load_and_check(++epoch, "during a long gap");
    expect_reg(REG_STATUS, 32'h0, 32'h3, "no fast loss yet in the long gap");
    wait_clocks(4);
    wr(REG_COEF_CMD, 32'h2);
    expect_snapshot(set_a, epoch, "after a load during a long gap");

    // Load during loss of signal, reached by an idle input
    write_stage(set_b, 1'b1);
    wait_clocks(8 * L + 40);
    expect_reg(REG_STATUS, 32'h3, 32'h3, "LOS after the idle input");
    load_and_check(++epoch, "during LOS");
    wait_clocks(4);
    wr(REG_COEF_CMD, 32'h2);
    expect_snapshot(set_b, epoch, "after a load during LOS");
    expect_reg(REG_STATUS, 32'h3, 32'h3, "still LOS");

    // Adaptation on: snapshots during updates hold one epoch
    wr(REG_CTRL, 32'h6);
    source_gap(GAP_NONE);
    wait_blocks(16);
    repeat (3) begin
      wait_blocks(rng.range(5, 40));
      wr(REG_COEF_CMD, 32'h2);
      rd(REG_STATUS, epoch_status);
      expect_reg(REG_COEF_CMD, 32'(epoch_status[11:8]) << 8, 32'h0000_0F03,
                 "SNAP_EPOCH in adaptation");
      for (int i = 0; i < COEF_WORDS; i++) rd(REG_COEF_SNAP + 12'(4 * i), data);
    end
    check_eq("STATUS.EPOCH without loads in adaptation", epoch_status[11:8], 4'(epoch));

    // The load that the sequencer requests after a soft reset with
    // INIT_STAGED: its clock, from a read of CNT_LOAD, then staging writes one
    // clock before it and in its clock
    source_gap(GAP_IDLE);
    load_delay = 0;
    for (int delay = 2; delay <= 8 && load_delay == 0; delay++) begin
      rd(REG_CNT_LOAD, loads);
      soft_reset_exit(clear_clock);
      read_at(clear_clock + delay, REG_CNT_LOAD, data);
      if (data == loads + 1) load_delay = delay - 1;
      expect_reg(REG_CNT_LOAD, loads + 1, '1, "one sequencer load after a soft reset");
    end
    check(load_delay != 0, "no sequencer load within 7 clocks of the end of soft reset");
    note($sformatf(
         "the sequencer load is applied %0d clocks after the write ending soft reset", load_delay));
    for (int offset = -1; offset <= 0; offset++) begin
      int unsigned delay = load_delay + offset;
      int unsigned word = (offset < 0) ? 1 : COEF_WORDS - 2;
      logic [31:0] old_word;
      logic [31:0] new_word = {4'h0, 12'(rng.range(-900, 900)), 4'h0, 12'(rng.range(-900, 900))};
      if (delay < 2) begin
        note($sformatf("no APB write can land %0d clocks after the write ending soft reset", delay
             ));
        continue;
      end
      rd(REG_COEF_STAGE + 12'(4 * word), old_word);
      soft_reset_exit(clear_clock);
      wait_until_clock(clear_clock + delay - 1);
      apb.transfer_now(1'b1, REG_COEF_STAGE + 12'(4 * word), new_word, 4'hF, data, err);
      check(err === 1'b0, "staging write refused");
      wait_clocks(8);
      wr(REG_COEF_CMD, 32'h2);
      expect_reg(REG_COEF_SNAP + 12'(4 * word), loaded_word((offset < 0) ? new_word : old_word), '1,
                 (offset < 0) ? "staging written the clock before the load" :
                                    "staging written in the clock of the load");
      expect_reg(REG_COEF_STAGE + 12'(4 * word), new_word, '1, "staging keeps the new word");
    end
    wr(REG_CTRL, 32'h6);
    source_gap(GAP_RANDOM);
    wait_blocks(40);
  endtask

  // ===========================================================================
  // los
  // ===========================================================================

  // Reads STATUS with its access phase in the given clock
  task automatic status_at(input longint unsigned clock, output logic [31:0] data);
    logic err;
    wait_until_clock(clock - 1);
    apb.transfer_now(1'b0, REG_STATUS, '0, '0, data, err);
    check(err === 1'b0, "STATUS read failed");
  endtask

  task automatic snapshot_words(ref logic [31:0] words[]);
    logic [31:0] data;
    wr(REG_COEF_CMD, 32'h2);
    foreach (words[i]) begin
      rd(REG_COEF_SNAP + 12'(4 * i), data);
      words[i] = data;
    end
  endtask

  task automatic test_los();
    localparam int unsigned DEBOUNCE = 40;
    localparam int unsigned RESUME = 12;
    localparam int unsigned GAP_CLOCKS = 3 * L;
    logic            [31:0] data;
    logic            [31:0] gain_frozen;
    logic            [31:0] frozen_a    [];
    logic            [31:0] frozen_b    [];
    logic            [31:0] resumed     [];
    longint unsigned        drop;
    longint unsigned        back;
    longint unsigned        last_valid;
    bit                     moved;

    frozen_a = new[COEF_WORDS];
    frozen_b = new[COEF_WORDS];
    resumed  = new[COEF_WORDS];
    start_test();
    wr(REG_LOS_TIME, (32'(RESUME) << 16) | 32'(DEBOUNCE));
    wr(REG_GAP_LIMIT, 32'(GAP_CLOCKS));
    commit_next();
    wr(REG_EVENT_MASK, (32'h1 << EV_FAST_LOSS) | (32'h1 << EV_LOS_SET) | (32'h1 << EV_LOS_CLEAR));
    u_src.amplitude = 40;
    source_gap(GAP_NONE);
    wait_blocks(200);

    // Power drop in mid-traffic: two low blocks raise fast loss
    @(negedge clk);
    u_src.amplitude = 1;
    drop = cycle + 1;
    status_at(drop + 4, data);
    check_eq("FAST_LOSS four clocks after the first low block", data[0], 0);
    status_at(drop + 6, data);
    check_eq("FAST_LOSS after two low blocks", data[0], 1);
    check_eq("LOS before the debounce", data[1], 0);

    // Declared after DEBOUNCE clocks of fast loss
    status_at(drop + DEBOUNCE + 3, data);
    check_eq("LOS one clock before the debounce ends", data[1], 0);
    status_at(drop + DEBOUNCE + 5, data);
    check_eq("LOS after the debounce", data[1], 1);
    check_eq("FAST_LOSS in LOS", data[0], 1);
    expect_reg(REG_EVENT, 32'h3 << EV_FAST_LOSS, 32'h7 << EV_FAST_LOSS, "EVENT at LOS");
    expect_reg(REG_CNT_FLOSS, 32'h1, '1, "CNT_FLOSS");
    expect_reg(REG_CNT_LOS, 32'h1, '1, "CNT_LOS");
    check(irq === 1'b1, "irq_o low with LOS flags enabled");

    // Frozen taps and gain
    snapshot_words(frozen_a);
    rd(REG_AGC_GAIN, gain_frozen);
    wait_blocks(100);
    snapshot_words(frozen_b);
    foreach (frozen_a[i])
      check_eq($sformatf("frozen coefficient %0d", i), frozen_b[i], frozen_a[i]);
    expect_reg(REG_AGC_GAIN, gain_frozen, '1, "AGC_GAIN frozen in LOS");

    // Power returns at another level: LOS ends after RESUME good blocks
    @(negedge clk);
    u_src.amplitude = 24;
    back = cycle + 1;
    status_at(back + RESUME + 2, data);
    check_eq("LOS one clock before the resume count", data[1], 1);
    status_at(back + RESUME + 4, data);
    check_eq("LOS after the resume count", data[1], 0);
    check_eq("FAST_LOSS after the resume count", data[0], 0);
    expect_reg(REG_EVENT, 32'h1 << EV_LOS_CLEAR, 32'h1 << EV_LOS_CLEAR, "EVENT.LOS_CLEAR");

    // Taps and gain move again from where they froze
    wait_blocks(300);
    snapshot_words(resumed);
    moved = 1'b0;
    foreach (resumed[i]) if (resumed[i] != frozen_a[i]) moved = 1'b1;
    check(moved, "coefficients did not move after the resume");
    rd(REG_AGC_GAIN, data);
    check(data != gain_frozen, "AGC gain did not move after the resume");

    // A short drop raises fast loss without LOS, and the next good block ends it
    wr(REG_EVENT, 32'h7FF);
    @(negedge clk);
    u_src.amplitude = 0;
    drop = cycle + 1;
    @(negedge clk);
    @(negedge clk);
    u_src.amplitude = 40;
    status_at(drop + 5, data);
    check_eq("FAST_LOSS after a two-block drop", data[0], 1);
    status_at(drop + 7, data);
    check_eq("FAST_LOSS after a good block", data[0], 0);
    expect_reg(REG_CNT_FLOSS, 32'h2, '1, "CNT_FLOSS after the short drop");
    expect_reg(REG_CNT_LOS, 32'h1, '1, "CNT_LOS after the short drop");

    // An idle input raises fast loss at GAP_LIMIT and LOS after the debounce
    wait_blocks(50);
    @(negedge clk);
    u_src.set_gap(GAP_IDLE);
    last_valid = cycle;
    status_at(last_valid + GAP_CLOCKS + 3, data);
    check_eq("FAST_LOSS one clock before the gap limit", data[0], 0);
    status_at(last_valid + GAP_CLOCKS + 5, data);
    check_eq("FAST_LOSS at the gap limit", data[0], 1);
    status_at(last_valid + GAP_CLOCKS + DEBOUNCE + 5, data);
    check_eq("LOS after an idle input", data[1], 1);
    source_gap(GAP_RANDOM);
    wait_blocks(RESUME + 20);
    expect_reg(REG_STATUS, 32'h0, 32'h3, "LOS ended after the idle input");
    expect_reg(REG_CNT_LOS, 32'h2, '1, "CNT_LOS after the idle input");
  endtask

// =============================================================================
// wsc_tb_tests_events.svh: event flags, counters and the interrupt mask
// =============================================================================

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Counter register of an event bit, or 0 for an event without one
  function automatic logic [APB_ADDR_W-1:0] counter_of(input int unsigned event_bit);
    case (event_bit)
      EV_RSAT:      return REG_CNT_RSAT;
      EV_XSAT:      return REG_CNT_XSAT;
      EV_COMMIT:    return REG_CNT_COMMIT;
      EV_LOAD:      return REG_CNT_LOAD;
      EV_CANCEL:    return REG_CNT_CANCEL;
      EV_FAST_LOSS: return REG_CNT_FLOSS;
      EV_LOS_SET:   return REG_CNT_LOS;
      EV_SEQ:       return REG_CNT_SEQ;
      EV_ACC_SAT:   return REG_CNT_ACCSAT;
      EV_ZSAT:      return REG_CNT_ZSAT;
      EV_ROTATE:    return REG_CNT_ROTATE;
      EV_REINIT:    return REG_CNT_REINIT;
      EV_SINGULAR:  return REG_CNT_SING;
      EV_SLIP:      return REG_CNT_SLIP;
      EV_UNLOCK:    return REG_CNT_UNLOCK;
      EV_WRONG:     return REG_CNT_WRONG;
      default:      return '0;
    endcase
  endfunction

  // Clears every flag and counter, then enables only this event onto irq_o
  task automatic arm_event(input int unsigned event_bit);
    wr(REG_EVENT, 32'hFFFF_FFFF);
    for (logic [APB_ADDR_W-1:0] a = REG_CNT_RSAT; a <= REG_CNT_ZSAT; a += 4) wr(a, 32'h0);
    wr(REG_EVENT_MASK, 32'h1 << event_bit);
    wait_clocks(2);
    check(irq === 1'b0, $sformatf("irq_o high after arming event %0d", event_bit));
  endtask

  // The flag is set, irq_o follows it through the mask, its counter has
  // counted the directed events, and both clear as specified
  task automatic check_event(input int unsigned event_bit, input int unsigned min_count,
                             input string what);
    logic [31:0] data;
    logic [APB_ADDR_W-1:0] counter = counter_of(event_bit);

    rd(REG_EVENT, data);
    check(data[event_bit] === 1'b1, {what, ": flag not set"});
    check(irq === 1'b1, {what, ": irq_o low with the flag set and enabled"});
    wr(REG_EVENT_MASK, ~(32'h1 << event_bit) & 32'h001F_FFFF);
    wait_clocks(1);
    if ((data & ~(32'h1 << event_bit) & 32'h001F_FFFF) == 0) begin
      check(irq === 1'b0, {what, ": irq_o high with its flag masked"});
    end
    if (counter != '0) begin
      rd(counter, data);
      check(data >= min_count, $sformatf("%s: counter %0d below %0d", what, data, min_count));
      wr(counter, 32'hFFFF_FFFF, 4'h8);
      expect_reg(counter, 32'h0, '1, {what, ": counter after a one-byte write"});
    end
    wr(REG_EVENT, 32'h1 << event_bit);
    rd(REG_EVENT, data);
    check(data[event_bit] === 1'b0 || event_bit == EV_SEQ, {what, ": flag after W1C"});
  endtask

  // ===========================================================================
  // events
  // ===========================================================================

  // One directed stimulus per event that the slice can be driven to from
  // its ports alone; the pilot, rotation and cancellation events are
  // driven by the pilot and acquisition tests
  task automatic test_events();
    int unsigned centre = (T - 1) / 2;
    logic [31:0] data;

    start_test();
    quiet_slice(1);

    // RSAT: full-scale negative input at unity gain, before any AGC window
    wr(REG_CTRL, 32'h0);
    arm_event(EV_RSAT);
    u_src.amplitude = 128;
    send_blocks(8);
    u_src.amplitude = 48;
    wait_clocks(12);
    check_event(EV_RSAT, 1, "RSAT");
    wr(REG_CTRL, 32'h4);

    // COMMIT and GAIN_RANGE: a commit that moves MU_CMA from 9 to 7
    arm_event(EV_COMMIT);
    wr(REG_ADAPT, 32'h7);
    commit_next();
    send_blocks(FRAME_BLOCKS);
    wait_clocks(4);
    check_event(EV_COMMIT, 1, "COMMIT");
    check_event(EV_GAIN_RANGE, 0, "GAIN_RANGE");
    expect_reg(REG_STATUS, 32'h10, 32'h10, "STATUS.GAIN_RANGE");
    wr(REG_ADAPT, 32'h9);
    commit_next();
    send_blocks(FRAME_BLOCKS);

    // LOAD, XSAT and ZSAT: a staged set at full scale on every tap
    arm_event(EV_LOAD);
    for (int i = 0; i < COEF_WORDS; i++) wr(REG_COEF_STAGE + 12'(4 * i), 32'h07FF_07FF);
    wr(REG_COEF_CMD, 32'h1);
    wait_clocks(4);
    check_event(EV_LOAD, 1, "LOAD");
    arm_event(EV_XSAT);
    u_src.constant_sample = 40;
    send_blocks(8);
    u_src.constant_sample = 0;
    wait_clocks(L);
    check_event(EV_XSAT, 1, "XSAT");
    rd(REG_EVENT, data);
    note($sformatf("ZSAT flag %0d after full-scale X", data[EV_ZSAT]));
    if (data[EV_ZSAT]) check_event(EV_ZSAT, 1, "ZSAT");

    // Identity again
    for (int i = 0; i < COEF_WORDS; i++) wr(REG_COEF_STAGE + 12'(4 * i), identity_word(T, i));
    wr(REG_COEF_CMD, 32'h1);

    // FAST_LOSS, LOS_SET and LOS_CLEAR: low blocks, then good ones
    arm_event(EV_FAST_LOSS);
    u_src.amplitude = 0;
    send_blocks(300);
    wait_clocks(8);
    check_event(EV_FAST_LOSS, 1, "FAST_LOSS");
    check_event(EV_LOS_SET, 1, "LOS_SET");
    arm_event(EV_LOS_CLEAR);
    u_src.amplitude = 48;
    send_blocks(80);
    wait_clocks(8);
    check_event(EV_LOS_CLEAR, 0, "LOS_CLEAR");

    // FLS_DONE: a software search of 16 pairs
    arm_event(EV_FLS_DONE);
    wr(REG_FLS, 32'h0100_0010);
    commit_next();
    send_blocks(FRAME_BLOCKS);
    wr(REG_FLS_CMD, 32'h1);
    expect_reg(REG_FLS_CMD, 32'h1, 32'h1, "search running");
    send_blocks(64);
    wait_clocks(L);
    expect_reg(REG_FLS_CMD, 32'h0, 32'h1, "search done");
    check_event(EV_FLS_DONE, 0, "FLS_DONE");

    // SEQ, SINGULAR, REINIT and ACC_SAT: adaptation from a rank-one set at
    // the largest gain, after a soft reset
    arm_event(EV_SINGULAR);
    for (int i = 0; i < COEF_WORDS; i++) begin
      int unsigned row_col = i / T;
      wr(REG_COEF_STAGE + 12'(4 * i),
         ((row_col == 0 || row_col == 2) && i % T == centre) ? 32'h0000_0400 : 32'h0);
    end
    wr(REG_ADAPT, 32'h2);
    commit_next();
    send_blocks(FRAME_BLOCKS);
    wr(REG_CTRL, 32'hF);
    wait_clocks(4);
    wr(REG_CTRL, 32'hE);
    // Four low checks, then the centring of row 0, which waits at most two
    // evaluations of the tap monitor
    send_blocks(4 * (SING_DECIDE_CLOCKS + 1) + 2 * (TAP_WRITE_CLOCKS + 1) + 16);
    wait_clocks(L);
    check_event(EV_SINGULAR, 1, "SINGULAR");
    check_event(EV_REINIT, 1, "REINIT");
    check_event(EV_SEQ, 2, "SEQ");
    rd(REG_EVENT, data);
    if (!data[EV_ACC_SAT]) begin
      u_src.amplitude = 100;
      send_blocks(2000);
      u_src.amplitude = 48;
    end
    check_event(EV_ACC_SAT, 1, "ACC_SAT");
    drain();
  endtask

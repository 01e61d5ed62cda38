// =============================================================================
// wsc_tb_tests_sing.svh: singularity check on well-conditioned sets
// =============================================================================

  // ===========================================================================
  // Helpers
  // ===========================================================================

  localparam int unsigned SING_PERIOD = SING_DECIDE_CLOCKS + 1;
  localparam logic [31:0] SING_EVENTS = (32'h1 << EV_SINGULAR) | (32'h1 << EV_REINIT);
  localparam logic [31:0] STATUS_FAST_LOSS = 32'h0000_0001;
  localparam logic [31:0] STATUS_LOS = 32'h0000_0002;
  localparam logic [31:0] STATUS_REINIT_PEND = 32'h0000_0080;
  localparam logic [31:0] STATUS_ERR_MODE = 32'h000C_0000;

  // Clock 1 is the first clock after rst_ni rises
  longint unsigned sing_clock_one = 0;

  // First clock with irq_o high while the watch is on
  bit              sing_watch = 1'b0;
  longint unsigned sing_irq_clock = 0;

  always @(negedge clk) begin
    if (sing_watch && irq === 1'b1 && sing_irq_clock == 0) sing_irq_clock = cycle;
  end

  // Results of the steps of the check on a coefficient set
  typedef struct {
    int     shift;
    longint det_re;
    longint det_im;
    longint dr_re;
    longint dr_im;
    longint p0;
    longint p1;
    longint q;
    longint det_power;
    longint limit;
    bit     low;
  } sing_steps_t;

  function automatic longint sing_round(input longint value, input int unsigned bits);
    if (bits == 0) return value;
    return (value + (longint'(1) <<< (bits - 1))) >>> bits;
  endfunction

  function automatic int sing_msb(input longint value);
    int top = -1;
    for (int b = 0; b < 63; b++) if (value[b]) top = b;
    return top;
  endfunction

  // The steps of the check on the tap sums of a set of 4T words, exact
  function automatic sing_steps_t sing_steps(input logic [31:0] words[],
                                             input int unsigned fraction);
    sing_steps_t steps;
    longint      re[4];
    longint      im[4];
    longint      mask = 0;
    longint      power[2];

    // Tap sums and their common scale
    for (int e = 0; e < 4; e++) begin
      re[e] = 0;
      im[e] = 0;
      for (int t = 0; t < T; t++) begin
        re[e] += longint'(coef_field(words[e*T+t][11:0]));
        im[e] += longint'(coef_field(words[e*T+t][27:16]));
      end
      mask |= (re[e] < 0) ? -re[e] : re[e];
      mask |= (im[e] < 0) ? -im[e] : im[e];
    end
    steps.shift = (mask == 0) ? 0 : sing_msb(mask) - 10;
    for (int e = 0; e < 4; e++) begin
      if (steps.shift <= 0) begin
        re[e] = re[e] <<< -steps.shift;
        im[e] = im[e] <<< -steps.shift;
      end else begin
        re[e] = (re[e] < 0) ? -((-re[e]) >>> steps.shift) : re[e] >>> steps.shift;
        im[e] = (im[e] < 0) ? -((-im[e]) >>> steps.shift) : im[e] >>> steps.shift;
      end
    end

    // Determinant and row powers
    steps.det_re = re[0] * re[3] - im[0] * im[3] - (re[1] * re[2] - im[1] * im[2]);
    steps.det_im = re[0] * im[3] + im[0] * re[3] - (re[1] * im[2] + im[1] * re[2]);
    power[0] = re[0] * re[0] + im[0] * im[0] + re[1] * re[1] + im[1] * im[1];
    power[1] = re[2] * re[2] + im[2] * im[2] + re[3] * re[3] + im[3] * im[3];

    // Roundings and the compare
    steps.dr_re = sing_round(steps.det_re, 8);
    steps.dr_im = sing_round(steps.det_im, 8);
    steps.p0 = sing_round(power[0], 9);
    steps.p1 = sing_round(power[1], 9);
    steps.det_power = steps.dr_re * steps.dr_re + steps.dr_im * steps.dr_im;
    steps.q = sing_round(steps.p0 * steps.p1, 15);
    steps.limit = longint'(fraction) * steps.q * 512;
    steps.low = steps.det_power <= steps.limit;
    return steps;
  endfunction

  function automatic string complex_text(input longint re, input longint im);
    return $sformatf("%0d%s%0dj", re, (im < 0) ? "-" : "+", (im < 0) ? -im : im);
  endfunction

  function automatic string sing_steps_text(input sing_steps_t steps);
    return $sformatf(
        "d %0d, det %s, dr %s, p0 %0d, p1 %0d, q %0d, D %0d against FRACTION*q*512 %0d: %s",
        steps.shift, complex_text(steps.det_re, steps.det_im),
        complex_text(steps.dr_re, steps.dr_im), steps.p0, steps.p1, steps.q, steps.det_power,
        steps.limit, steps.low ? "low" : "not low");
  endfunction

  // Staging window with the given centre taps of M00, M01, M10 and M11 and
  // every other word zero
  function automatic void centre_set(input logic [31:0] centre[4], output logic [31:0] words[]);
    words = new[COEF_WORDS];
    foreach (words[i]) words[i] = ((i % T) == (T - 1) / 2) ? centre[i/T] : 32'h0;
  endfunction

  // Hard reset, then the writes back to back with their access phases in
  // clocks 1, 3, 5 and so on, and the input valid from clock 1 when asked
  task automatic sing_reset_writes(input logic [APB_ADDR_W-1:0] addrs[],
                                   input logic [31:0] values[], input bit input_on);
    logic [31:0] data;
    logic        err;
    @(posedge clk);
    #2 rst_ni = 1'b0;
    repeat (3) @(posedge clk);
    sing_clock_one = cycle + 1;
    fork
      begin
        @(negedge clk);
        if (input_on) u_src.set_gap(GAP_NONE);
        @(posedge clk);
        rst_ni <= 1'b1;
      end
      apb.transfer_now(1'b1, addrs[0], values[0], 4'hF, data, err);
    join
    check(err === 1'b0, "APB write in clock 1 failed");
    for (int i = 1; i < addrs.size(); i++) wr(addrs[i], values[i]);
  endtask

  // Clock of the given number counted from clock 1
  function automatic longint unsigned sing_clock(input longint unsigned number);
    return sing_clock_one + number - 1;
  endfunction

  // Names the event behind an interrupt of the watch, if any
  task automatic sing_watch_report(input string what);
    logic [31:0] data;
    if (sing_irq_clock == 0) return;
    rd(REG_EVENT, data);
    fail($sformatf("%s: SINGULAR or REINIT event in bench clock %0d (EVENT 0x%08h)", what,
                   sing_irq_clock - 1, data));
  endtask

  // ===========================================================================
  // sing_unitary
  // ===========================================================================

  // A unitary set of components 1800 staged and loaded on the centre tap,
  // with a zero input in every clock, so the sequencer holds SEQ_CMA with
  // adaptation on and a zero gradient. Rows orthogonal and of equal power
  // give a ratio of one, so no check may find the set low. The load falls
  // eight clocks before the boundary at which the commits apply (clock 121
  // at S = 16, 505 at S = 4). Until that boundary the reset LOS threshold
  // holds fast loss on the zero input, and at S = 4 also LOS, so the checks
  // of the new set start once the signal is declared good again. The window
  // is counted from the first STATUS read that shows them running.
  localparam int unsigned UNITARY_CHECKS = 16;

  task automatic test_sing_unitary();
    logic [31:0]     centre      [4] = '{32'h0708_0708, 32'h08F8_0708, 32'h08F8_08F8, 32'h08F8_0708};
    logic [31:0]     words       [];
    logic [31:0]     bank        [];
    logic [31:0]     status;
    logic [31:0]     data;
    logic [31:0]     sing_reg;
    logic            err;
    longint unsigned load_clock;
    longint unsigned read_clock;
    longint unsigned first_running = 0;
    longint unsigned last_clock;
    longint unsigned left_clock = 0;
    sing_steps_t     steps;
    bit              running;

    u_src.amplitude = 0;
    centre_set(centre, words);
    sing_reset_writes('{REG_CTRL, REG_FREQ, REG_LOS, REG_ACQ_CMA, REG_COMMIT, REG_ADAPT, REG_COMMIT},
                      '{32'h2, 32'h4640, 32'h0, 32'h0100_FFFF, 32'h1, 32'hC, 32'h1}, 1'b1);
    note($sformatf("clock 1 is bench clock %0d", sing_clock_one));
    wr(REG_EVENT_MASK, SING_EVENTS);
    for (int e = 0; e < 4; e++) wr(REG_COEF_STAGE + 12'(4 * (e * T + (T - 1) / 2)), centre[e]);
    rd(REG_SING, sing_reg);
    check_eq("SING at reset", sing_reg, 32'h0000_1420);
    steps = sing_steps(words, sing_reg[7:0]);
    note($sformatf("spec steps on the staged set: %s", sing_steps_text(steps)));
    check(!steps.low, "the steps of the check find the unitary set low");

    // Load
    load_clock = sing_clock(FRAME_BLOCKS - 7);
    sing_irq_clock = 0;
    sing_watch = 1'b1;
    wait_until_clock(load_clock - 1);
    apb.transfer_now(1'b1, REG_COEF_CMD, 32'h1, 4'hF, data, err);
    check(err === 1'b0, "COEF_CMD write failed");

    // STATUS in every other clock: the checks run once the sequencer is in
    // SEQ_CMA with the new epoch, the error CMA and neither fast loss nor LOS
    last_clock = load_clock + 8 * FRAME_BLOCKS;
    do begin
      rd(REG_STATUS, status);
      read_clock = cycle - 1;
      running = (status & STATUS_SEQ_MASK) == seq_field(SEQ_CMA) &&
          status[11:8] == 4'd1 && (status & STATUS_ERR_MODE) == (32'(ERR_CMA) << 18) &&
          (status & (STATUS_FAST_LOSS | STATUS_LOS | STATUS_REINIT_PEND)) == 0;
      if (running && first_running == 0) begin
        first_running = read_clock;
        last_clock = first_running + UNITARY_CHECKS * SING_PERIOD;
        note($sformatf("checks of the loaded set running by clock %0d",
                       first_running - sing_clock_one + 1));
      end
      if (!running && first_running != 0 && left_clock == 0) begin
        left_clock = read_clock;
        fail($sformatf("checks stopped in clock %0d, STATUS 0x%08h",
                       read_clock - sing_clock_one + 1, status));
      end
    end while (read_clock < last_clock);
    sing_watch = 1'b0;
    check(first_running != 0, "the checks of the loaded set never ran");
    note($sformatf({"load in clock %0d, checks running from clock %0d to %0d (STATUS read",
                    " every other clock), at least %0d decisions"},
                   load_clock - sing_clock_one + 1, first_running - sing_clock_one + 1,
                   read_clock - sing_clock_one + 1,
                   (read_clock - first_running - SING_DECIDE_CLOCKS) / SING_PERIOD + 1));
    sing_watch_report("unitary set");

    // No declaration, no re-initialization, the set unchanged
    expect_reg(REG_EVENT, 32'h0, SING_EVENTS, "no SINGULAR or REINIT flag");
    expect_reg(REG_CNT_SING, 32'h0, '1, "CNT_SING");
    expect_reg(REG_CNT_REINIT, 32'h0, '1, "CNT_REINIT");
    expect_reg(REG_CNT_LOAD, 32'h1, '1, "CNT_LOAD");
    expect_reg(REG_STATUS, seq_field(SEQ_CMA) | (32'h1 << STATUS_EPOCH_SHIFT),
               STATUS_SEQ_MASK | STATUS_REINIT_PEND | 32'h0000_0F00, "SEQ_CMA at the load epoch");
    rd(REG_CNT_FLOSS, data);
    note($sformatf("CNT_FLOSS %0d", data));
    rd(REG_CNT_LOS, data);
    note($sformatf("CNT_LOS %0d", data));
    snapshot_set(bank);
    foreach (bank[i]) check_eq($sformatf("bank word %0d", i), bank[i], words[i]);
    finish_test();
  endtask

  // ===========================================================================
  // sing_track
  // ===========================================================================

  // QPSK with pilots through the unitary channel
  // J = [[(1+j)/2, (1+j)/2], [(-1+j)/2, (1-j)/2]], with the inverse J^H at
  // 1.75 of unity loaded on the centre tap. The writes come before the
  // first block, so the commits apply at block 0, and the input starts in
  // the clock after the load is written, with 0.5 LSB of noise per
  // component. Where the reset LOS threshold allows it (TARGET 180 at
  // S = 4), the input has a mean power of TARGET per sample, so the AGC
  // gain starts at its operating point. The TARGET of 36 at S = 16 lies
  // below that threshold of 64, so there the input keeps the emulator's rms
  // of 32 and the gain settles from unity through the whole window, with
  // the tap sums rising over a range of scales of the check. From the entry
  // to SEQ_TRACK the slice must hold that state for TRACK_BLOCKS blocks
  // back to back, some 250 checks, with no singularity, no
  // re-initialization and clean frames.
  localparam int unsigned TRACK_BLOCKS = 8192;
  localparam int unsigned LOS_THRESH_RESET = 64;

  task automatic test_sing_track();
    logic [31:0]     centre        [4] = '{32'h0C80_0380, 32'h0C80_0C80, 32'h0C80_0380, 32'h0380_0380};
    logic [31:0]     words         [];
    logic [31:0]     bank          [];
    logic [31:0]     status;
    logic [31:0]     moves;
    logic [31:0]     unlocks;
    logic [31:0]     singular;
    logic [31:0]     reinits;
    logic [31:0]     data;
    int unsigned     target = (S == 4) ? 180 : 36;
    real             rms = (target > LOS_THRESH_RESET) ? $sqrt(real'(target)) : 32.0;
    real             signal_power;
    real             ratio;
    real             noise;
    longint unsigned track_clock;
    longint unsigned left_clock = 0;
    longint unsigned end_blocks;
    sing_steps_t     steps;
    link_t           link;

    start_test();
    centre_set(centre, words);
    wr(REG_CTRL, 32'h6);
    wr(REG_FREQ, 32'h4640);
    wr(REG_FORMAT, 32'h0);
    wr(REG_AGC, 32'h0032_0000 | 32'(target));
    wr(REG_FLS, 32'h0);
    wr(REG_ACQ_CMA, 32'h0002_0002);
    commit_next();
    wr(REG_ACQ_DPC, 32'h0002_0002);
    wr(REG_ACQ_HUNT, 32'h0042_FFFF);
    commit_next();
    wr(REG_EVENT_MASK, SING_EVENTS);
    for (int e = 0; e < 4; e++) wr(REG_COEF_STAGE + 12'(4 * (e * T + (T - 1) / 2)), centre[e]);
    steps = sing_steps(words, 32);
    note($sformatf("spec steps on the staged set: %s", sing_steps_text(steps)));

    // The channel, with the noise set from the scale of the noiseless signal
    link        = link_default();
    link.format = 0;
    link.jones  = 5;
    link.gaps   = GAP_IDLE;
    link_start(link);
    wsc_chan_config(link_chan, "jones_00_re", 0.5);
    wsc_chan_config(link_chan, "jones_00_im", 0.5);
    wsc_chan_config(link_chan, "jones_01_re", 0.5);
    wsc_chan_config(link_chan, "jones_01_im", 0.5);
    wsc_chan_config(link_chan, "jones_10_re", -0.5);
    wsc_chan_config(link_chan, "jones_10_im", 0.5);
    wsc_chan_config(link_chan, "jones_11_re", 0.5);
    wsc_chan_config(link_chan, "jones_11_im", -0.5);
    wsc_chan_config(link_chan, "rms", rms);
    signal_power = $pow(rms / wsc_chan_stat(link_chan, "scale"), 2.0);
    ratio = 2.0 * $pow(0.5 / rms, 2.0);
    noise = signal_power * ratio / (1.0 - ratio);
    wsc_chan_config(link_chan, "snr_db", -10.0 * $log10(noise));
    note($sformatf("Es/N0 %.2f dB for 0.5 LSB of noise per component at an rms of %.2f",
                   -10.0 * $log10(noise), rms));
    wr(REG_COEF_CMD, 32'h1);
    source_gap(GAP_NONE);

    // Acquisition
    wait_seq(SEQ_TRACK, 64 * FRAME_BLOCKS, "acquisition");
    track_clock = cycle;
    rd(REG_CNT_SEQ, moves);
    rd(REG_CNT_UNLOCK, unlocks);
    rd(REG_CNT_SING, singular);
    rd(REG_CNT_REINIT, reinits);
    wr(REG_EVENT, SING_EVENTS);
    sing_irq_clock = 0;
    sing_watch = 1'b1;
    note($sformatf({"SEQ_TRACK by clock %0d after %0d blocks, %0d sequencer moves, %0d",
                    " singularities and %0d re-initializations in acquisition"},
                   track_clock, u_src.blocks_sent, moves, singular, reinits));
    wsc_chan_config(link_chan, "align_after",
                    wsc_chan_stat(link_chan, "blocks_out") * real'(S) + 512.0);

    // Tracking: STATUS every four blocks
    end_blocks = u_src.blocks_sent + TRACK_BLOCKS;
    while (u_src.blocks_sent < end_blocks) begin
      wait_blocks(4);
      @(posedge clk);
      rd(REG_STATUS, status);
      if ((status & STATUS_SEQ_MASK) != seq_field(SEQ_TRACK) && left_clock == 0) begin
        left_clock = cycle - 1;
        fail($sformatf("left SEQ_TRACK by clock %0d, %0d clocks after entering it (STATUS 0x%08h)",
                       left_clock, left_clock - track_clock, status));
      end
      check((status & (STATUS_FAST_LOSS | STATUS_LOS)) == 0, "fast loss or LOS in tracking");
    end
    sing_watch = 1'b0;
    note($sformatf("%0d clocks in SEQ_TRACK, at least %0d decisions of the check",
                   cycle - track_clock, (cycle - track_clock - SING_DECIDE_CLOCKS) / SING_PERIOD));
    sing_watch_report("tracking");

    // Counts and the set held
    expect_reg(REG_CNT_SING, singular, '1, "CNT_SING in tracking");
    expect_reg(REG_CNT_REINIT, reinits, '1, "CNT_REINIT in tracking");
    expect_reg(REG_EVENT, 32'h0, SING_EVENTS, "no SINGULAR or REINIT flag in tracking");
    expect_reg(REG_CNT_SEQ, moves, '1, "no sequencer move in tracking");
    expect_reg(REG_CNT_UNLOCK, unlocks, '1, "no loss of lock in tracking");
    rd(REG_AGC_GAIN, data);
    note($sformatf("AGC gains %0d and %0d", data[11:0], data[27:16]));
    snapshot_set(bank);
    steps = sing_steps(bank, 32);
    note($sformatf("spec steps on the bank after tracking: %s", sing_steps_text(steps)));
    check(!steps.low, "the steps of the check find the tracked set low");

    // Clean output
    check(wsc_chan_stat(link_chan, "aligned") != 0.0, "downstream model did not align");
    check(wsc_chan_stat(link_chan, "bits") > 0.0, "no bit counted");
    note($sformatf("%0.0f bit errors in %0.0f bits", wsc_chan_stat(link_chan, "bit_errors"),
                   wsc_chan_stat(link_chan, "bits")));
    check(wsc_chan_ber(link_chan) <= 1.0e-4, "BER in tracking above 1e-4");
    check(wsc_chan_stat(link_chan, "swap") == 0.0, "output X carries transmitted Y");
    link_stop();
    finish_test();
  endtask

// =============================================================================
// wsc_tb_adapt_timing.svh: loop timing, gain scaling and operation timing
// =============================================================================

// ===========================================================================
// Update timing and gain scaling
// ===========================================================================

// Gradient of one block with fixed slots
function automatic void calc_gradient(input r_block_t r, input r_block_t history, input x_block_t x,
                                      input cfg_t c, input format_e format,
                                      output longint g_re[NUM_POL][NUM_POL][T],
                                      output longint g_im[NUM_POL][NUM_POL][T]);
  for (int p = 0; p < pols; p++) begin
    for (int q = 0; q < pols; q++) begin
      for (int t = 0; t < taps; t++) begin
        g_re[p][q][t] = 0;
        g_im[p][q][t] = 0;
        for (int i = 0; i < selected; i++) begin
          int      k = int'(c.slot[i]) % S;
          err_t    e = blind_error(int'(format), c, x[p][k]);
          int      j = 2 * k + 1 - t;
          sample_t v = (j >= 0) ? r[q][j] : history[q][j+2*S];
          g_re[p][q][t] += longint'(e.re) * longint'(v.re) + longint'(e.im) * longint'(v.im);
          g_im[p][q][t] += longint'(e.im) * longint'(v.re) - longint'(e.re) * longint'(v.im);
        end
      end
    end
  end
endfunction

typedef enum int {
  GATE_NONE,
  GATE_FREEZE_AT_UPDATE,
  GATE_ADAPT_OFF_AT_UPDATE,
  GATE_FREEZE_AROUND_UPDATE,
  GATE_LOAD_AT_UPDATE,
  GATE_LOAD_IN_FLIGHT
} gate_e;

bit timing_noted = 1'b0;

// One block at the butterfly output in clock 0 on loaded accumulators, and
// the set presented with coef_load_o in the clocks after it
task automatic timing_case(input int m, input int l, input gate_e gate, input bit want_sat);
  cfg_t      c = cfg_reset(S);
  coef_set_t start;
  coef_set_t second;
  coef_set_t expected;
  r_block_t  r;
  x_block_t  x;
  longint    g_re[NUM_POL][NUM_POL][T];
  longint    g_im[NUM_POL][NUM_POL][T];
  bit        found = 1'b0;
  bit        expect_sat = 1'b0;
  int        changed = 0;
  longint unsigned x_clock;
  logic [EPOCH_W-1:0] epoch_before;
  int        load_clock;
  int        write_clock;
  int        attempts = 400;
  int        last_clock = COEF_PRESENT_CLK + 3;
  int        present_clock;
  coef_set_t want;

  c.format = FMT_QPSK;
  c.mu_cma = MU_SHIFT_W'(m);
  c.leak = LEAK_W'(l);
  for (int i = 0; i < selected; i++) c.slot[i] = 4'(rng.range(0, 15));
  c.slot_step = 4'd0;
  commit(c);
  start = random_set(400);
  load(start);
  idle(16);

  // A block whose increments are visible in the coefficients and, unless a
  // saturation is wanted, keep every accumulator inside its range
  for (int attempt = 0; attempt < attempts && !found; attempt++) begin
    int a = want_sat ? 2047 : (1 << rng.range(0, 11));
    if (a > 2047) a = 2047;
    for (int q = 0; q < pols; q++) begin
      for (int n = 0; n < samples; n++) begin
        r[q][n].re = SAMPLE_W'(rng.range(-127, 127));
        r[q][n].im = SAMPLE_W'(rng.range(-127, 127));
      end
    end
    for (int p = 0; p < pols; p++) begin
      for (int k = 0; k < symbols; k++) begin
        x[p][k].re = X_W'(rng.range(-a, a));
        x[p][k].im = X_W'(rng.range(-a, a));
      end
    end
    calc_gradient(r, r_prev, x, c, FMT_QPSK, g_re, g_im);
    expect_sat = 1'b0;
    changed = 0;
    for (int p = 0; p < pols; p++) begin
      for (int q = 0; q < pols; q++) begin
        longint row_re[] = new[taps];
        longint row_im[] = new[taps];
        for (int t = 0; t < taps; t++) begin
          row_re[t] = longint'(start[p][q][t].re) <<< ACC_TO_COEF;
          row_im[t] = longint'(start[p][q][t].im) <<< ACC_TO_COEF;
        end
        for (int t = 0; t < taps; t++) begin
          longint a_re = row_re[t];
          longint a_im = row_im[t];
          longint n_re = a_re - leak_of(drain_of(row_re, taps, t), l) +
              (g_re[p][q][t] <<< (GRAD_SHIFT_BASE - m));
          longint n_im = a_im - leak_of(drain_of(row_im, taps, t), l) +
              (g_im[p][q][t] <<< (GRAD_SHIFT_BASE - m));
          expect_sat |= clamps(n_re, ACC_W) | clamps(n_im, ACC_W);
          expected[p][q][t].re = COEF_W'(sat(rnd(sat(n_re, ACC_W), ACC_TO_COEF), COEF_W));
          expected[p][q][t].im = COEF_W'(sat(rnd(sat(n_im, ACC_W), ACC_TO_COEF), COEF_W));
          if (l == 0) begin
            changed += (expected[p][q][t].re != start[p][q][t].re);
            changed += (expected[p][q][t].im != start[p][q][t].im);
          end else begin
            changed += (rnd(g_re[p][q][t] <<< (GRAD_SHIFT_BASE - m), ACC_TO_COEF) != 0);
            changed += (rnd(g_im[p][q][t] <<< (GRAD_SHIFT_BASE - m), ACC_TO_COEF) != 0);
          end
        end
      end
    end
    found = (expect_sat == want_sat) && (changed >= 8);
  end
  check(found, $sformatf("no test block found for gain shift %0d leak %0d", m, l));

  // Block at the ingress output now, at the butterfly output five clocks on
  @(posedge clk);
  inject_r = r;
  inject_x = x;
  inject_format = FMT_QPSK;
  inject = 1'b1;
  x_clock = cycle + R_TO_X;
  epoch_before = coef_epoch;
  second = random_set(2048);
  load_clock = (gate == GATE_LOAD_AT_UPDATE) ? UPDATE_CLK_CMA : (gate == GATE_LOAD_IN_FLIGHT) ? 5 : -1;
  write_clock = -1;
  if (gate == GATE_NONE || gate == GATE_FREEZE_AROUND_UPDATE) write_clock = UPDATE_CLK_CMA;
  if (load_clock >= 0) write_clock = load_clock;

  // The increment written at the end of clock 9 is presented at clock 11,
  // a load at clock u at u + 2
  present_clock = (load_clock >= 0) ? load_clock + 2 : (write_clock >= 0) ? COEF_PRESENT_CLK : -1;
  want = (load_clock >= 0) ? second : expected;
  for (int w = 0; w < words; w++) begin
    if (want[w/(2*T)][(w/T)%2][w%T].re == -12'sd2048) want[w/(2*T)][(w/T)%2][w%T].re = -12'sd2047;
    if (want[w/(2*T)][(w/T)%2][w%T].im == -12'sd2048) want[w/(2*T)][(w/T)%2][w%T].im = -12'sd2047;
  end

  for (int d = 0; d <= last_clock; d++) begin
    wait_until_clock(x_clock + d);
    // Levels for this clock, set before its pins are driven
    freeze_q = 1'b0;
    adapt_q = 1'b1;
    if (gate == GATE_FREEZE_AT_UPDATE && d == UPDATE_CLK_CMA) freeze_q = 1'b1;
    if (gate == GATE_ADAPT_OFF_AT_UPDATE && d == UPDATE_CLK_CMA) adapt_q = 1'b0;
    if (gate == GATE_FREEZE_AROUND_UPDATE && d != UPDATE_CLK_CMA && d >= 1) freeze_q = 1'b1;
    if (load_clock >= 0 && d == load_clock - 1) begin
      stage_q = second;
      req_load = 1'b1;
    end
    @(negedge clk);
    if (d >= 1) begin
      check(coef_load === (d == present_clock),
            $sformatf("gain %0d leak %0d gate %0d: coef_load_o %0b at clock %0d after the block", m,
                      l, gate, coef_load, d));
      if (coef_load === 1'b1 && gate == GATE_NONE && !timing_noted) begin
        note($sformatf("increment of the block at clock 0 presented with coef_load_o at clock %0d",
                       d));
        timing_noted = 1'b1;
      end

      // A saturating update is reported in the clock after its write
      check(acc_sat === (expect_sat && write_clock == UPDATE_CLK_CMA && d == UPDATE_CLK_CMA + 1),
            $sformatf("gain %0d leak %0d gate %0d: acc_sat_o %0b at clock %0d after the block", m, l,
                      gate, acc_sat, d));
    end
    if (present_clock < 0 || d < present_clock) begin
      check(coef === start && coef_epoch === epoch_before,
            $sformatf("gain %0d leak %0d gate %0d: set or epoch changed at clock %0d before its strobe",
                      m, l, gate, d));
    end else begin
      for (int w = 0; w < words; w++) begin
        coef_t got = coef[w/(2*T)][(w/T)%2][w%T];
        coef_t exp = want[w/(2*T)][(w/T)%2][w%T];
        check(got === exp,
              $sformatf("gain %0d leak %0d gate %0d: word %0d at clock %0d is (%0d, %0d), expected (%0d, %0d)",
                        m, l, gate, w, d, int'(got.re), int'(got.im), int'(exp.re),
                        int'(exp.im)));
      end
      check(coef_epoch === EPOCH_W'(epoch_before + ((load_clock >= 0) ? 1 : 0)),
            $sformatf("gain %0d gate %0d: epoch %0d with the set", m, gate, coef_epoch));
    end
  end
  freeze_q = 1'b0;
  adapt_q = 1'b1;
  idle(4);
endtask

// ===========================================================================
// Coefficient operations
// ===========================================================================

// Rotation phasor, rounded half away from zero
function automatic longint rotation_cos(int angle);
  real v = 32767.0 * $cos(6.283185307179586 * real'(angle) / 1024.0);
  return (v < 0.0) ? -longint'($floor(-v + 0.5)) : longint'($floor(v + 0.5));
endfunction

function automatic longint rotation_sin(int angle);
  real v = 32767.0 * $sin(6.283185307179586 * real'(angle) / 1024.0);
  return (v < 0.0) ? -longint'($floor(-v + 0.5)) : longint'($floor(v + 0.5));
endfunction

// Accumulators of a loaded set, and the operations on them
function automatic void calc_load(input coef_set_t stage_set, output longint a_re[NUM_POL][NUM_POL][T],
                                  output longint a_im[NUM_POL][NUM_POL][T]);
  for (int p = 0; p < pols; p++) begin
    for (int q = 0; q < pols; q++) begin
      for (int t = 0; t < taps; t++) begin
        a_re[p][q][t] = sat(longint'(stage_set[p][q][t].re), COEF_W) <<< ACC_TO_COEF;
        a_im[p][q][t] = sat(longint'(stage_set[p][q][t].im), COEF_W) <<< ACC_TO_COEF;
      end
    end
  end
endfunction

function automatic void calc_reinit(inout longint a_re[NUM_POL][NUM_POL][T],
                                    inout longint a_im[NUM_POL][NUM_POL][T]);
  longint r0_re[NUM_POL][T];
  longint r0_im[NUM_POL][T];
  for (int q = 0; q < pols; q++) begin
    for (int t = 0; t < taps; t++) begin
      r0_re[q][t] = a_re[0][q][t];
      r0_im[q][t] = a_im[0][q][t];
    end
  end
  for (int t = 0; t < taps; t++) begin
    a_re[1][0][t] = sat(-r0_re[1][T-1-t], ACC_W);
    a_im[1][0][t] = r0_im[1][T-1-t];
    a_re[1][1][t] = r0_re[0][T-1-t];
    a_im[1][1][t] = sat(-r0_im[0][T-1-t], ACC_W);
  end
endfunction

function automatic void calc_rotate(input int angle, inout longint a_re[NUM_POL][NUM_POL][T],
                                    inout longint a_im[NUM_POL][NUM_POL][T]);
  longint rc = rotation_cos(angle);
  longint rs = rotation_sin(angle);
  for (int p = 0; p < pols; p++) begin
    longint sn = (p == 0) ? rs : -rs;
    for (int q = 0; q < pols; q++) begin
      for (int t = 0; t < taps; t++) begin
        longint re = a_re[p][q][t];
        longint im = a_im[p][q][t];
        a_re[p][q][t] = sat(rnd(re * rc - im * sn, 15), ACC_W);
        a_im[p][q][t] = sat(rnd(re * sn + im * rc, 15), ACC_W);
      end
    end
  end
endfunction

function automatic coef_set_t calc_coef(input longint a_re[NUM_POL][NUM_POL][T],
                                        input longint a_im[NUM_POL][NUM_POL][T]);
  coef_set_t c;
  for (int p = 0; p < pols; p++) begin
    for (int q = 0; q < pols; q++) begin
      for (int t = 0; t < taps; t++) begin
        c[p][q][t].re = COEF_W'(sat(rnd(a_re[p][q][t], ACC_TO_COEF), COEF_W));
        c[p][q][t].im = COEF_W'(sat(rnd(a_im[p][q][t], ACC_TO_COEF), COEF_W));
      end
    end
  end
  return c;
endfunction

typedef enum int {
  FOLLOW_NONE,
  FOLLOW_REINIT,
  FOLLOW_ROTATE,
  FOLLOW_LOAD
} follow_e;

// One operation on a loaded set, and optionally a second request while a
// rotation writes its taps. The acknowledges, strobes, sets and epochs are
// checked clock by clock.
task automatic op_case(input coef_op_e kind, input int angle, input follow_e follow,
                       input int follow_at);
  coef_set_t start = random_set(2048);
  coef_set_t second = random_set(2048);
  coef_set_t start_coef;
  coef_set_t want_first;
  coef_set_t want_second;
  longint    a_re[NUM_POL][NUM_POL][T];
  longint    a_im[NUM_POL][NUM_POL][T];
  longint unsigned u;
  logic [EPOCH_W-1:0] epoch0;
  int        first_present;
  int        first_strobe;
  int        second_ack = -1;
  int        second_present = -1;
  int        last_clock = 2 * ROT_BUSY + 6;
  int        second_angle = rng.range(0, 1023);
  coef_op_e  second_kind = OP_NONE;
  bit        in_rotation;
  string     what;

  what = $sformatf("operation %0d angle %0d follow %0d at u+%0d", kind, angle, follow, follow_at);
  in_rotation = (kind == OP_ROTATE) && (follow_at <= int'(ROT_BUSY));

  // Sets expected after the first operation and after the second one
  calc_load(start, a_re, a_im);
  start_coef = calc_coef(a_re, a_im);
  case (kind)
    OP_REINIT: calc_reinit(a_re, a_im);
    OP_ROTATE: calc_rotate(angle, a_re, a_im);
    default:   calc_load(second, a_re, a_im);
  endcase
  want_first = calc_coef(a_re, a_im);
  first_present = (kind == OP_ROTATE) ? ROT_BUSY + 2 : 2;
  case (follow)
    FOLLOW_REINIT: begin
      second_kind = OP_REINIT;
      calc_reinit(a_re, a_im);
    end
    FOLLOW_ROTATE: begin
      second_kind = OP_ROTATE;
      calc_rotate(second_angle, a_re, a_im);
    end
    FOLLOW_LOAD: begin
      second_kind = OP_LOAD;
      calc_load(second, a_re, a_im);
    end
    default: second_kind = OP_NONE;
  endcase
  want_second = calc_coef(a_re, a_im);

  // A load is applied at once and abandons a rotation in progress. The
  // other requests wait until the rotation has written its last tap.
  if (second_kind == OP_LOAD) begin
    second_ack = follow_at;
    if (in_rotation) first_present = -1;
  end else if (second_kind != OP_NONE) begin
    second_ack = in_rotation ? ROT_BUSY + 1 : follow_at;
  end
  if (second_kind != OP_NONE) begin
    second_present = second_ack + ((second_kind == OP_ROTATE) ? ROT_BUSY + 2 : 2);
  end
  first_strobe = (first_present >= 0) ? first_present : second_present;

  load(start);
  idle(6);
  epoch0 = coef_epoch;

  // Request in the clock before u, so that it is pending in u
  @(posedge clk);
  case (kind)
    OP_REINIT: req_reinit = 1'b1;
    OP_ROTATE: begin
      req_rotate = 1'b1;
      req_angle = angle;
    end
    default: begin
      stage_q = second;
      req_load = 1'b1;
    end
  endcase
  u = cycle + 1;

  for (int d = 0; d <= last_clock; d++) begin
    coef_op_e expect_ack;
    bit       expect_load;
    wait_until_clock(u + d);
    if (second_kind != OP_NONE && d == follow_at - 1) begin
      case (second_kind)
        OP_REINIT: req_reinit = 1'b1;
        OP_ROTATE: begin
          req_rotate = 1'b1;
          req_angle = second_angle;
        end
        default: begin
          stage_q = second;
          req_load = 1'b1;
        end
      endcase
    end
    @(negedge clk);
    expect_ack = (d == 0) ? kind : (d == second_ack) ? second_kind : OP_NONE;
    expect_load = (d == first_present) || (d == second_present);
    check(op_ack === expect_ack, $sformatf("%s: op_ack %0d at u+%0d, expected %0d", what, op_ack, d,
                                           expect_ack));
    check(coef_load === expect_load, $sformatf("%s: coef_load_o %0b at u+%0d", what, coef_load, d));
    if (d < first_strobe) begin
      check(coef === start_coef && coef_epoch === epoch0,
            $sformatf("%s: set or epoch changed at u+%0d before its strobe", what, d));
    end
    if (d == first_present) begin
      check(coef === want_first, $sformatf("%s: set at u+%0d is not the expected set", what, d));
      check(coef_epoch === EPOCH_W'(epoch0 + 1), $sformatf("%s: epoch %0d at u+%0d", what,
                                                           coef_epoch, d));
    end
    if (d == second_present) begin
      check(coef === want_second, $sformatf("%s: second set at u+%0d is not the expected set",
                                            what, d));
      check(coef_epoch === EPOCH_W'(epoch0 + 2), $sformatf("%s: epoch %0d at u+%0d", what,
                                                           coef_epoch, d));
    end
  end
  idle(4);
endtask

// ===========================================================================
// Test
// ===========================================================================

// Cases of the timing test, each task called from one place so that the
// simulator expands its body once
task automatic test_loop_timing();
  int       gains[16] = '{2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 6, 8, 10, 12, 2};
  int       leaks[16] = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 3, 13, 26, 0};
  gate_e    gates[5] = '{GATE_FREEZE_AT_UPDATE, GATE_ADAPT_OFF_AT_UPDATE, GATE_FREEZE_AROUND_UPDATE,
                         GATE_LOAD_AT_UPDATE, GATE_LOAD_IN_FLIGHT};
  coef_op_e kinds[17];
  int       angles[17];
  follow_e  follows[17];
  int       follow_ats[17];
  int       gain_cases = 16;
  int       gate_cases = 5;
  int       op_cases = 17;

  for (int n = 0; n < op_cases; n++) begin
    kinds[n] = OP_ROTATE;
    angles[n] = rng.range(0, 1023);
    follows[n] = FOLLOW_NONE;
    follow_ats[n] = 0;
  end
  kinds[0] = OP_LOAD;
  kinds[1] = OP_REINIT;
  angles[2] = 128;
  angles[3] = 896;
  angles[4] = 0;
  angles[5] = 256;
  follows[8] = FOLLOW_REINIT;
  follow_ats[8] = 1;
  follows[9] = FOLLOW_REINIT;
  follow_ats[9] = ROT_BUSY;
  follows[10] = FOLLOW_REINIT;
  follow_ats[10] = ROT_BUSY + 1;
  follows[11] = FOLLOW_ROTATE;
  follow_ats[11] = rng.range(1, ROT_BUSY);
  follows[12] = FOLLOW_LOAD;
  follow_ats[12] = 1;
  follows[13] = FOLLOW_LOAD;
  follow_ats[13] = rng.range(2, ROT_BUSY);
  follows[14] = FOLLOW_LOAD;
  follow_ats[14] = ROT_BUSY + 1;
  kinds[15] = OP_REINIT;
  follows[15] = FOLLOW_ROTATE;
  follow_ats[15] = 1;
  kinds[16] = OP_LOAD;
  follows[16] = FOLLOW_REINIT;
  follow_ats[16] = 1;

  start_test();
  adapt_toggle = 0;
  freeze_toggle = 0;
  adapt_q = 1'b1;
  freeze_q = 1'b0;
  valid_num = 0;
  burst_on = 0;

  // Every gain shift, leakage, and a saturating update
  for (int n = 0; n < gain_cases + gate_cases; n++) begin
    if (n < gain_cases) timing_case(gains[n], leaks[n], GATE_NONE, n == gain_cases - 1);
    else timing_case(10, 0, gates[n-gain_cases], 1'b0);
  end

  // Operations alone and during a rotation, with updates off
  adapt_q = 1'b0;
  for (int n = 0; n < op_cases; n++) op_case(kinds[n], angles[n], follows[n], follow_ats[n]);
  adapt_q = 1'b1;
endtask

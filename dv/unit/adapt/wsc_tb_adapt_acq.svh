// =============================================================================
// wsc_tb_adapt_acq.svh: acquisition and tracking tests of the adaptation loop
// =============================================================================

// ===========================================================================
// Measurements on the butterfly output
// ===========================================================================

// Differential phase of the two outputs modulo a quarter turn, from the
// fourth power of X1*conj(X2) over the pairs whose symbols both sit on a
// diagonal of the constellation (QPSK, the inner and outer 16-QAM rings)
real    diff_sum_re = 0.0;
real    diff_sum_im = 0.0;
longint diff_pairs = 0;
bit     diff_on = 1'b0;

// Constant-modulus cost: mean of (|X|^2 / 16384 - modulus)^2
real    cost_sum = 0.0;
longint cost_symbols = 0;

function automatic int nearest_ring(int format, longint power);
  int     best = 0;
  longint best_mag = -1;
  for (int h = 0; h < ring_count(format); h++) begin
    longint d = longint'(cfg_q.ring_power[ring_base(format) + h]) - power;
    longint mag = (d < 0) ? -d : d;
    if (best_mag < 0 || mag < best_mag) begin
      best = h;
      best_mag = mag;
    end
  end
  return best;
endfunction

function automatic bit on_diagonal(int format, xsym_t x);
  longint power = longint'(x.re) * x.re + longint'(x.im) * x.im;
  int     h = nearest_ring(format, power);
  if (format == 0) return 1'b1;
  if (format == 1) return h != 1;
  return h == 0 || h == 5;
endfunction

always @(negedge clk) begin : measure
  int     f;
  xsym_t  a;
  xsym_t  b;
  real    re;
  real    im;
  real    m;
  real    r2;
  real    i2;
  longint pa;
  if (rst_ni && diff_on && x_valid === 1'b1 && !clear) begin
    f = int'(x_tag.tag.format);
    for (int k = 0; k < symbols; k++) begin
      a = x_sym[0][k];
      b = x_sym[1][k];
      re = real'(a.re) * real'(b.re) + real'(a.im) * real'(b.im);
      im = real'(a.im) * real'(b.re) - real'(a.re) * real'(b.im);
      m = $sqrt(re * re + im * im);
      pa = longint'(a.re) * a.re + longint'(a.im) * a.im;
      cost_sum += (real'(pa) / 16384.0 - 1.0) * (real'(pa) / 16384.0 - 1.0);
      cost_symbols++;
      if (m > 100.0 && on_diagonal(f, a) && on_diagonal(f, b)) begin
        re = re / m;
        im = im / m;
        r2 = re * re - im * im;
        i2 = 2.0 * re * im;
        diff_sum_re += r2 * r2 - i2 * i2;
        diff_sum_im += 2.0 * r2 * i2;
        diff_pairs++;
      end
    end
  end
end

task automatic measure_start();
  diff_sum_re = 0.0;
  diff_sum_im = 0.0;
  diff_pairs = 0;
  cost_sum = 0.0;
  cost_symbols = 0;
  diff_on = 1'b1;
endtask

// Residual differential phase in radians, in [-pi/4, pi/4)
function automatic real measured_diff();
  return $atan2(diff_sum_im, diff_sum_re) / 4.0;
endfunction

function automatic real measured_cost();
  return (cost_symbols == 0) ? 1.0e9 : cost_sum / real'(cost_symbols);
endfunction

// ===========================================================================
// Loop latencies of the DPC and MDDA paths
// ===========================================================================

// One block at the butterfly output in clock 0 after a quiet spell; returns
// the loop latency, the clock of the first block at the ingress output that
// is filtered with a changed set, or -1
task automatic loop_latency(input x_block_t x, input r_block_t r, input format_e format,
                            output int latency);
  coef_set_t       set_before;
  longint unsigned x_clock;
  idle(30);
  set_before = bank;
  @(posedge clk);
  inject_r = r;
  inject_x = x;
  inject_format = format;
  inject = 1'b1;
  x_clock = cycle + R_TO_X;
  latency = -1;
  for (int d = 0; d < 24 && latency < 0; d++) begin
    wait_until_clock(x_clock + d);
    @(negedge clk);
    // The bank takes the set at the end of this clock and filters the
    // block of the next clock with it
    if (coef_load === 1'b1 && coef !== set_before) latency = d + 1;
  end
  idle(10);
endtask

function automatic x_block_t constant_x(xsym_t a, xsym_t b);
  x_block_t x;
  for (int k = 0; k < symbols; k++) begin
    x[0][k] = a;
    x[1][k] = b;
  end
  return x;
endfunction

function automatic r_block_t constant_r(sample_t v);
  r_block_t r;
  for (int q = 0; q < pols; q++) begin
    for (int n = 0; n < samples; n++) r[q][n] = v;
  end
  return r;
endfunction

// ===========================================================================
// Channel set-up
// ===========================================================================

task automatic channel(input format_e format, input real angle, input real phase,
                       input real differential, input real noise);
  cfg_t c = cfg_q;
  c.format = format;
  commit(c);
  r_mode = R_SYMBOLS;
  x_mode = X_FILTERED;
  r_even = 1'b1;
  mix_angle = angle;
  mix_phase = phase;
  diff_phase = differential;
  common_phase = 6.283185307179586 * rng.uniform();
  r_noise = noise;
  r_amplitude = 32.0;
endtask

task automatic restart_loop();
  soft_reset(2);
  wait_clocks(4);
endtask

task automatic run_search(input int pairs, output bit done, output int best, output bit rotated);
  cfg_t c = cfg_q;
  longint unsigned started;
  c.fls_pairs = 16'(pairs);
  commit(c);
  @(posedge clk);
  req_fls = 1'b1;
  started = cycle;
  done = 1'b0;
  best = -1;
  rotated = 1'b0;
  while (!done && cycle < started + 40 * pairs + 400) begin
    @(negedge clk);
    if (fls_done === 1'b1) begin
      done = 1'b1;
      best = int'(fls_best);
      rotated = fls_rotated;
    end
    @(posedge clk);
  end
endtask

// ===========================================================================
// Plain CMA start
// ===========================================================================

task automatic test_cma_start();
  cfg_t c;
  real  cost_before;
  real  cost_after;

  start_test();
  valid_num = 1;
  valid_den = 1;
  burst_on = 0;
  adapt_q = 1'b1;
  freeze_q = 1'b0;

  // Every format in plain CMA on random traffic, with gaps and commits that
  // also change the moduli
  err_mode_q = ERR_CMA;
  commit_num = 1;
  commit_den = 150;
  modulus_random = 1'b1;
  mu_lo = 6;
  mu_hi = 12;
  for (int f = 0; f < 3; f++) begin
    format_fixed = f;
    set_modes(f + 1);
    set_gaps();
    wait_clocks(700);
  end
  commit_num = 0;
  modulus_random = 1'b0;
  format_fixed = -1;

  // QPSK on a mixing channel from the centre tap: the modulus error falls
  valid_num = 1;
  valid_den = 1;
  burst_on = 0;
  restart_loop();
  c = cfg_q;
  c.mu_cma = MU_SHIFT_W'(9);
  c.leak = '0;
  c.cma_modulus = cfg_reset(S).cma_modulus;
  commit(c);
  channel(FMT_QPSK, 0.35, 0.6, 0.0, 0.5);
  measure_start();
  wait_clocks(300);
  cost_before = measured_cost();
  wait_clocks(2500);
  measure_start();
  wait_clocks(500);
  cost_after = measured_cost();
  diff_on = 1'b0;
  note($sformatf("plain CMA on QPSK: modulus cost %0.4f, then %0.4f", cost_before, cost_after));
  check(cost_after < 0.5 * cost_before && cost_after < 0.02,
        $sformatf("plain CMA did not settle: cost %0.4f, then %0.4f", cost_before, cost_after));

  // 16-QAM starts in plain CMA and goes on in CMA-QAM
  channel(FMT_QAM16, 0.25, 1.1, 0.0, 0.5);
  restart_loop();
  err_mode_q = ERR_CMA;
  wait_clocks(1500);
  err_mode_q = ERR_CMA_QAM;
  wait_clocks(1500);
endtask

// ===========================================================================
// Differential phase compensation
// ===========================================================================

task automatic test_dpc();
  real       phis[5] = '{0.0, 0.46, -0.46, 0.64, -0.64};
  cfg_t      c;
  xsym_t     a;
  xsym_t     b;
  sample_t   v;
  int        latency;
  bit        done;
  int        best;
  bit        rotated;
  real       residual;
  real       dpc_only;
  real       initial_diff;

  start_test();
  adapt_q = 1'b1;
  freeze_q = 1'b0;
  err_mode_q = ERR_CMA_QAM;

  // Loop latency of the DPC path on an isolated QPSK block whose CMA errors
  // are zero and whose pairs differ by -0.3 rad
  c = cfg_q;
  c.format = FMT_QPSK;
  c.mu_cma = MU_SHIFT_W'(12);
  c.mu_dpc = MU_SHIFT_W'(6);
  c.leak = '0;
  commit(c);
  dpc_en_q = 1'b1;
  valid_num = 0;
  burst_on = 0;
  a = '{re: 12'sd128, im: 12'sd0};
  b = '{re: 12'sd122, im: 12'sd38};
  v = '{re: 8'sd40, im: -8'sd20};
  loop_latency(constant_x(a, b), constant_r(v), FMT_QPSK, latency);
  note($sformatf("DPC path: butterfly output to coefficient in use %0d clocks", latency));
  check(latency == int'(LOOP_LAT_DPC), $sformatf("DPC loop latency %0d, expected %0d", latency,
                                                 LOOP_LAT_DPC));
  check(latency > 0 && latency <= 16, $sformatf("DPC loop latency %0d above 16 clocks", latency));
  min_dpc = 1;

  // Static differential phases. CMA-QAM keeps the moduli, DPC turns the
  // rows until the outputs agree modulo a quarter turn; a 16-QAM false lock
  // is left by the false-lock search.
  valid_num = 1;
  valid_den = 1;
  for (int f = 0; f < 2; f++) begin
    for (int n = 0; n < 5; n++) begin
      c = cfg_q;
      c.format = format_e'(f);
      c.mu_cma = MU_SHIFT_W'(10);
      c.mu_dpc = MU_SHIFT_W'(7);
      c.dpc_weight = (n % 2 == 1);
      c.leak = '0;
      commit(c);
      channel(format_e'(f), 0.0, 0.0, phis[n], 0.4);
      restart_loop();

      // The channel's differential phase is seen before DPC starts
      dpc_en_q = 1'b0;
      wait_clocks(20);
      measure_start();
      wait_clocks(60);
      initial_diff = measured_diff();
      check(initial_diff - phis[n] < 0.05 && initial_diff - phis[n] > -0.05,
            $sformatf("format %0d: differential phase %0.3f rad before DPC, channel %0.2f rad", f,
                      initial_diff, phis[n]));
      dpc_en_q = 1'b1;
      wait_clocks(1500);
      measure_start();
      wait_clocks(300);
      dpc_only = measured_diff();
      run_search(128, done, best, rotated);
      check(done, $sformatf("format %0d phase %0.2f: the search did not finish", f, phis[n]));
      wait_clocks(1500);
      measure_start();
      wait_clocks(500);
      residual = measured_diff();
      diff_on = 1'b0;
      note($sformatf("format %0d differential phase %0.2f rad: %0.3f before DPC, DPC alone %0.3f rad, search best %0d rotated %0b, then %0.3f rad over %0d pairs",
                     f, phis[n], initial_diff, dpc_only, best, rotated, residual, diff_pairs));
      check(diff_pairs > 100, $sformatf("format %0d phase %0.2f: %0d pairs measured", f, phis[n],
                                        diff_pairs));
      check(residual < 0.05 && residual > -0.05,
            $sformatf("format %0d phase %0.2f rad: outputs differ by %0.3f rad modulo pi/2", f,
                      phis[n], residual));
      if (f == 0) begin
        check(dpc_only < 0.05 && dpc_only > -0.05,
              $sformatf("QPSK phase %0.2f rad: DPC alone leaves %0.3f rad", phis[n], dpc_only));
      end
    end
  end

  // False locks of DPC alone, where the mean selected difference crosses
  // zero away from zero (64-QAM at about +-0.35 rad, found from the
  // model's selection on ideal constellations). DPC stays there, and the
  // false-lock search leaves it.
  for (int n = 0; n < 2; n++) begin
    format_e fmt = FMT_QAM64;
    real     lock = (n == 0) ? 0.35 : -0.34;
    c = cfg_q;
    c.format = fmt;
    c.mu_cma = MU_SHIFT_W'(10);
    c.mu_dpc = MU_SHIFT_W'(7);
    c.dpc_weight = 1'b0;
    c.leak = '0;
    commit(c);
    channel(fmt, 0.0, 0.0, lock, 0.3);
    restart_loop();
    dpc_en_q = 1'b1;
    wait_clocks(2500);
    measure_start();
    wait_clocks(1000);
    dpc_only = measured_diff();
    check(dpc_only - lock < 0.1 && dpc_only - lock > -0.1,
          $sformatf("format %0d: DPC alone at %0.3f rad, the false lock at %0.2f rad was not held",
                    fmt, dpc_only, lock));
    run_search(128, done, best, rotated);
    check(done && rotated, $sformatf("format %0d false lock %0.2f rad: search done %0b rotated %0b",
                                     fmt, lock, done, rotated));
    wait_clocks(2500);
    measure_start();
    wait_clocks(1000 * 16 / S);
    residual = measured_diff();
    diff_on = 1'b0;
    note($sformatf("format %0d false lock at %0.2f rad: DPC alone %0.3f rad, search best %0d rotated %0b, then %0.3f rad over %0d pairs",
                   fmt, lock, dpc_only, best, rotated, residual, diff_pairs));
    check(diff_pairs > 100, $sformatf("format %0d: %0d pairs measured", fmt, diff_pairs));
    check(residual < 0.05 && residual > -0.05,
          $sformatf("format %0d false lock %0.2f rad: %0.3f rad left after the search", fmt, lock,
                    residual));
  end
  dpc_en_q = 1'b0;
endtask

// ===========================================================================
// False-lock search
// ===========================================================================

task automatic test_false_lock();
  real       phis[6] = '{0.46, -0.30, 0.64, 0.11, -0.52, 0.0};
  int        formats[6] = '{1, 0, 1, 2, 0, 1};
  cfg_t      c;
  bit        done;
  int        best;
  bit        rotated;
  int        F;
  int        expected;
  int        err;
  real       residual;
  logic [EPOCH_W-1:0] epoch_before;
  longint unsigned rot_at;

  start_test();
  freeze_q = 1'b0;
  err_mode_q = ERR_CMA_QAM;
  valid_num = 1;
  valid_den = 1;
  burst_on = 0;
  min_searches = 6;

  for (int n = 0; n < 6; n++) begin
    c = cfg_q;
    c.format = format_e'(formats[n]);
    c.fls_margin = 16'd16;
    commit(c);
    channel(format_e'(formats[n]), 0.0, 0.0, phis[n], 0.3);
    restart_loop();

    // No adaptation, so the differential phase stays where the channel
    // put it until the rotation
    adapt_q = 1'b0;
    dpc_en_q = 1'b0;
    wait_clocks(40);
    epoch_before = coef_epoch;
    run_search(128, done, best, rotated);
    F = (formats[n] == 0) ? 16 : (formats[n] == 1) ? 32 : 64;
    expected = int'($floor(-phis[n] / (3.141592653589793 / 2.0) * real'(F) + 0.5 + 4.0 * F)) % F;
    err = (best - expected + F + F / 2) % F - F / 2;
    note($sformatf("format %0d differential phase %0.2f rad: best offset %0d of %0d, nearest %0d, rotated %0b",
                   formats[n], phis[n], best, F, expected, rotated));
    check(done, $sformatf("phase %0.2f: the search did not finish", phis[n]));
    check(err >= -1 && err <= 1, $sformatf("phase %0.2f: best offset %0d, nearest is %0d",
                                           phis[n], best, expected));
    check(rotated == (expected != 0), $sformatf("phase %0.2f: rotated %0b", phis[n], rotated));

    // The request is applied as a rotation of the rows, with a new epoch
    if (rotated) begin
      rot_at = cycle;
      while (op_ack !== OP_ROTATE && cycle < rot_at + 8) @(negedge clk);
      check(op_ack === OP_ROTATE, $sformatf("phase %0.2f: the rotation request was not applied",
                                            phis[n]));
      wait_clocks(ROT_BUSY + 4);
      check(coef_epoch === EPOCH_W'(epoch_before + 1),
            $sformatf("phase %0.2f: epoch %0d after the rotation, %0d before", phis[n], coef_epoch,
                      epoch_before));
    end
    wait_clocks(20);
    measure_start();
    wait_clocks(400);
    residual = measured_diff();
    diff_on = 1'b0;
    note($sformatf("format %0d differential phase %0.2f rad after the search: %0.3f rad",
                   formats[n], phis[n], residual));
    check(residual < 3.141592653589793 / real'(F) && residual > -3.141592653589793 / real'(F),
          $sformatf("phase %0.2f: %0.3f rad left after the rotation", phis[n], residual));
  end

  // Sums that saturate: 17,000 QPSK pairs near a differential phase of
  // pi/4 add up to more than 2^32 - 1 at offset 0
  c = cfg_q;
  c.format = FMT_QPSK;
  c.fls_margin = 16'd65535;
  commit(c);
  channel(FMT_QPSK, 0.0, 0.0, 0.78, 0.3);
  restart_loop();
  adapt_q = 1'b0;
  dpc_en_q = 1'b0;
  wait_clocks(40);
  run_search(17000, done, best, rotated);
  note($sformatf("17000 pairs at 0.78 rad: best offset %0d of 16, rotated %0b", best, rotated));
  check(done && (best == 8 || best == 7 || best == 9),
        $sformatf("saturating search: done %0b, best offset %0d, expected about 8", done, best));
  wait_clocks(ROT_BUSY + 10);

  // A search meeting loads, holds, restarts and soft resets, compared with
  // the model only
  adapt_q = 1'b1;
  set_modes(1);
  fls_rate = 6;
  load_rate = 2;
  freeze_toggle = 6;
  commit_num = 1;
  commit_den = 100;
  mu_lo = 8;
  mu_hi = 12;
  for (int n = 0; n < 6; n++) begin
    set_gaps();
    wait_clocks(rng.range(300, 600));
    if (n % 2 == 1) soft_reset(rng.range(1, 3));
  end
  fls_rate = 0;
  load_rate = 0;
  freeze_toggle = 0;
  freeze_q = 1'b0;
  commit_num = 0;
endtask

// ===========================================================================
// Decision-directed error
// ===========================================================================

task automatic test_dd_error();
  cfg_t    c;
  xsym_t   a;
  xsym_t   b;
  sample_t v;
  int      latency;
  real     residual;
  real     cost;

  start_test();
  adapt_q = 1'b1;
  freeze_q = 1'b0;
  min_dd = 1000;

  // Loop latency of the MDDA path
  c = cfg_q;
  c.format = FMT_QPSK;
  c.mu_dd = MU_SHIFT_W'(6);
  c.leak = '0;
  commit(c);
  err_mode_q = ERR_DD;
  dpc_en_q = 1'b0;
  valid_num = 0;
  burst_on = 0;
  a = '{re: 12'sd60, im: 12'sd5};
  b = '{re: -12'sd70, im: 12'sd110};
  v = '{re: 8'sd50, im: 8'sd30};
  loop_latency(constant_x(a, b), constant_r(v), FMT_QPSK, latency);
  note($sformatf("MDDA path: butterfly output to coefficient in use %0d clocks", latency));
  check(latency == int'(LOOP_LAT_DD), $sformatf("MDDA loop latency %0d, expected %0d", latency,
                                                LOOP_LAT_DD));
  check(latency > 0 && latency <= 16, $sformatf("MDDA loop latency %0d above 16 clocks", latency));

  // Random traffic in ERR_DD: every format, random and estimated phases
  commit_num = 1;
  commit_den = 80;
  mu_lo = 6;
  mu_hi = 12;
  for (int n = 0; n < 8; n++) begin
    set_modes(n);
    set_gaps();
    short_random = (n % 2 == 1);
    wait_clocks(500);
  end
  short_random = 1'b0;
  commit_num = 0;

  // MDDA tracks a slightly mixed 16-QAM channel from the centre tap
  valid_num = 1;
  valid_den = 1;
  burst_on = 0;
  c = cfg_q;
  c.format = FMT_QAM16;
  c.mu_dd = MU_SHIFT_W'(7);
  c.mu_cma = MU_SHIFT_W'(10);
  c.leak = '0;
  commit(c);
  channel(FMT_QAM16, 0.12, 0.4, 0.05, 0.4);
  common_phase = 0.02;
  restart_loop();
  err_mode_q = ERR_DD;
  wait_clocks(2500);
  measure_start();
  wait_clocks(500);
  residual = measured_diff();
  cost = measured_cost();
  diff_on = 1'b0;
  note($sformatf("MDDA on 16-QAM: differential phase %0.3f rad, modulus cost %0.4f", residual,
                 cost));
  check(residual < 0.05 && residual > -0.05,
        $sformatf("MDDA left a differential phase of %0.3f rad", residual));
endtask

// ===========================================================================
// Mode switch
// ===========================================================================

// Constant blocks of alternating sign give the same gradient, with
// alternating sign, in every update of one source, so every step of the
// coefficients is that of one blind or one MDDA update, also across the
// switches
task automatic test_mode_switch();
  cfg_t      c;
  coef_set_t last;
  bit        have_last = 1'b0;
  int        steps[2][NUM_WORDS];
  bit        step_known[2];
  int        step_count[2];
  int        step_log[$];
  int        step_where[$];
  int        odd_steps = 0;
  int        logged = 0;
  int        settle = 40;

  start_test();
  adapt_q = 1'b1;
  freeze_q = 1'b0;
  dpc_en_q = 1'b0;
  c = cfg_q;
  c.format = FMT_QPSK;
  c.mu_cma = MU_SHIFT_W'(6);
  c.mu_dd = MU_SHIFT_W'(5);
  c.leak = '0;
  for (int i = 0; i < selected; i++) c.slot[i] = 4'(i);
  c.slot_step = 4'd0;
  commit(c);
  r_mode = R_CONST;
  x_mode = X_CONST;
  x_flip = 1'b1;
  r_const = '{re: 8'sd30, im: -8'sd20};
  x_const = '{re: 12'sd70, im: 12'sd50};
  valid_num = 1;
  valid_den = 1;
  burst_on = 0;
  for (int m = 0; m < 2; m++) begin
    step_known[m] = 1'b0;
    step_count[m] = 0;
  end

  // Updates of blocks from before the commit use the old gain
  err_mode_q = ERR_CMA_QAM;
  wait_clocks(30);

  // Blind, MDDA, blind, MDDA with a gap at the switch, plain CMA
  for (int round = 0; round < 5; round++) begin
    err_mode_q = (round == 4) ? ERR_CMA : (round % 2 == 0) ? ERR_CMA_QAM : ERR_DD;
    if (round == 3) valid_num = 0;
    for (int d = 0; d < 3 * settle; d++) begin
      @(posedge clk);
      if (round == 3 && d == 3) valid_num = 1;
      @(negedge clk);
      if (coef_load === 1'b1) begin
        if (have_last) begin
          int source = (round % 2 == 0) ? 0 : 1;
          for (int w = 0; w < words; w++) begin
            int diff = int'(coef[w/(2*T)][(w/T)%2][w%T].re) - int'(last[w/(2*T)][(w/T)%2][w%T].re);
            step_log.push_back(diff);
            if (d == 2 * settle && round < 2) steps[source][w] = (diff < 0) ? -diff : diff;
          end
          if (d == 2 * settle && round < 2) step_known[source] = 1'b1;
          step_where.push_back(round * 1000 + d);
          logged++;
        end
        last = coef;
        have_last = 1'b1;
      end
    end
  end

  // Every step is plus or minus one blind or one MDDA step, within the
  // rounding of the coefficients
  for (int n = 0; n < logged; n++) begin
    int kind = -1;
    for (int m = 0; m < 2; m++) begin
      bit same = step_known[m];
      for (int w = 0; w < words && same; w++) begin
        int d = step_log[n*NUM_WORDS+w];
        int a = (d < 0) ? -d : d;
        if (a - steps[m][w] > 1 || a - steps[m][w] < -1) same = 1'b0;
      end
      if (same) kind = m;
    end
    if (kind < 0) begin
      odd_steps++;
      note($sformatf("step %0d in round %0d, clock %0d of the round: word 0 moved by %0d, blind step %0d, MDDA step %0d",
                     n, step_where[n] / 1000, step_where[n] % 1000, step_log[n*NUM_WORDS],
                     steps[0][0], steps[1][0]));
    end else begin
      step_count[kind]++;
    end
  end
  note($sformatf("mode switch: %0d steps of one blind update, %0d of one MDDA update, %0d other",
                 step_count[0], step_count[1], odd_steps));
  check(step_known[0] && step_known[1], "the blind or the MDDA step was never seen");
  check(odd_steps == 0, $sformatf("%0d coefficient steps were neither one blind nor one MDDA update",
                                  odd_steps));
  check(step_count[0] > 0 && step_count[1] > 0, "no step of one of the sources was counted");
  x_flip = 1'b0;
  min_dd = 1;
endtask

// ===========================================================================
// Gain and leakage commits while updates are written in every clock
// ===========================================================================

// The shift, the leakage and the DPC gain are taken in fixed clocks before
// the update; commits every few clocks with an update in every clock make
// every other choice of clock differ from the model
task automatic test_gain_timing();
  cfg_t c;

  start_test();
  adapt_q = 1'b1;
  freeze_q = 1'b0;
  valid_num = 1;
  valid_den = 1;
  burst_on = 0;
  r_mode = R_UNIFORM;
  x_mode = X_UNIFORM;
  load_rate = 4;
  stage_rate = 20;
  stage_amplitude = 600;
  min_dd = 100;
  min_dpc = 100;
  for (int mode = 0; mode < 6; mode++) begin
    err_mode_q = err_mode_e'(mode % 3);
    dpc_en_q = (mode >= 3);
    x_amplitude = (mode % 2 == 0) ? 2047 : 300;
    for (int n = 0; n < 60; n++) begin
      c = cfg_q;
      c.format = format_e'(rng.range(0, 2));
      c.mu_cma = MU_SHIFT_W'(rng.range(2, 12));
      c.mu_dd = MU_SHIFT_W'(rng.range(2, 12));
      c.mu_dpc = MU_SHIFT_W'(rng.range(0, 15));
      c.leak = LEAK_W'(rng.chance(2, 3) ? rng.range(1, 3) : rng.range(0, 31));
      c.dpc_weight = rng.chance(1, 2);
      commit(c);
      wait_clocks(rng.range(1, 6));
    end
  end
  load_rate = 0;
  stage_rate = 0;
endtask

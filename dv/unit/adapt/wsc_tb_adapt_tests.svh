// =============================================================================
// wsc_tb_adapt_tests.svh: tests of the adaptation unit bench
// =============================================================================

// ===========================================================================
// Random traffic over every gain shift
// ===========================================================================

task automatic set_gaps();
  case (rng.range(0, 4))
    0: begin
      burst_on = 0;
      valid_num = 1;
      valid_den = 1;
    end
    1: begin
      burst_on = 0;
      valid_num = rng.range(1, 3);
      valid_den = 4;
    end
    2: begin
      burst_on = 0;
      valid_num = 1;
      valid_den = 8;
    end
    default: begin
      burst_on = rng.range(1, 12);
      burst_off = rng.range(1, 12);
      burst_count = 0;
      burst_phase = 1'b1;
    end
  endcase
endtask

task automatic set_modes(input int unsigned phase);
  case (phase % 4)
    0: begin
      r_mode = R_UNIFORM;
      x_mode = X_UNIFORM;
      x_amplitude = 2047;
    end
    1: begin
      r_mode = R_SYMBOLS;
      x_mode = X_FILTERED;
      mix_angle = 6.283185307179586 * rng.uniform();
      mix_phase = 6.283185307179586 * rng.uniform();
    end
    2: begin
      r_mode = R_UNIFORM;
      x_mode = X_RING;
      x_noise = 2.0 + 30.0 * rng.uniform();
    end
    default: begin
      r_mode = R_SYMBOLS;
      x_mode = X_UNIFORM;
      x_amplitude = rng.range(8, 400);
    end
  endcase
endtask

task automatic test_random();
  start_test();
  commit_num = 1;
  commit_den = 60;
  adapt_toggle = 4;
  freeze_toggle = 4;
  load_rate = 2;
  stage_rate = 4;
  mode_rate = 4;
  dpc_toggle = 4;
  fls_rate = 3;
  min_dd = 100;
  min_dpc = 100;
  min_searches = 1;
  for (int m = mu_min; m <= mu_max; m++) begin
    cfg_t c = cfg_q;
    mu_lo = m;
    mu_hi = m;
    leak_num = m % 2;
    leak_den = 1;
    c.mu_cma = MU_SHIFT_W'(m);
    c.leak = (m % 2 != 0) ? LEAK_W'(rng.range(1, 31)) : '0;
    c.format = format_e'(m % 3);
    commit(c);
    set_modes(m);
    set_gaps();
    wait_clocks(800);
    set_gaps();
    wait_clocks(800);
  end
endtask

// ===========================================================================
// Loads, re-initializations and rotations during updates
// ===========================================================================

task automatic test_coef_ops();
  int phases = 12;
  int rounds = 4;

  start_test();
  commit_num = 1;
  commit_den = 200;
  mu_lo = 4;
  mu_hi = 10;
  adapt_toggle = 2;
  freeze_toggle = 2;
  stage_rate = 30;
  mode_rate = 3;
  dpc_toggle = 3;
  fls_rate = 4;
  for (int phase = 0; phase < phases; phase++) begin
    set_modes(phase);
    set_gaps();
    load_rate = rng.range(0, 12);
    reinit_rate = rng.range(0, 12);
    shift_rate = rng.range(0, 12);
    centre_random = 1'b1;
    rotate_rate = rng.range(0, 12);
    meet_rate = rng.range(2, 10);
    stage_amplitude = rng.chance(1, 2) ? 2048 : 1100;
    for (int n = 0; n < rounds; n++) begin
      wait_clocks(rng.range(200, 400));
      // Requests meeting a soft reset stay pending and apply after it
      if (rng.chance(1, 2)) begin
        @(posedge clk);
        req_load = rng.chance(1, 2);
        req_reinit = rng.chance(1, 2);
        req_rotate = rng.chance(1, 2);
        req_shift = rng.chance(1, 2);
        req_shifts = '{shift_value(), shift_value()};
        req_angle = rng.range(0, 1023);
        @(posedge clk);
        soft_reset(rng.range(1, 4));
      end
    end
  end
  load_rate = 0;
  reinit_rate = 0;
  rotate_rate = 0;
  shift_rate = 0;
  meet_rate = 0;
  centre_random = 1'b0;
  check(ops_seen[OP_SHIFT] > 0, "no shift operation applied");
endtask

// ===========================================================================
// Accumulators at full scale of both signs, then operations on them
// ===========================================================================

int coef_min_re = 0;
int coef_max_re = 0;
int coef_min_im = 0;
int coef_max_im = 0;

always @(negedge clk) begin
  coef_t c;
  if (rst_ni && coef_load === 1'b1) begin
    for (int w = 0; w < words; w++) begin
      c = coef[w/(2*T)][(w/T)%2][w%T];
      if (int'(c.re) < coef_min_re) coef_min_re = int'(c.re);
      if (int'(c.re) > coef_max_re) coef_max_re = int'(c.re);
      if (int'(c.im) < coef_min_im) coef_min_im = int'(c.im);
      if (int'(c.im) > coef_max_im) coef_max_im = int'(c.im);
    end
  end
end

task automatic operate_on_full_scale(input int angle);
  @(posedge clk);
  req_reinit = 1'b1;
  wait_clocks(14);
  @(posedge clk);
  req_rotate = 1'b1;
  req_angle = angle;
  wait_clocks(14);
endtask

task automatic test_full_scale();
  cfg_t c = cfg_reset(S);
  int   angles[10] = '{128, 384, 640, 896, 0, 256, 512, 768, 1023, 64};
  int   pattern = 0;
  int   x_patterns = 3;
  int   r_patterns = 6;

  start_test();
  c.format = FMT_QPSK;
  c.mu_cma = MU_SHIFT_W'(MU_SHIFT_MIN);
  c.leak = '0;
  commit(c);
  adapt_q = 1'b1;
  freeze_q = 1'b0;
  valid_num = 1;
  valid_den = 1;
  burst_on = 0;
  r_mode = R_CONST;
  x_mode = X_CONST;

  for (int xs = 0; xs < x_patterns; xs++) begin
    case (xs)
      0: x_const = '{re: 12'sd2047, im: 12'sd2047};
      1: x_const = '{re: -12'sd2047, im: 12'sd2047};
      default: x_const = '{re: 12'sd2047, im: -12'sd2047};
    endcase
    for (int rp = 0; rp < r_patterns; rp++) begin
      case (rp)
        0: r_const = '{re: 8'sd100, im: 8'sd100};
        1: r_const = '{re: -8'sd100, im: -8'sd100};
        2: r_const = '{re: 8'sd100, im: -8'sd100};
        3: r_const = '{re: -8'sd100, im: 8'sd100};
        4: r_const = '{re: 8'sd127, im: 8'sd0};
        default: r_const = '{re: 8'sd0, im: -8'sd127};
      endcase
      r_const_flip = (rp >= 4);
      wait_clocks(40);
      operate_on_full_scale(angles[pattern % 10]);
      pattern++;
    end
  end

  // All three requests in one clock with a full-scale staging set
  stage_q = random_set(2048);
  for (int w = 0; w < words; w += 3) begin
    stage_q[w/(2*T)][(w/T)%2][w%T].re = (w % 2 == 0) ? -12'sd2048 : 12'sd2047;
    stage_q[w/(2*T)][(w/T)%2][w%T].im = (w % 2 == 0) ? 12'sd2047 : -12'sd2048;
  end
  @(posedge clk);
  req_load = 1'b1;
  req_reinit = 1'b1;
  req_rotate = 1'b1;
  req_angle = 128;
  wait_clocks(20);
  operate_on_full_scale(384);

  check(coef_min_re == -2047 && coef_max_re == 2047 && coef_min_im == -2047 && coef_max_im == 2047,
        $sformatf("coefficients reached re [%0d, %0d] im [%0d, %0d], not full scale of both signs",
                  coef_min_re, coef_max_re, coef_min_im, coef_max_im));
  check(sat_seen > 0, "no update saturated an accumulator");
endtask

// ===========================================================================
// Soft and hard resets in mid-stream
// ===========================================================================

// Requests that meet the first clock after a reset: operations pending from
// the last reset clock, a search start, and a new error mode and DPC enable
task automatic first_clock_access();
  req_fls = 1'b1;
  err_mode_q = err_mode_e'(rng.range(0, 2));
  dpc_en_q = rng.chance(1, 2);
endtask

task automatic soft_reset_then_access(input int unsigned clocks);
  @(posedge clk);
  clear_left = clocks;
  repeat (clocks - 1) @(posedge clk);
  // Taken at the end of the last clock of the soft reset
  req_load = rng.chance(1, 2);
  req_reinit = rng.chance(1, 2);
  req_rotate = rng.chance(1, 2);
  req_angle = rng.range(0, 1023);
  @(posedge clk);
  first_clock_access();
  wait_clocks(2);
endtask

task automatic hard_reset_then_access(input int unsigned clocks);
  hard_reset(clocks);
  // rst_ni rises at this edge, so these are driven in the first clock
  // after the reset
  first_clock_access();
  pend_load = rng.chance(1, 2);
  pend_reinit = rng.chance(1, 2);
  pend_rotate = rng.chance(1, 2);
  pend_shift = rng.chance(1, 2);
  pend_shifts = '{shift_value(), shift_value()};
  pend_angle = rng.range(0, 1023);
  wait_clocks(2);
endtask

task automatic test_resets();
  int rounds = 30;

  start_test();
  commit_num = 1;
  commit_den = 80;
  mu_lo = 5;
  mu_hi = 11;
  adapt_toggle = 2;
  freeze_toggle = 2;
  load_rate = 3;
  reinit_rate = 3;
  rotate_rate = 3;
  shift_rate = 3;
  centre_random = 1'b1;
  meet_rate = 2;
  stage_rate = 10;
  mode_rate = 3;
  dpc_toggle = 3;
  fls_rate = 4;
  min_searches = 1;
  for (int n = 0; n < rounds; n++) begin
    set_modes(n);
    set_gaps();
    wait_clocks(rng.range(150, 700));
    // A search in progress at most resets
    if (rng.chance(3, 4)) begin
      @(posedge clk);
      req_fls = 1'b1;
      wait_clocks(rng.range(1, 120));
    end
    case (rng.range(0, 11))
      0, 1, 2, 3: soft_reset(rng.range(1, 5));
      4, 5: begin
        hard_reset(rng.range(1, 3));
        wait_clocks(2);
      end
      6: begin
        @(posedge clk);
        req_load = 1'b1;
        req_rotate = 1'b1;
        req_angle = rng.range(0, 1023);
        soft_reset(rng.range(1, 3));
      end
      7: begin
        @(posedge clk);
        req_reinit = 1'b1;
        @(posedge clk);
        hard_reset(1);
      end
      8, 9: soft_reset_then_access(rng.range(1, 4));
      default: hard_reset_then_access(rng.range(1, 3));
    endcase
  end
endtask

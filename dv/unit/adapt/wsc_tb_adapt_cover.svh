// =============================================================================
// wsc_tb_adapt_cover.svh: saturated search sums, pick restarts, MDDA limits
// =============================================================================

// ===========================================================================
// Search state seen from the bench
// ===========================================================================

// Clocks in which the search picks from an offset-0 sum at 2^32 - 1. Only
// read to show that the saturating case was reached.
longint unsigned pick_saturated = 0;
longint unsigned pick_clocks = 0;

always @(negedge clk) begin
  if (rst_ni && u_false_lock.state_q == 2'd2) begin
    pick_clocks++;
    if (u_false_lock.sum_zero == 32'hFFFF_FFFF) pick_saturated++;
  end
end

// Clock of the next fls_done_o from the clock that has just started, or 0
task automatic wait_done(input int unsigned clocks, output longint unsigned done_clock);
  done_clock = 0;
  for (int i = 0; i < clocks && done_clock == 0; i++) begin
    @(negedge clk);
    if (fls_done === 1'b1) done_clock = cycle;
    @(posedge clk);
  end
endtask

// ===========================================================================
// fls_saturate
// ===========================================================================

// A QPSK search at a differential phase of pi/4 with little noise and
// symbols at an amplitude of 100: every pair adds close to the largest
// square, 262144, to W_0, so 18,000 pairs take W_0 and its neighbours to
// 2^32 - 1 while W_8 stays small. The pick must still find offset 8 and
// request the rotation. No fewer than 16,385 pairs can saturate a sum, so
// the test takes that many clocks.
task automatic test_fls_saturate();
  cfg_t            c;
  bit              done;
  int              best;
  bit              rotated;
  real             residual;
  logic [EPOCH_W-1:0] epoch_before;
  longint unsigned rot_at;

  start_test();
  freeze_q = 1'b0;
  err_mode_q = ERR_CMA_QAM;
  valid_num = 1;
  valid_den = 1;
  burst_on = 0;
  min_searches = 1;

  c = cfg_q;
  c.format = FMT_QPSK;
  c.fls_margin = 16'd65535;
  commit(c);
  channel(FMT_QPSK, 0.0, 0.0, 0.785398, 0.05);
  r_amplitude = 100.0;
  restart_loop();
  adapt_q = 1'b0;
  dpc_en_q = 1'b0;
  wait_clocks(40);
  epoch_before = coef_epoch;
  pick_saturated = 0;
  run_search(18000, done, best, rotated);
  note($sformatf("18000 pairs at 0.785 rad: best offset %0d of 16, rotated %0b, %0d picking clocks with W_0 saturated",
                 best, rotated, pick_saturated));
  check(pick_saturated > 0, "W_0 never reached 2^32 - 1, so the saturated pick was not driven");
  check(done && (best == 8 || best == 7 || best == 9),
        $sformatf("saturated search: done %0b, best offset %0d, expected about 8", done, best));
  check(rotated, "no rotation requested with W_0 saturated and W_8 small");
  if (rotated) begin
    rot_at = cycle;
    while (op_ack !== OP_ROTATE && cycle < rot_at + 8) @(negedge clk);
    check(op_ack === OP_ROTATE, "the rotation of the saturated search was not applied");
    wait_clocks(ROT_BUSY + 4);
    check(coef_epoch === EPOCH_W'(epoch_before + 1),
          $sformatf("epoch %0d after the rotation, %0d before", coef_epoch, epoch_before));
  end
  wait_clocks(20);
  measure_start();
  wait_clocks(400);
  residual = measured_diff();
  diff_on = 1'b0;
  note($sformatf("differential phase after the saturated search: %0.3f rad", residual));
  check(residual < 3.141592653589793 / 16.0 && residual > -3.141592653589793 / 16.0,
        $sformatf("%0.3f rad left after the rotation", residual));
endtask

// ===========================================================================
// fls_restart
// ===========================================================================

// A search whose picking clocks meet a load. A first search of 128 QPSK
// pairs gives the offset of fls_done_o from the start. The second has a
// load applied four clocks before that, so the accumulators' epoch moves
// while it picks: the result is abandoned, no fls_done_o comes, and the
// search collects 128 new pairs of the new epoch before it picks the same
// offset as the first.
task automatic test_fls_restart();
  cfg_t            c;
  int              best;
  logic [EPOCH_W-1:0] epoch_before;
  longint unsigned started;
  longint unsigned done_clock;
  longint unsigned offset;
  longint unsigned load_clock;

  start_test();
  freeze_q = 1'b0;
  err_mode_q = ERR_CMA_QAM;
  valid_num = 1;
  valid_den = 1;
  burst_on = 0;
  min_searches = 2;
  c = cfg_q;
  c.format = FMT_QPSK;
  commit(c);
  channel(FMT_QPSK, 0.0, 0.0, 0.46, 0.3);
  restart_loop();
  adapt_q = 1'b0;
  dpc_en_q = 1'b0;
  fls_rotates = 1'b0;
  c = cfg_q;
  c.fls_pairs = 16'd128;
  c.fls_margin = 16'd16;
  commit(c);
  wait_clocks(40);
  @(posedge clk);
  req_fls = 1'b1;
  started = cycle;
  wait_done(2000, done_clock);
  check(done_clock != 0, "calibration search did not end");
  offset = done_clock - started;
  best = int'(fls_best);
  note($sformatf("search of 128 pairs: fls_done_o %0d clocks after the start, best offset %0d",
                 offset, best));
  wait_clocks(20);

  @(posedge clk);
  req_fls = 1'b1;
  started = cycle;
  epoch_before = fls_acc_epoch;
  load_clock = started + offset - 4;
  wait_until_clock(load_clock - 1);
  #2 req_load = 1'b1;
  wait_done(offset + 10, done_clock);
  check(done_clock == 0, $sformatf("fls_done_o in clock %0d although a load met the picking clocks",
                                   done_clock));
  check(fls_busy === 1'b1, "the search stopped instead of collecting again");
  check(fls_acc_epoch === EPOCH_W'(epoch_before + 1), "the load did not move the epoch");
  wait_done(2000, done_clock);
  note($sformatf("restarted search: fls_done_o in clock %0d, %0d clocks after the load, best offset %0d",
                 done_clock, done_clock - load_clock, fls_best));
  check(done_clock != 0, "the restarted search never ended");
  check(done_clock >= load_clock + 128, "the restarted search ended before 128 new pairs");
  check(int'(fls_best) == best, $sformatf("restarted search picked %0d, the undisturbed one %0d",
                                          fls_best, best));
  fls_rotates = 1'b1;
endtask

// ===========================================================================
// dd_saturate
// ===========================================================================

// Butterfly outputs at full scale, X = (-2047, 2047), with the level
// indices of any test phase: cr - X.re lies in 1866 to 2228 and ci - X.im
// in -2228 to -1866 in QPSK, so the MDDA error saturates at 2047 and -2047,
// never takes -2048 and never wraps to the other sign. Then the mirrored X.
task automatic test_dd_saturate();
  cfg_t            c;
  longint unsigned re_limit[2];
  longint unsigned im_limit[2];
  longint unsigned seen;

  start_test();
  c = cfg_q;
  c.format = FMT_QPSK;
  c.mu_dd = MU_SHIFT_W'(12);
  c.leak = '0;
  commit(c);
  adapt_q = 1'b1;
  freeze_q = 1'b0;
  err_mode_q = ERR_DD;
  dpc_en_q = 1'b0;
  valid_num = 1;
  valid_den = 1;
  burst_on = 0;
  short_random = 1'b1;
  x_mode = X_CONST;
  x_flip = 1'b0;
  min_dd = 1000;

  for (int n = 0; n < 2; n++) begin
    int sign = (n == 0) ? 1 : -1;
    x_const = (n == 0) ? '{re: -12'sd2047, im: 12'sd2047} : '{re: 12'sd2047, im: -12'sd2047};
    idle(30);
    re_limit[n] = 0;
    im_limit[n] = 0;
    seen = 0;
    repeat (600) begin
      @(negedge clk);
      if (dd_valid === 1'b1) begin
        seen++;
        for (int p = 0; p < pols; p++) begin
          for (int i = 0; i < selected; i++) begin
            int re = int'(dd_err[p][i].re);
            int im = int'(dd_err[p][i].im);
            check(sign * re >= 1800 && sign * re <= 2047 && -sign * im >= 1800 &&
                  -sign * im <= 2047,
                  $sformatf("clock %0d: MDDA error (%0d, %0d) of output %0d symbol %0d for X = (%0d, %0d)",
                            cycle, re, im, p, i, x_const.re, x_const.im));
          end
        end
        if (int'(dd_err[0][0].re) == sign * 2047) re_limit[n]++;
        if (int'(dd_err[0][0].im) == -sign * 2047) im_limit[n]++;
      end
    end
    note($sformatf("X = (%0d, %0d): %0d MDDA errors, output 0 symbol 0 at the limit in %0d (re) and %0d (im)",
                   x_const.re, x_const.im, seen, re_limit[n], im_limit[n]));
    check(seen > 400, $sformatf("only %0d clocks with MDDA errors", seen));
    check(re_limit[n] > 0 && im_limit[n] > 0,
          "the MDDA error of output 0 symbol 0 never reached the limit");
  end
  short_random = 1'b0;
  x_mode = X_FILTERED;
  idle(30);
endtask

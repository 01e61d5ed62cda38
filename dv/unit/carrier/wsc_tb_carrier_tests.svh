// =============================================================================
// wsc_tb_carrier_tests.svh: tests of the carrier recovery bench
// =============================================================================

// ===========================================================================
// Helpers
// ===========================================================================

task automatic set_gaps();
  @(posedge clk);
  case (rng.range(0, 5))
    0: begin
      burst_on = 0;
      valid_num = 1;
      valid_den = 1;
    end
    1: begin
      burst_on = 0;
      valid_num = rng.range(1, 7);
      valid_den = 8;
    end
    2: begin
      burst_on = 0;
      valid_num = 1;
      valid_den = 6;
    end
    3: begin
      burst_on = rng.range(1, 8);
      burst_off = rng.range(15, 40);
      burst_count = 0;
      burst_phase = 1'b1;
    end
    default: begin
      burst_on = rng.range(1, A + 2);
      burst_off = rng.range(1, A + 1);
      burst_count = 0;
      burst_phase = 1'b1;
    end
  endcase
endtask

// A new carrier phase across a gap that ends the look-ahead of the blocks
// before it
task automatic new_phase(input real value, input int unsigned settle_blocks);
  idle(A + 1);
  theta = value;
  track_skip = settle_blocks;
endtask

// ===========================================================================
// Random data, formats, HALF and gaps
// ===========================================================================

task automatic test_random();
  int rounds = 16;

  start_test();
  half_rate = 6;
  tag_mismatch = 60;
  // Full-scale X turned off the axes takes Z past its range
  expect_zsat = 1'b1;
  for (int n = 0; n < rounds; n++) begin
    set_gaps();
    format_fixed = -1;
    if (n % 2 == 0) begin
      x_mode = X_UNIFORM;
      case (n == 0 ? 0 : rng.range(0, 2))
        0: x_amplitude = 2047;
        1: x_amplitude = 300;
        default: x_amplitude = 60;
      endcase
    end else begin
      x_mode = X_SYMBOLS;
      amplitude = 90.0 + 80.0 * rng.uniform();
      noise = 1.0 + 20.0 * rng.uniform();
      theta = 2.0 * PI * rng.uniform();
      freq = 0.01 * (rng.uniform() - 0.5);
      wiener_sigma = 0.02 * rng.uniform();
      pol_offset = 0.2 * (rng.uniform() - 0.5);
    end
    wait_clocks(rng.range(500, 1000));
    if (rng.chance(1, 3)) soft_reset(rng.range(1, 4));
  end
endtask

// ===========================================================================
// Static phases, phase steps and slow ramps
// ===========================================================================

task automatic test_static_phase();
  int formats = 3;
  int halves = BPS_HALF_MAX + 1;
  int segments = 3;

  start_test();
  x_mode = X_SYMBOLS;
  amplitude = 128.0;
  noise = 2.0;
  wiener_sigma = 0.0;
  freq = 0.0;
  for (int f = 0; f < formats; f++) begin
    for (int h = 0; h < halves; h++) begin
      format_fixed = f;
      half_value = h;
      half_rate = 0;
      valid_num = (h % 2 == 0) ? 1 : 7;
      valid_den = (h % 2 == 0) ? 1 : 8;
      burst_on = 0;

      // Static phases, the estimate checked against the channel
      track_check = 1'b1;
      for (int n = 0; n < segments; n++) begin
        new_phase(2.0 * PI * rng.uniform(), 2);
        wait_clocks(rng.range(60, 120));
      end

      // Abrupt steps in mid-stream, beyond a quarter turn too
      track_check = 1'b0;
      for (int n = 0; n < segments; n++) begin
        @(posedge clk);
        theta = theta + (rng.chance(1, 2) ? 1.0 : -1.0) * (0.2 + 1.6 * rng.uniform());
        wait_clocks(rng.range(20, 60));
      end

      // Ramps through several quadrants in both directions
      freq = 0.004;
      wait_clocks(120);
      freq = -0.006;
      wait_clocks(120);
      freq = 0.0;
    end
  end
  track_check = 1'b0;
  check(tracked[0] != 0 && tracked[1] != 0 && tracked[2] != 0,
        "the carrier phase was not checked against the channel in every format");
endtask

// ===========================================================================
// Wiener phase noise and residual frequency offsets
// ===========================================================================

task automatic test_phase_noise();
  real linewidths[2] = '{2.0e-4, 1.0e-3};
  real offsets[3] = '{1.0e-4, -5.0e-4, 1.0e-3};
  int  count_lw = 2;
  int  count_off = 3;
  int  formats = 3;

  start_test();
  x_mode = X_SYMBOLS;
  amplitude = 128.0;
  noise = 3.0;
  half_rate = 0;
  for (int l = 0; l < count_lw; l++) begin
    wiener_sigma = $sqrt(2.0 * PI * linewidths[l]);
    freq = 0.0;
    for (int f = 0; f < formats; f++) begin
      format_fixed = f;
      for (int h = 0; h <= BPS_HALF_MAX; h++) begin
        half_value = h;
        set_gaps();
        wait_clocks(rng.range(150, 300));
      end
    end
  end
  wiener_sigma = $sqrt(2.0 * PI * linewidths[0]);
  for (int o = 0; o < count_off; o++) begin
    freq = 2.0 * PI * offsets[o];
    for (int f = 0; f < formats; f++) begin
      format_fixed = f;
      half_value = rng.range(0, BPS_HALF_MAX);
      set_gaps();
      wait_clocks(rng.range(250, 400));
    end
  end
  freq = 0.0;
  wiener_sigma = 0.0;
endtask

// ===========================================================================
// Gaps at every position relative to the look-ahead
// ===========================================================================

task automatic test_gaps();
  int halves = BPS_HALF_MAX + 1;
  int max_on = A + 2;
  int max_off = A + 1;
  int tail_rounds = 8;

  start_test();
  x_mode = X_SYMBOLS;
  amplitude = 128.0;
  noise = 4.0;
  wiener_sigma = $sqrt(2.0 * PI * 2.0e-4);
  format_fixed = -1;
  half_rate = 0;
  for (int h = 0; h < halves; h++) begin
    half_value = h;
    for (int on = 1; on <= max_on; on++) begin
      for (int off = 1; off <= max_off; off++) begin
        set_bursts(on, off);
        wait_clocks((on + off) * (4 + 48 / (S * A)));
      end
    end

    // Long gaps, and a block alone between them
    set_bursts(1, rng.range(20, 40));
    wait_clocks(90);
    set_bursts(rng.range(2, 8), rng.range(10, 30));
    wait_clocks(120);
  end

  // HALF changing while gaps move across the look-ahead
  half_rate = 30;
  x_mode = X_UNIFORM;
  x_amplitude = 400;
  for (int n = 0; n < tail_rounds; n++) begin
    set_gaps();
    wait_clocks(250);
  end
endtask

// ===========================================================================
// Soft and hard resets in mid-stream
// ===========================================================================

task automatic test_resets();
  int rounds = 20;

  start_test();
  x_mode = X_SYMBOLS;
  amplitude = 128.0;
  noise = 4.0;
  half_rate = 4;
  freq = 0.003;
  wiener_sigma = 0.01;
  for (int n = 0; n < rounds; n++) begin
    set_gaps();
    format_fixed = rng.chance(1, 2) ? -1 : rng.range(0, 2);
    wait_clocks(rng.range(100, 600));
    case (rng.range(0, 5))
      0, 1, 2: soft_reset(rng.range(1, 4));
      3: begin
        // Soft reset while the look-ahead of a block is open
        @(posedge clk);
        valid_num = 1;
        valid_den = 1;
        burst_on = 0;
        wait_clocks(rng.range(1, A + 1));
        soft_reset(1);
      end
      default: begin
        hard_reset(rng.range(1, 3));
        wait_clocks(2);
      end
    endcase
  end
endtask

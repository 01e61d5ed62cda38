// =============================================================================
// wsc_tb_freq_tests.svh: tests of the frequency estimator bench
// =============================================================================

  // Coarse pull-in from one offset to the next, QPSK then 16-QAM
  task automatic test_offsets();
    start_test();
    format_fixed = 0;
    pull_in(0.0, 1500, 3.0e6);
    pull_in(50.0e6, 1500, 3.0e6);
    pull_in(-50.0e6, 1500, 3.0e6);
    pull_in(200.0e6, 2500, 3.0e6);
    pull_in(-200.0e6, 3000, 3.0e6);
    // 16-QAM and 64-QAM carry more self-noise in the estimate (about 5 MHz
    // and 15 MHz of jitter at WINDOW 4 without noise), so they take longer
    // windows here
    format_fixed = 1;
    window = 6 + WINDOW_EXTRA;
    pull_in(-120.0e6, 4000, 4.0e6);
    format_fixed = 2;
    noise = 1.0;
    window = 7 + WINDOW_EXTRA;
    pull_in(70.0e6, 6000, 6.0e6);
  endtask

  // Offsets beyond the range hold the word at the limit with SAT set, and
  // never wrap to the other sign
  task automatic test_saturation();
    start_test();
    format_fixed = 0;
    offset_hz = 260.0e6;
    wait_clocks(3000);
    check(int'(freq_word) == FREQ_LIMIT && freq_sat === 1'b1,
          $sformatf("+260 MHz: word %0d sat %0b", int'(freq_word), freq_sat));
    check(sat_events >= 1, "no saturation event at +260 MHz");
    offset_hz = -300.0e6;
    wait_clocks(4000);
    check(int'(freq_word) == -FREQ_LIMIT && freq_sat === 1'b1,
          $sformatf("-300 MHz: word %0d sat %0b", int'(freq_word), freq_sat));
    pull_in(150.0e6, 3000, 3.0e6);
    check(freq_sat === 1'b0, "SAT still set inside the range");
  endtask

  // A slow drift across the range is followed by the loop
  task automatic test_drift();
    start_test();
    format_fixed = 0;
    pull_in(-100.0e6, 2000, 3.0e6);
    drift_hz = 10.0e3;
    wait_clocks(20000);
    drift_hz = 0.0;
    pull_in(offset_hz, 1000, 3.0e6);
  endtask

  // Hold pulses, commits and one long hold standing for a loss of signal
  task automatic test_hold();
    int held;
    start_test();
    format_fixed = 1;
    offset_hz = 80.0e6;
    hold_rate = 20;
    commit_rate = 5;
    wait_clocks(600);
    hold_rate = 0;
    commit_rate = 0;
    @(posedge clk);
    hold_on = 1'b1;
    held = int'(freq_word);
    offset_hz = -40.0e6;
    wait_clocks(2000);
    check(int'(freq_word) == held, $sformatf("word moved from %0d to %0d during a long hold",
                                             held, int'(freq_word)));
    hold_on = 1'b0;
    pull_in(-40.0e6, 3000, 5.0e6);
    hold_rate = 50;
    pull_in(30.0e6, 4000, 5.0e6);
    hold_rate = 0;
  endtask

  // Manual words, auto mode from a manual word, soft and hard resets in
  // mid-traffic
  task automatic test_manual();
    start_test();
    format_fixed = 0;
    offset_hz = 120.0e6;
    auto_on = 1'b0;
    for (int i = 0; i < 20; i++) begin
      manual_word = rng.range(-(1 << 23) + 1, (1 << 23) - 1);
      wait_clocks(rng.range(1, 40));
    end
    manual_word = int'(word_of(100.0e6));
    wait_clocks(50);
    auto_on = 1'b1;
    pull_in(120.0e6, 2000, 3.0e6);
    soft_reset(rng.range(1, 4));
    pull_in(120.0e6, 2500, 3.0e6);
    valid_num = 3;
    valid_den = 4;
    wait_clocks(rng.range(5, 30));
    hard_reset(2);
    pull_in(-60.0e6, 3000, 3.0e6);
  endtask

  // Auto mode switched on from a manual word beyond the limit, one to three
  // clocks after a hard reset, on the fine and the coarse path. No step is
  // valid before the first window ends, so the word stays where it is.
  task automatic test_reset_auto();
    int word;
    start_test();
    format_fixed = 0;
    offset_hz = 30.0e6;
    for (int round = 0; round < 12; round++) begin
      word = rng.range(FREQ_LIMIT + 1, (1 << 23) - 1);
      word = (round % 2 == 0) ? word : -word;
      fine_on = (round % 4 < 2);
      auto_on = 1'b0;
      manual_word = word;
      hard_reset(rng.range(1, 3));
      wait_clocks(1 + round % 3);
      auto_on = 1'b1;
      wait_clocks(8);
      check(int'(freq_word) == word && freq_sat === 1'b0, $sformatf(
            "round %0d: word %0d sat %0b in auto mode before any step, manual word %0d",
            round, int'(freq_word), freq_sat, word));
    end
    fine_on = 1'b0;
    pull_in(30.0e6, 2500, 3.0e6);
  endtask

  // Fine path on the carrier phase, with slips and a switch back to coarse
  task automatic test_fine();
    start_test();
    // The coarse step only brings the loop near the offset here
    format_fixed = 1;
    pull_in(40.0e6, 2000, 10.0e6);
    fine_on = 1'b1;
    track_shift = 4;
    wiener_sigma = 1.0e-3;
    pull_in(40.0e6, 3000, 1.0e6);
    offset_hz = 42.0e6;
    pull_in(42.0e6, 3000, 1.0e6);
    slip_rate = 2;
    wait_clocks(3000);
    slip_rate = 0;
    fine_on = 1'b0;
    pull_in(-25.0e6, 3000, 5.0e6);
  endtask

  // Everything at random: gaps, formats, commits, holds, configuration
  // moves, soft resets and fine switches
  task automatic test_random();
    start_test();
    format_fixed = -1;
    valid_num = 3;
    valid_den = 4;
    commit_rate = 3;
    hold_rate = 10;
    cfg_rate = 2;
    slip_rate = 1;
    noise = 4.0;
    for (int round = 0; round < 12; round++) begin
      offset_hz = rng.uniform() * 440.0e6 - 220.0e6;
      fine_on = rng.chance(1, 3);
      auto_on = !rng.chance(1, 6);
      manual_word = rng.range(-200000, 200000);
      if (rng.chance(1, 4)) begin
        soft_reset(rng.range(1, 3));
      end
      wait_clocks(rng.range(200, 1500));
    end
  endtask

  // Windows of one, two and four blocks with a block in every clock end
  // faster than the angle engine converts: a result that arrives within 14
  // clocks of the last accepted one is dropped, so the word steps at most
  // once in 15 clocks while the model counts the dropped results
  task automatic test_angle_busy();
    int              state[10];
    int              dropped_before;
    int              word_before;
    longint unsigned last_step;
    longint unsigned shortest;
    int              steps;

    start_test();
    format_fixed = 0;
    pull_in(30.0e6, 1500, 3.0e6);
    for (int w = 0; w < 3; w++) begin
      window = w;
      offset_hz = (w % 2 == 0) ? 90.0e6 : -20.0e6;
      wait_clocks(4);
      wsc_dpi_freq_state(model, state);
      dropped_before = state[9];
      word_before = int'(freq_word);
      last_step = 0;
      shortest = 0;
      steps = 0;
      repeat (1500 * CLOCK_SCALE) begin
        @(negedge clk);
        if (int'(freq_word) != word_before) begin
          if (last_step != 0 && (shortest == 0 || cycle - last_step < shortest)) begin
            shortest = cycle - last_step;
          end
          last_step = cycle;
          word_before = int'(freq_word);
          steps++;
        end
      end
      wsc_dpi_freq_state(model, state);
      note($sformatf("window of %0d blocks: %0d steps, shortest spacing %0d clocks, %0d results dropped",
                     1 << w, steps, shortest, state[9] - dropped_before));
      check(steps > 1, $sformatf("window of %0d blocks: the word stepped %0d times", 1 << w,
                                 steps));
      check(shortest >= 15, $sformatf("window of %0d blocks: two steps %0d clocks apart",
                                      1 << w, shortest));
      check(state[9] > dropped_before, $sformatf("window of %0d blocks: no result dropped",
                                                 1 << w));
    end
    window = 4 + WINDOW_EXTRA;
    pull_in(-50.0e6, 2000, 3.0e6);
  endtask

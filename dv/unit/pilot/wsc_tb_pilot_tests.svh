// =============================================================================
// wsc_tb_pilot_tests.svh: tests of the pilot unit bench
// =============================================================================

// ===========================================================================
// Helpers
// ===========================================================================

task automatic set_gaps();
  @(posedge clk);
  case (rng.range(0, 4))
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
      valid_den = 3;
    end
    default: begin
      burst_on = rng.range(1, 6);
      burst_off = rng.range(1, 12);
      burst_count = 0;
      burst_phase = 1'b1;
    end
  endcase
endtask

// A channel with aligned lanes, the given swap and random quarter turns
task automatic set_channel(input bit swapped);
  @(posedge clk);
  source[0] = swapped ? 1 : 0;
  source[1] = swapped ? 0 : 1;
  delay[0] = 0;
  delay[1] = 0;
  for (int l = 0; l < NUM_POL; l++) begin
    turns[l] = rng.range(0, 3);
    angle[l] = 0.04 * (rng.uniform() - 0.5);
  end
endtask

task automatic slip_both(input int quarter);
  @(posedge clk);
  turns[0] = turns[0] + quarter;
  turns[1] = turns[1] + quarter;
endtask

function automatic bit swapped_channel();
  return source[0] == 1;
endfunction

// Status after the given frames, against the channel, with the input idle
// long enough for every step of the unit to finish
task automatic expect_acquired(input string what);
  bit swapped = swapped_channel();
  idle(8);
  check(status.lock === 1'b1, $sformatf("%s: frame lock %0b", what, status.lock));
  check(status.swap === swapped, $sformatf("%s: swap %0b, channel %0b", what, status.swap,
                                           swapped));
  for (int o = 0; o < NUM_POL; o++) begin
    int lane = o ^ int'(swapped);
    int expected = (4 - (turns[lane] % 4)) % 4;
    check(int'(status.quadrant[o]) == expected,
          $sformatf("%s: quadrant correction of output %0d is %0d, channel needs %0d", what, o,
                    status.quadrant[o], expected));
  end
  check(status.number_valid === 1'b1,
        $sformatf("%s: frame number valid %0b", what, status.number_valid));
  check(int'(status.frame_num) == int'(last_number),
        $sformatf("%s: frame number %0d, transmitter %0d", what, status.frame_num, last_number));
  check(status.phase_ok === 1'b1 && status.wrong_data === 1'b0,
        $sformatf("%s: phase ok %0b, wrong data %0b", what, status.phase_ok, status.wrong_data));
endtask

// Acquisition from a soft reset, at a new channel
task automatic acquire_once(input bit swapped, input string what);
  soft_reset(rng.range(1, 3));
  set_channel(swapped);
  set_gaps();
  truth_check = 1'b1;
  run_frames(real'(lock_frames) + 5.5);
  expect_acquired(what);
endtask

// ===========================================================================
// Acquisition in every format, with and without swap
// ===========================================================================

task automatic test_acquire();
  int formats = 3;

  start_test();
  first_number = 16'hFFFC;
  noise = 4.0;
  for (int f = 0; f < formats; f++) begin
    for (int swapped = 0; swapped < 2; swapped++) begin
      format = f;
      lock_frames = rng.range(1, 4);
      acquire_once(1'(swapped), $sformatf("format %0d swap %0d", f, swapped));
    end
  end
  check(event_count[0] >= 6, $sformatf("%0d lock events in 6 acquisitions", event_count[0]));
  check(event_count[3] == 0, $sformatf("%0d wrong-data events on clean channels", event_count[3]));
  check(event_count[4] == 0, $sformatf("%0d duplicate events with two polarizations",
                                       event_count[4]));
  check(align_count > 0, "no frame alignment was raised");
endtask

// ===========================================================================
// Common cycle slips, and a quarter turn of one polarization
// ===========================================================================

task automatic test_slips();
  int          slips = 6;
  int unsigned slip_events;

  start_test();
  format = 1;
  noise = 3.0;
  slip_pilots = 2;
  acquire_once(1'b0, "before slips");
  for (int n = 0; n < slips; n++) begin
    slip_events = event_count[2];
    set_gaps();
    run_frames(0.3 + 0.5 * rng.uniform());
    slip_both(rng.chance(1, 2) ? 1 : 3);
    run_frames(2.5);
    check(event_count[2] == slip_events + 1,
          $sformatf("slip %0d: %0d slip events, expected one", n, event_count[2] - slip_events));
    expect_acquired($sformatf("after slip %0d", n));
  end
  check(event_count[3] == 0, $sformatf("%0d wrong-data events after common slips",
                                       event_count[3]));

  // One polarization turned alone is no slip, and every pilot of it is wrong
  @(posedge clk);
  turns[1] = turns[1] + 1;
  run_frames(3.0);
  idle(8);
  check(event_count[3] >= 1, "no wrong-data event with one polarization a quarter turn off");
  check(status.wrong_data === 1'b1, "wrong data not held with one polarization off");

  // A new epoch resolves it again
  @(posedge clk);
  new_epoch(1'b0);
  run_frames(3.0);
  expect_acquired("after the epoch that follows the quarter turn");

  // Slips of single pilots are no slip with a slip count of three
  slip_pilots = 3;
  slip_events = event_count[2];
  slip_both(1);
  run_frames(2.5);
  check(event_count[2] == slip_events + 1, "slip with a count of three not reported once");
  expect_acquired("after a slip confirmed by three pilots");
endtask

// ===========================================================================
// Pilot phase error and pilot error count
// ===========================================================================

task automatic test_phase();
  int unsigned wrong_events;

  start_test();
  format = 1;
  noise = 3.0;
  phase_thresh = 24;
  err_thresh = 16;
  acquire_once(1'b0, "before the phase steps");

  // The false lock of 16-QAM leaves one output 28 degrees off
  @(posedge clk);
  angle[1] = 28.0 * PI / 180.0;
  run_frames(2.5);
  idle(8);
  check(status.wrong_data === 1'b1 && status.phase_ok === 1'b0,
        $sformatf("28 degrees: wrong data %0b, phase ok %0b", status.wrong_data,
                  status.phase_ok));
  check(status.lock === 1'b1, "28 degrees: frame lock lost");

  // A few degrees pass
  @(posedge clk);
  angle[1] = 5.0 * PI / 180.0;
  angle[0] = -4.0 * PI / 180.0;
  run_frames(2.5);
  expect_acquired("9 degrees apart");

  // A common angle is left to the carrier recovery and passes
  @(posedge clk);
  angle[0] = 24.0 * PI / 180.0;
  angle[1] = 24.0 * PI / 180.0;
  run_frames(2.5);
  expect_acquired("both outputs 24 degrees off");

  // The threshold is in steps of 2^-7 of the tangent of the difference: 10
  // degrees fail at 16 and pass at 32
  @(posedge clk);
  angle[0] = 5.0 * PI / 180.0;
  angle[1] = -5.0 * PI / 180.0;
  phase_thresh = 16;
  run_frames(2.5);
  idle(8);
  check(status.phase_ok === 1'b0 && status.wrong_data === 1'b1,
        "10 degrees apart passed a threshold of 16");
  phase_thresh = 32;
  run_frames(2.5);
  expect_acquired("10 degrees apart at a threshold of 32");

  // The 64-QAM false lock, split by the carrier recovery into half the
  // angle on each output
  @(posedge clk);
  format = 2;
  phase_thresh = 24;
  angle[0] = 7.5 * PI / 180.0;
  angle[1] = -7.5 * PI / 180.0;
  run_frames(2.5);
  idle(8);
  check(status.wrong_data === 1'b1 && status.phase_ok === 1'b0,
        $sformatf("64-QAM 15 degrees apart: wrong data %0b, phase ok %0b", status.wrong_data,
                  status.phase_ok));
  check(status.lock === 1'b1, "64-QAM 15 degrees apart: frame lock lost");

  // QPSK has twice the limit: 15 degrees pass, 25 fail
  @(posedge clk);
  format = 0;
  run_frames(2.5);
  expect_acquired("QPSK 15 degrees apart");
  @(posedge clk);
  angle[0] = 12.5 * PI / 180.0;
  angle[1] = -12.5 * PI / 180.0;
  run_frames(2.5);
  idle(8);
  check(status.wrong_data === 1'b1 && status.phase_ok === 1'b0,
        $sformatf("QPSK 25 degrees apart: wrong data %0b, phase ok %0b", status.wrong_data,
                  status.phase_ok));

  // Pilot errors of a noisy QPSK channel against a small threshold
  @(posedge clk);
  wrong_events = event_count[3];
  angle[0] = 0.0;
  angle[1] = 0.0;
  format = 0;
  noise = 40.0;
  err_thresh = 0;
  unlock_frames = 7;
  run_frames(4.0);
  idle(8);
  check(event_count[3] >= wrong_events + 2,
        $sformatf("%0d wrong-data events in four noisy frames", event_count[3] - wrong_events));
  check(status.lock === 1'b1, "noisy QPSK: frame lock lost");
  err_thresh = 255;
  phase_thresh = 255;
  run_frames(3.0);
  idle(8);
  check(status.wrong_data === 1'b0, "wrong data with both thresholds at their maximum");

  // A clean channel has no phase error at all, which passes thresholds of zero
  @(posedge clk);
  format = 1;
  noise = 0.0;
  err_thresh = 0;
  phase_thresh = 0;
  unlock_frames = 3;
  run_frames(3.0);
  expect_acquired("no noise, thresholds of zero");
endtask

// ===========================================================================
// Coefficient epochs and a swap while locked
// ===========================================================================

task automatic test_epochs();
  int              rounds = 6;
  int unsigned     unlocks;
  longint unsigned swap_at;

  start_test();
  first_number = 16'hFFC0;
  format = 2;
  noise = 2.0;
  acquire_once(1'b1, "before the epochs");
  unlocks = event_count[1];
  for (int n = 0; n < rounds; n++) begin
    set_gaps();
    run_frames(0.2 + 0.6 * rng.uniform());
    case (rng.range(0, 2))
      0: begin
        @(posedge clk);
        new_epoch(1'b0);
      end
      1: begin
        // A run of epochs in consecutive clocks
        for (int e = 0; e < 6; e++) begin
          @(posedge clk);
          new_epoch(1'b0);
        end
      end
      default: begin
        // An epoch with a new quadrant in both outputs
        @(posedge clk);
        new_epoch(1'b0);
        turns[0] = rng.range(0, 3);
        turns[1] = rng.range(0, 3);
      end
    endcase
    run_frames(3.5);
    expect_acquired($sformatf("epoch round %0d", n));
  end
  check(event_count[1] == unlocks, "frame lock lost across epochs");

  // The outputs change places while locked, with a new epoch that moves
  // neither output
  truth_check = 1'b1;
  @(posedge clk);
  source[0] = 0;
  source[1] = 1;
  new_epoch(1'b0);
  run_frames(4.0);
  expect_acquired("after the swap ends");
  @(posedge clk);
  source[0] = 1;
  source[1] = 0;
  run_frames(4.0);
  expect_acquired("after the swap returns without an epoch");

  // Swap in the middle of frame 0xFFFF, so that the swap is found on the
  // sync of frame 0 and frame 1 is the first number decoded after it
  swap_at = longint'(16'hFFFF - first_number) * FRAME_SYMBOLS + FRAME_SYMBOLS / 2;
  check(tx_next < swap_at, $sformatf("frame 0xFFFF already sent at symbol %0d", tx_next));
  while (tx_next < swap_at) @(posedge clk);
  source[0] = 0;
  source[1] = 1;
  run_frames(4.0);
  expect_acquired("after a swap found on the sync of frame 0");
  check(event_count[1] == unlocks, "frame lock lost across swaps");
  check(event_count[4] == 0, "duplicate events across epochs and swaps");
endtask

// ===========================================================================
// One polarization on both outputs
// ===========================================================================

task automatic test_duplicate();
  int offsets[6];
  int unsigned duplicates;

  offsets[0] = 0;
  offsets[1] = 1;
  offsets[2] = S + S / 2;
  offsets[3] = 7 * S + 3;
  offsets[4] = FRAME_SYMBOLS / 2;
  offsets[5] = FRAME_SYMBOLS / 2 + 300;

  start_test();
  format = 1;
  noise = 3.0;
  dup_frames = 2;
  truth_check = 1'b0;
  for (int n = 0; n < 6; n++) begin
    soft_reset(2);
    duplicates = event_count[4];
    @(posedge clk);
    source[0] = n % 2;
    source[1] = n % 2;
    delay[0] = 0;
    delay[1] = offsets[n];
    turns[0] = rng.range(0, 3);
    turns[1] = rng.range(0, 3);
    set_gaps();
    run_frames(7.0);
    idle(8);
    check(event_count[4] >= duplicates + 2,
          $sformatf("offset %0d: %0d duplicate events in seven frames", offsets[n],
                    event_count[4] - duplicates));
    check(status.lock === 1'b0, $sformatf("offset %0d: frame lock on one polarization",
                                          offsets[n]));
  end

  // Back to two polarizations: no more duplicates
  @(posedge clk);
  delay[1] = 0;
  acquire_once(1'b0, "after the duplicates");
  duplicates = event_count[4];
  run_frames(4.0);
  check(event_count[4] == duplicates, "duplicate events with two polarizations");
endtask

// ===========================================================================
// Loss of frame lock and a new hunt
// ===========================================================================

task automatic test_unlock();
  int rounds = 3;

  start_test();
  format = 0;
  noise = 4.0;
  unlock_frames = 2;

  // A hunt whose tracked sync moves before the lock
  lock_frames = 4;
  soft_reset(2);
  set_channel(1'b0);
  truth_check = 1'b0;
  run_frames(2.5);
  check(status.lock === 1'b0, "locked before four frames");
  @(posedge clk);
  delay[0] = 9;
  delay[1] = 9;
  run_frames(2.0);
  check(status.lock === 1'b0, "locked on a sync that moved");
  lock_frames = 3;
  run_frames(5.0);
  truth_check = 1'b1;
  run_frames(1.0);
  expect_acquired("after the moved hunt");
  for (int n = 0; n < rounds; n++) begin
    int unsigned unlocks = event_count[1];
    truth_check = 1'b0;
    @(posedge clk);
    delay[0] = delay[0] + rng.range(1, 40);
    delay[1] = delay[0];
    run_frames(real'(unlock_frames + lock_frames) + 6.0);
    check(event_count[1] == unlocks + 1,
          $sformatf("shift %0d: %0d unlock events", n, event_count[1] - unlocks));
    truth_check = 1'b1;
    run_frames(1.0);
    expect_acquired($sformatf("after shift %0d", n));
    unlock_frames = rng.range(0, 4);
  end

  // Pilots switched off drop the lock
  @(posedge clk);
  truth_check = 1'b0;
  pilots_on = 1'b0;
  run_frames(6.0);
  idle(8);
  check(status.lock === 1'b0, "frame lock held without pilots");
  pilots_on = 1'b1;
  run_frames(real'(lock_frames) + 4.5);
  truth_check = 1'b1;
  run_frames(1.0);
  expect_acquired("pilots back");
endtask

// ===========================================================================
// Hard and soft resets in mid-traffic
// ===========================================================================

task automatic test_resets();
  int rounds = 6;

  start_test();
  format = 1;
  noise = 3.0;
  for (int n = 0; n < rounds; n++) begin
    set_channel(rng.chance(1, 2));
    set_gaps();
    run_frames(1.0 + 4.0 * rng.uniform());
    if (rng.chance(1, 2)) begin
      hard_reset(rng.range(1, 4));
    end else begin
      soft_reset(rng.range(1, 5));
    end
    // Blocks from the first clock after the reset
    valid_num = 1;
    valid_den = 1;
    burst_on = 0;
    truth_check = 1'b1;
    run_frames(real'(lock_frames) + 5.5);
    expect_acquired($sformatf("after reset %0d", n));
  end
endtask

// ===========================================================================
// Everything at random
// ===========================================================================

task automatic test_random();
  int rounds = 24;

  start_test();
  first_number = rng.range(0, 65535);
  for (int n = 0; n < rounds; n++) begin
    @(posedge clk);
    format = rng.range(0, 2);
    noise = rng.chance(1, 4) ? 20.0 + 30.0 * rng.uniform() : 5.0 * rng.uniform();
    lock_frames = rng.range(0, 7);
    unlock_frames = rng.range(0, 7);
    slip_pilots = rng.range(0, 7);
    dup_frames = rng.range(0, 7);
    err_thresh = rng.chance(1, 3) ? rng.range(0, 255) : rng.range(0, 12);
    phase_thresh = rng.range(0, 255);
    truth_check = 1'b0;
    case (rng.range(0, 7))
      0: set_channel(rng.chance(1, 2));
      1: slip_both(rng.range(1, 3));
      2: begin
        // An operation of any kind, the shift with the channel delay it makes
        case (rng.range(0, 2))
          0: new_epoch(1'b0);
          1: new_epoch(1'b1);
          default: begin
            int l = rng.range(0, 1);
            int k = rng.range(-2, 2);
            if (delay[l] + k >= 0) begin
              delay[l] = delay[l] + k;
              new_epoch(1'b0, (l == 0) ? k : 0, (l == 1) ? k : 0);
            end
          end
        endcase
      end
      3: begin
        source[0] = rng.range(0, 1);
        source[1] = rng.range(0, 1);
        delay[1] = rng.chance(1, 2) ? 0 : rng.range(0, S + 2);
      end
      4: angle[rng.range(0, 1)] = 0.6 * (rng.uniform() - 0.5);
      5: soft_reset(rng.range(1, 3));
      6: counter_offset = rng.range(0, 4 * FRAME_BLOCKS);
      default: hard_reset(rng.range(1, 3));
    endcase
    set_gaps();
    run_frames(0.5 + 3.0 * rng.uniform());
  end
  check(event_count[0] > 0, "no lock in the random test");
endtask

// ===========================================================================
// Outputs whose pilots lie whole symbols apart, and the shift that aligns them
// ===========================================================================

// Lane 1 later than lane 0 by 'skew' symbols (earlier when negative)
task automatic set_skewed(input bit swapped, input int skew);
  set_channel(swapped);
  @(posedge clk);
  delay[0] = (skew < 0) ? -skew : 0;
  delay[1] = (skew < 0) ? 0 : skew;
endtask

// The report of a skewed channel, then a new epoch whose row shift moves the
// later lane onto the other: the pilot unit follows the shift and locks
// without a new hunt, and the report clears
task automatic test_skew();
  int skews[6] = '{1, -1, 2, -2, 3, -4};
  int unsigned unlocks;

  start_test();
  format = 1;
  noise = 3.0;
  for (int n = 0; n < 6; n++) begin
    int  skew = skews[n];
    int  locks;
    bit  move_lane0 = (n % 2) == 1;
    soft_reset(2);
    @(posedge clk);
    truth_check = 1'b0;
    set_skewed(n >= 4, skew);
    set_gaps();
    run_frames(real'(lock_frames) + 2.5);
    idle(8);
    check(status.lock === 1'b0, $sformatf("skew %0d: frame lock on skewed outputs", skew));
    check(status.skew_valid === 1'b1 && int'(status.skew) == skew,
          $sformatf("skew %0d: report valid %0b skew %0d", skew, status.skew_valid,
                    int'(status.skew)));
    check(int'(status.skew_epoch) == int'(epoch),
          $sformatf("skew %0d: report epoch %0d, blocks carry %0d", skew, status.skew_epoch,
                    epoch));

    // An epoch without a shift clears the report until both syncs are seen
    // again, and then gives it under the new epoch
    @(posedge clk);
    new_epoch(1'b0);
    run_frames(0.01);
    idle(8);
    check(status.skew_valid === 1'b0, $sformatf("skew %0d: report kept across an epoch", skew));
    run_frames(1.2);
    idle(8);
    check(status.skew_valid === 1'b1 && int'(status.skew_epoch) == int'(epoch),
          $sformatf("skew %0d: report after a plain epoch valid %0b epoch %0d", skew,
                    status.skew_valid, status.skew_epoch));

    // The shift of one row, in the block that starts its epoch
    locks = event_count[0];
    @(posedge clk);
    if (move_lane0) begin
      new_epoch(1'b0, delay[1] - delay[0], 0);
      delay[0] = delay[1];
    end else begin
      new_epoch(1'b0, 0, delay[0] - delay[1]);
      delay[1] = delay[0];
    end
    run_frames(0.1);
    idle(8);
    check(event_count[0] == locks + 1 && status.lock === 1'b1,
          $sformatf("skew %0d: no frame lock at the shift epoch (%0d lock events)", skew,
                    event_count[0] - locks));
    check(status.skew_valid === 1'b0, $sformatf("skew %0d: report after the shift", skew));
    unlocks = event_count[1];
    truth_check = 1'b1;
    run_frames(4.0);
    expect_acquired($sformatf("skew %0d after the shift", skew));
    check(event_count[1] == unlocks, $sformatf("skew %0d: lock lost after the shift", skew));
    check(status.skew_valid === 1'b0, $sformatf("skew %0d: report while locked", skew));
  end

  // Beyond the report range no skew is given
  soft_reset(2);
  @(posedge clk);
  truth_check = 1'b0;
  set_skewed(1'b0, 20);
  run_frames(real'(lock_frames) + 2.5);
  idle(8);
  check(status.skew_valid === 1'b0 && status.lock === 1'b0,
        $sformatf("skew 20: report valid %0b lock %0b", status.skew_valid, status.lock));
  check(event_count[4] == 0, "duplicate events on skewed outputs");
endtask

// ===========================================================================
// Delay reports of the coefficient operations
// ===========================================================================

// Waits until the transmitter reaches the given symbol of a frame
task automatic wait_frame_symbol(input int symbol);
  longint unsigned base = tx_next - tx_next % FRAME_SYMBOLS + longint'(symbol);
  if (base <= tx_next) base += FRAME_SYMBOLS;
  while (tx_next < base) @(posedge clk);
endtask

// Skewed outputs, then the aligning shift in the middle of a sync word:
// the histories follow the shift, so the straddled word is found and the
// adopted lock survives an UNLOCK count of one
task automatic straddle_shift(input int skew, input bit move_lane0, input bit gap_rotation,
                              input string what);
  int unsigned locks;
  int unsigned unlocks;
  soft_reset(2);
  truth_check = 1'b0;
  set_skewed(1'b0, skew);
  set_gaps();
  run_frames(real'(lock_frames) + 2.5);
  idle(8);
  check(status.skew_valid === 1'b1 && int'(status.skew) == skew,
        $sformatf("%s: report valid %0b skew %0d", what, status.skew_valid, int'(status.skew)));
  locks = event_count[0];
  unlocks = event_count[1];
  wait_frame_symbol(3 * PILOT_SPACING + PILOT_SPACING / 2);
  if (gap_rotation) begin
    // Shift and rotation in one gap, with no block between them
    idle(2);
    valid_num = 0;
    burst_on = 0;
    @(posedge clk);
  end else begin
    @(posedge clk);
  end
  if (move_lane0) begin
    new_epoch(1'b0, delay[1] - delay[0], 0);
    delay[0] = delay[1];
  end else begin
    new_epoch(1'b0, 0, delay[0] - delay[1]);
    delay[1] = delay[0];
  end
  if (gap_rotation) begin
    @(posedge clk);
    new_epoch(1'b0);
    @(posedge clk);
    valid_num = 1;
    valid_den = 1;
  end
  run_frames(0.1);
  idle(8);
  check(event_count[0] == locks + 1 && status.lock === 1'b1,
        $sformatf("%s: %0d lock events at the shift", what, event_count[0] - locks));
  check(status.skew_valid === 1'b0, $sformatf("%s: report after the shift", what));
  run_frames(2.2);
  idle(8);
  check(event_count[1] == unlocks && status.lock === 1'b1,
        $sformatf("%s: %0d unlock events after the shift", what, event_count[1] - unlocks));
endtask

task automatic test_delays();
  int unsigned unlocks;
  int unsigned report_epoch;

  start_test();
  format = 1;
  noise = 3.0;
  lock_frames = 3;
  unlock_frames = 3;
  acquire_once(1'b1, "before the loads");

  // A load in tracking whose set moves both outputs a symbol later: lock is
  // dropped at once, no pilot is marked at a stale position, and the hunt
  // finds the frame again
  unlocks = event_count[1];
  @(posedge clk);
  new_epoch(1'b1);
  delay[0] = delay[0] + 1;
  delay[1] = delay[1] + 1;
  run_frames(0.05);
  idle(8);
  check(event_count[1] == unlocks + 1 && status.lock === 1'b0,
        $sformatf("load in lock: %0d unlock events, lock %0b", event_count[1] - unlocks,
                  status.lock));
  run_frames(real'(lock_frames) + 4.5);
  expect_acquired("after the load");

  // A re-initialization that exchanges the outputs and moves them
  unlocks = event_count[1];
  set_gaps();
  @(posedge clk);
  new_epoch(1'b1);
  source[0] = 0;
  source[1] = 1;
  delay[0] = delay[0] + 2;
  delay[1] = delay[1] + 2;
  run_frames(real'(lock_frames) + 4.5);
  expect_acquired("after the re-initialization");
  check(event_count[1] == unlocks + 1, "re-initialization: lock not dropped once");

  // Rotations and a shift of both rows by the same amount keep frame lock
  unlocks = event_count[1];
  @(posedge clk);
  new_epoch(1'b0);
  run_frames(0.3);
  @(posedge clk);
  new_epoch(1'b0, 1, 1);
  delay[0] = delay[0] + 1;
  delay[1] = delay[1] + 1;
  run_frames(3.0);
  expect_acquired("after a common shift");
  check(event_count[1] == unlocks, "a rotation or a common shift dropped frame lock");

  // Aligning shifts across a sync word, with UNLOCK at one, and a shift
  // followed in the same gap by a rotation
  unlock_frames = 1;
  straddle_shift(1, 1'b1, 1'b0, "straddle +1 on lane 0");
  straddle_shift(-1, 1'b1, 1'b0, "straddle -1 on lane 0");
  straddle_shift(2, 1'b0, 1'b0, "straddle -2 on lane 1");
  straddle_shift(1, 1'b0, 1'b1, "shift and rotation in one gap");
  unlock_frames = 3;

  // A full turn of the epoch during a gap: every operation clears the
  // stored skew report, so the report of the old blocks never looks current
  soft_reset(2);
  truth_check = 1'b0;
  set_skewed(1'b0, 1);
  set_gaps();
  run_frames(real'(lock_frames) + 2.5);
  idle(8);
  check(status.skew_valid === 1'b1, "no skew report before the loads");
  report_epoch = status.skew_epoch;
  valid_num = 0;
  burst_on = 0;
  for (int n = 0; n < (1 << EPOCH_W); n++) begin
    @(posedge clk);
    new_epoch(1'b1);
    @(posedge clk);
  end
  idle(4);
  check(int'(epoch) == int'(report_epoch) && status.skew_valid === 1'b0,
        $sformatf("loads in a gap: epoch %0d, report epoch %0d valid %0b", epoch,
                  status.skew_epoch, status.skew_valid));
  valid_num = 1;
  valid_den = 1;
  run_frames(real'(lock_frames) + 2.5);
  idle(8);
  check(status.skew_valid === 1'b1 && int'(status.skew_epoch) == int'(epoch),
        "no skew report of the new epoch after the loads");

  // The same with lock held: the hunt runs again after the gap
  unlocks = event_count[1];
  set_channel(1'b0);
  truth_check = 1'b1;
  run_frames(real'(lock_frames) + 4.5);
  expect_acquired("before the loads in lock");
  valid_num = 0;
  burst_on = 0;
  for (int n = 0; n < (1 << EPOCH_W) + 3; n++) begin
    @(posedge clk);
    new_epoch(1'b1);
  end
  idle(4);
  set_gaps();
  run_frames(real'(lock_frames) + 4.5);
  expect_acquired("after the loads in lock");
  check(event_count[1] == unlocks + 1, "loads in a gap: lock not dropped once");
endtask

// ===========================================================================
// Phase-check windows across format switches
// ===========================================================================

task automatic test_formats();
  int unsigned wrong_events;

  start_test();
  format = 1;
  noise = 2.0;
  phase_thresh = 24;
  acquire_once(1'b0, "before the switches");

  // 15 degrees apart fail in 16-QAM and pass in QPSK
  @(posedge clk);
  angle[0] = 7.5 * PI / 180.0;
  angle[1] = -7.5 * PI / 180.0;
  run_frames(2.5);
  idle(8);
  check(status.wrong_data === 1'b1, "16-QAM 15 degrees apart passed");

  // A switch to QPSK at the received frame start: the window that ends there
  // is judged in 16-QAM and fails, the first QPSK frame passes
  wait_frame_symbol(FRAME_SYMBOLS / 2);
  switch_format = 0;
  switch_at = longint'(tx_next - tx_next % FRAME_SYMBOLS + FRAME_SYMBOLS);
  wrong_events = event_count[3];
  wait_frame_symbol(4 * S);
  idle(8);
  check(event_count[3] == wrong_events + 1 && status.wrong_data === 1'b1,
        $sformatf("16-QAM window before the switch: %0d wrong events, wrong data %0b",
                  event_count[3] - wrong_events, status.wrong_data));
  run_frames(1.1);
  idle(8);
  check(status.phase_ok === 1'b1 && status.wrong_data === 1'b0,
        $sformatf("first QPSK window: phase ok %0b", status.phase_ok));

  // A switch back in the middle of a frame: that window mixes formats and is
  // never judged, so the result stays until the first whole 16-QAM frame
  wait_frame_symbol(FRAME_SYMBOLS / 2);
  switch_format = 1;
  switch_at = longint'(tx_next + 5);
  wrong_events = event_count[3];
  wait_frame_symbol(4 * S);
  idle(8);
  check(event_count[3] == wrong_events && status.phase_ok === 1'b1,
        $sformatf("mixed window: %0d wrong events, phase ok %0b", event_count[3] - wrong_events,
                  status.phase_ok));
  run_frames(1.1);
  idle(8);
  check(event_count[3] == wrong_events + 1 && status.wrong_data === 1'b1,
        $sformatf("first whole 16-QAM window: %0d wrong events", event_count[3] - wrong_events));
endtask

// ===========================================================================
// Pilot amplitude of each output against the level of its format
// ===========================================================================

// Least operand as[o] = AS[o] >>> 3 that passes: the fraction 1/2, 11/16 or
// 13/16 of the nominal 14 * c, with the corner c = 128 * (m - 1) / sqrt(E)
function automatic int amplitude_limit(int f);
  real mean_power = (f == 0) ? 2.0 : (f == 1) ? 10.0 : 42.0;
  real fraction = (f == 0) ? 0.5 : (f == 1) ? 11.0 / 16.0 : 13.0 / 16.0;
  real corner = 128.0 * real'(levels(f) - 1) / $sqrt(mean_power);
  return int'($floor(fraction * 14.0 * corner + 0.5));
endfunction

// The window result once the channel has held for a whole frame, with the
// wrong events of the frame after it
task automatic expect_amplitude(input bit wrong, input string what);
  int unsigned wrong_events;
  run_frames(1.5);
  wrong_events = event_count[3];
  run_frames(1.0);
  idle(12);
  check(status.lock === 1'b1, $sformatf("%s: frame lock lost", what));
  check(status.wrong_data === wrong,
        $sformatf("%s: wrong data %0b, expected %0b", what, status.wrong_data, wrong));
  check(status.phase_ok === 1'b1, $sformatf("%s: phase ok %0b", what, status.phase_ok));
  if (wrong) begin
    check(event_count[3] > wrong_events, $sformatf("%s: no wrong event", what));
  end else begin
    check(event_count[3] == wrong_events,
          $sformatf("%s: %0d wrong events", what, event_count[3] - wrong_events));
  end
endtask

task automatic test_amplitude();
  int formats = 3;

  start_test();
  format = 1;
  noise = 2.0;
  acquire_once(rng.chance(1, 2), "before the amplitude steps");

  // Sums one LSB of as[o] either side of each limit, on each output alone
  @(posedge clk);
  noise = 0.0;
  angle[0] = 0.0;
  angle[1] = 0.0;
  for (int f = 0; f < formats; f++) begin
    int limit = amplitude_limit(f);
    @(posedge clk);
    format = f;
    expect_amplitude(1'b0, $sformatf("format %0d at the nominal level", f));
    for (int o = 0; o < NUM_POL; o++) begin
      for (int step = -1; step <= 1; step++) begin
        @(posedge clk);
        pilot_sum[o] = 8 * (limit + step) + rng.range(0, 7);
        expect_amplitude(step < 0, $sformatf("format %0d output %0d AS %0d, as %0d against %0d", f,
                                             o, pilot_sum[o], limit + step, limit));
      end
      @(posedge clk);
      pilot_sum[o] = 0;
    end
  end

  // The wrong-gain points of MDDA, with noise on both outputs
  @(posedge clk);
  noise = 2.0;
  format = 1;
  gain[0] = 0.36;
  expect_amplitude(1'b1, "16-QAM, X at 0.36");
  @(posedge clk);
  gain[0] = 1.0;
  gain[1] = 0.36;
  expect_amplitude(1'b1, "16-QAM, Y at 0.36");
  @(posedge clk);
  format = 2;
  gain[1] = 0.72;
  expect_amplitude(1'b1, "64-QAM, Y at 0.72");
  @(posedge clk);
  gain[1] = 0.9;
  expect_amplitude(1'b0, "64-QAM, Y at 0.9");
  @(posedge clk);
  format = 0;
  gain[0] = 0.45;
  gain[1] = 1.0;
  expect_amplitude(1'b1, "QPSK, X at 0.45");
  @(posedge clk);
  gain[0] = 0.55;
  expect_amplitude(1'b0, "QPSK, X at 0.55");
  @(posedge clk);
  gain[0] = 1.0;
  run_frames(2.5);
  expect_acquired("QPSK at the nominal gain again");
endtask

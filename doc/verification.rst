.. ============================================================================
.. verification.rst: testbench, test plan and results of the slice
.. ============================================================================

=========================
Wainscot-PDM Verification
=========================

1 Testbench
===========

1.1 Models
----------

The testbench is SystemVerilog with C models over DPI. Three models are
written from the specification alone.

* The bit-exact transaction model (``dv/model``) steps one clock at a time
  on the pins of the slice and gives every output bit, the APB read data
  and the error responses. It is built from stage models of the units,
  which the unit testbenches drive on their own.
* The channel emulator (``dv/chan``) sends random symbols of the three
  formats with the pilot scheme and frame numbers, applies a Jones matrix
  with PDL, DGD, Wiener phase noise, frequency offset, endless rotation and
  AWGN, shapes and samples at T/2, quantizes to 8 bits and inserts the gaps
  of the rate adapter. Its downstream part aligns the hard decisions to the
  sent labels, up to a polarization swap and a quadrant per polarization,
  and counts bit errors and LLR quality.
* The double-precision algorithm model (``dv/algo``) runs the same
  algorithm without quantization, with the same block update and the same
  loop delay, for the accuracy comparison.

1.2 Benches
-----------

The top-level bench (``dv/tb``) drives the slice through an APB driver and
an input source of random samples or emulator blocks with gap patterns. Its
scoreboard steps the bit-exact model in every clock with the pins driven to
the slice and compares every hard decision, LLR, pilot flag, frame start,
format, the interrupt and the APB response. A latency checker, independent
of the model, requires ``out_valid_o`` to equal the accepted input valid of
``L`` clocks earlier. A cycle watchdog ends a hung test. Tests start from a
random initial state of the slice.

Three units have benches of their own, because their state is hard to
reach from the ports: the adaptation loop (``dv/unit/adapt``, the blind
error unit and the gradient engine wired as in the slice), the carrier
recovery (``dv/unit/carrier``) and the pilot unit (``dv/unit/pilot``). Each
compares every output of its unit in every clock with the stage model. The
pilot bench sends frames of the pilot scheme from the channel emulator's
quadrant sequences through a channel of its own (lane swap, quarter turns,
static angles, delays, noise) and also checks, without the model, the
latency, the pilot flags and frame starts against the transmitted pilots,
and the lock, swap, quadrant corrections, frame number and frame check
after each acquisition.

Every test runs in both simulators. Every test ends with a pass line only
when it compared data, and fails on any mismatch, any assertion and the
watchdog.

2 Test plan
===========

2.1 Top-level tests
-------------------

The top-level tests are listed in the following table. Each runs in both
builds unless the table says otherwise.

==================  ===========================================================
Test                What it checks
==================  ===========================================================
smoke               reset, identification, random traffic against the model
registers           reset values, read and write of every field, PSLVERR for
                    unmapped, misaligned, read-only and illegal values, byte
                    strobes, W1C and clear-on-write counters
gaps                single, long, back-to-back and random gaps, bit-exact, with
                    the fixed latency
resets              hard and soft reset in mid-traffic, an APB access and an
                    input block in the first clock after each, what each keeps
commit_boundary     commits at the next boundary and at a target frame, the
                    collisions of a commit with shadow writes, requests and
                    cancels, a format change end to end
commit_gap          a commit pending over a gap longer than ``L`` and over a
                    loss of signal waits for its frame boundary
coef_load           staging writes, loads in traffic, in a long gap and in LOS,
                    snapshot consistency, load and snapshot in one write
los                 power drop mid-traffic, fast loss, LOS, freeze and resume
formats_identity    the three formats on the emulator with the identity
                    channel, bit-exact, BER against a bound
formats_ber         the three formats on random unitary Jones matrices
cma_qpsk            CMA acquisition of QPSK from the centre tap, product build
cma_qam16           CMA acquisition of 16-QAM from the centre tap, product build
cma_example         acquisition on the reference document's example matrix
carrier_noise       the three formats with Wiener phase noise at 2e-4 on the
                    identity channel, bit-exact, BER against an absolute bound
                    and within twice the double-precision model's BER on the
                    same samples
gain_range          GAIN_RANGE status, event and interrupt on commits into and
                    out of the stable range, saturation at 2^-2 without a
                    wrap, convergence at 2^-8
loop_latency        butterfly output to first use of the updated coefficients,
                    measured at the top level on single blocks after gaps
==================  ===========================================================

2.2 Unit tests
--------------

The unit tests are listed in the following table. Each runs in both builds.

====================  =========================================================
Test                  What it checks
====================  =========================================================
adapt loop_timing     an update from the block at clock 0 reaches the bank load
                      strobe at clock 11, the scaling of every gain shift and
                      leakage, the gating by freeze, adapt and operations
adapt random          random X and R with gaps, all formats, gains and commits
adapt coef_ops        loads, re-initializations and rotations alone and meeting,
                      priority, cancellation, a load that abandons a rotation
adapt full_scale      accumulators driven to full scale at both signs, then
                      re-initialization and rotation, with no wrap
adapt resets          hard and soft resets in mid-stream
carrier random        random blocks, every window, every format, gaps
carrier static_phase  constellations at static phases, estimate within one step
carrier phase_noise   Wiener phase noise at 2e-4 and 1e-3 and frequency offset
carrier gaps          gaps at every position relative to the look-ahead
carrier resets        hard and soft resets in mid-stream
pilot acquire         acquisition in every format, with and without swap, at
                      random quarter turns and gaps, frame numbers across the
                      wrap, no wrong-data event
pilot slips           common cycle slips of one and three quarter turns, each
                      reported once, one polarization turned alone reported
                      as wrong data and resolved again by a new epoch
pilot phase           a static 28 degree error on one output raises wrong data,
                      5 degrees pass, 10 degrees fail at a threshold of 16 and
                      pass at 32, pilot errors against the error threshold
pilot epochs          single epochs, epochs in consecutive clocks, new
                      quadrants at an epoch and a swap while locked, without
                      loss of lock
pilot duplicate       one polarization on both outputs 0, 1, S/2 and S symbols
                      apart raises duplicate events and never locks
pilot unlock          shifted pilots drop the lock and lock again, pilots
                      switched off drop the lock
pilot resets          hard and soft resets in mid-traffic, a block in the first
                      clock after each, acquisition after each
pilot random          random thresholds (zero included), noise, channels,
                      slips, epochs, counter offsets and resets
====================  =========================================================

2.3 Cases for units to come
---------------------------

The plan reviews gave cases for units that are not built yet. Their tests
join the plan with those units: a singularity during a false-lock search, a
rotation and a re-initialization requested in the same clock at the top
level, a swapped channel that acquires with no wrong-data event, a
false-lock rotation while frame-locked, a DPC false lock of about 28 degrees
that the pilot phase error must reveal, two rows converged on one
polarization one symbol apart, and a format change at a frame number chosen
by the transmitter. The pilot unit's own part of the cases of swap,
epochs, the 28 degree error and the duplicate rows is covered by the pilot
unit bench, and the top-level cases still wait for the sequencer and the
acquisition units.

3 Mutants
=========

One-line faults are drawn with ``shuf`` from the units' RTL lines, half in
control logic, and kept in ``dv/mutants/mutants.tsv`` as old text, new text
and the test that must catch each. They are deliberate test bugs, applied
only to a copy of the RTL. ``make mutants`` runs the rows of the units that
``dv/mutants/enabled_units.list`` names, which are the units whose own tests
pass. A build error or a time-out counts as an error, never as a kill.

4 Results
=========

The figures measured by ``make test`` are given in the following table.

===========================================  ==================================
Figure                                       Measured
===========================================  ==================================
latency, S = 16                              28 clocks on every block
latency, S = 4                               31 clocks on every block
butterfly output to coefficient in use       12 clocks (``loop_latency``)
BER with phase noise 2e-4, QPSK, 10.8 dB     4.5e-4, model 4.2e-4
BER with phase noise 2e-4, 16-QAM, 17.5 dB   1.05e-3, model 1.02e-3
BER with phase noise 2e-4, 64-QAM, 23.6 dB   6.4e-3, model 5.2e-3
acquisition of 16-QAM from the centre tap    0 of 4 random channels
===========================================  ==================================

The BER comparison with the double-precision model at one SNR per format
is not the required-SNR comparison of 0.3 dB, which needs an SNR sweep and
has not been run. The tests that fail for a known reason are listed, each
with its reason, in ``dv/tests/known_issues.list``.

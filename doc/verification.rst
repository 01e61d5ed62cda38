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
builds unless the table says otherwise. The channel tests formats_identity,
formats_ber, cma_qpsk, cma_qam16, cma_example and carrier_noise run the
blind path alone, with the sequencer held in CMA-QAM and the oscillator set
from FREQ_WORD, so that they compare with the double-precision model in its
blind mode. The lane tests of format_target and commit_boundary move the
received frame start by one symbol delay per lane. On the product build
four seeds run four lanes each (``+LANES=4``), and on the layout build one
run takes all four lanes.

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
                    cancels, a format change end to end, then, locked to the
                    emulated transmitter, a next-boundary commit written in
                    the frame before each of its switches, alone, after an
                    input gap longer than ``L`` and with a loss of signal
                    over the switch, the output format changing only at the
                    received frame start symbol of every lane
commit_gap          a commit pending over a gap longer than ``L`` and over a
                    loss of signal waits for its frame boundary
coef_load           staging writes, loads in traffic, in a long gap and in LOS,
                    snapshot consistency, load and snapshot in one write
los                 power drop mid-traffic, fast loss, LOS, freeze and resume
formats_identity    the three formats on the emulator with the identity
                    channel, bit-exact, BER against a bound
formats_ber         the three formats on random unitary Jones matrices, product
                    build
cma_qpsk            CMA acquisition of QPSK from the centre tap, product build
cma_qam16           CMA acquisition of 16-QAM from the centre tap, product
                    build
cma_example         acquisition on the reference document's example matrix,
                    product build
carrier_noise       the three formats with Wiener phase noise at 2e-4 on the
                    identity channel, bit-exact, BER against an absolute bound
                    and within twice the double-precision model's BER on the
                    same samples
gain_range          GAIN_RANGE status, event and interrupt on commits into and
                    out of the stable range (2^-9 in, 2^-8 out), saturation at
                    2^-2 without a wrap, convergence of QPSK at 2^-9
loop_latency        butterfly output to first use of the updated coefficients,
                    14 clocks on the CMA path, and the input-to-output latency
                    ``L``, measured at the top level on six single blocks after
                    gaps
events              one directed stimulus for each event reachable from the
                    ports, with its flag, its counter, the interrupt through
                    the mask and the clearing of both
pilot_lock          lock from several pilot positions with random quarter turns
                    and gaps, the position following the delay and the quadrant
                    corrections undoing the turns, with no wrong data
pilot_quadrants     each of the four quarter turns on each polarization and its
                    quadrant correction
pilot_swap          exchanged lanes reported and undone, with no wrong data at
                    any time
pilot_relock        pilots moved by a few symbols drop the lock and lock again
                    at the new position, a common slip reported once, one lane
                    turned alone reported as wrong data
format_target       format changes at frame numbers chosen by the transmitter
                    and committed for those frames, with the received frame
                    start at every lane: QPSK to 16-QAM to 64-QAM and back,
                    and single changes after an input gap longer than ``L``,
                    after a loss of signal before the target and with a loss
                    of signal over it; every symbol demapped in the format it
                    was sent in, no bit error on either side of a switch at
                    35 dB, and the output format changing only at the
                    received frame start symbol
format_outage       one change with an input gap longer than ``L`` and then a
                    loss of signal between the commit and the target frame,
                    with the frame start at lane 0
format_tracking     a change from QPSK to 16-QAM at a target frame in
                    SEQ_TRACK after the whole acquisition on a random unitary
                    matrix, with MDDA, DPC, the frequency loop and the
                    automatic LLR scale running, bit-exact, no bit error at
                    30 dB and the output format changing at the received
                    frame start symbol
dup_sync            both rows on polarization X one symbol apart raise one
                    singularity, the re-initialization puts row 1 on the
                    orthogonal complement of row 0, and the pilots then lock
acquire_easy        the whole acquisition sequence from reset on a random
                    unitary matrix to SEQ_TRACK with a false-lock search,
                    resolved pilots, MDDA and clean frames
acquire_swap        the same sequence on the identity matrix with exchanged
                    lanes, the swap reported with no wrong-data event
los_resume          loss of signal in SEQ_TRACK, taps, AGC gain and frequency
                    word at resume equal to those frozen at the fast loss, and
                    the pilots confirming the lock again
los_restart         the same outage with the pilots moved, so acquisition
                    restarts from the centre tap
sing_start          acquisition from a staged set with both rows on
                    polarization X, declared singular, re-initialized and taken
                    on to frame lock
op_collide          a software load during a false-lock rotation, a load in the
                    clock of the rotation request, and a singularity declared
                    in that clock, each with its cancellation and epochs
monitors            SNR, PDL and DGD readings from a noisy identity link and
                    from staged sets, and PDL after CMA-QAM converges on a
                    channel of known PDL
acq_target          16-QAM acquisition from the centre tap at the SNR of BER
                    1e-3, within 50,000 symbols, with the right assignment and
                    quadrant, over two channels in these runs
acq_false_lock      escape from a DPC false lock of 31 degrees by the
                    false-lock search, and no clean tracking with the search
                    made powerless, product build
acq_slips           QPSK with a linewidth of 1e-3 near the BER 1e-3 SNR, cycle
                    slips corrected, the right quadrant kept and the BER within
                    five times that of ideal detection 1 dB lower
==================  ===========================================================

2.2 Unit tests
--------------

The unit tests of the four unit benches (adapt, carrier, pilot and freq)
are listed in the following table. Each runs in both builds. The freq bench
compares the frequency estimator of the tracking unit with its stage model
in every clock.

====================  =========================================================
Test                  What it checks
====================  =========================================================
adapt loop_timing     an update from the block at clock 0 is written at the end
                      of clock 11 and reaches the bank load strobe at clock 13,
                      the scaling of every gain shift and leakage, the gating
                      by freeze, adapt and loads, and every coefficient
                      operation alone and during a rotation
adapt random          random X and R with gaps, all formats, gains and commits,
                      error modes, DPC and false-lock searches
adapt coef_ops        loads, re-initializations and rotations alone and
                      meeting, priority, cancellation, a load that abandons a
                      rotation
adapt full_scale      accumulators driven to full scale at both signs, then
                      re-initialization and rotation, with no wrap
adapt resets          hard and soft resets in mid-stream and during searches,
                      with requests in the first clock after each
adapt cma_start       plain CMA in every format, the modulus cost of QPSK on a
                      mixing channel falling from the centre tap, 16-QAM going
                      on from plain CMA to CMA-QAM
adapt dpc             the DPC loop latency of 15 clocks, static differential
                      phases of QPSK and 16-QAM removed by DPC and the search,
                      64-QAM false locks of DPC at about plus and minus 0.35
                      rad held and then left by the search
adapt false_lock      the best offset of the search within one step at static
                      differential phases in every format, the rotation with a
                      new epoch, saturating sums, and searches meeting loads,
                      holds, restarts and soft resets
adapt dd_error        the MDDA loop latency of 16 clocks, random traffic in
                      every format with random and estimated phases, MDDA
                      tracking a slightly mixed 16-QAM channel
adapt mode_switch     every coefficient step equal to one blind or one MDDA
                      update across switches of the error mode, one of them in
                      a gap
adapt gain_timing     commits of gain shift, leakage and DPC gain every few
                      clocks with an update in every clock, in every error mode
                      with and without DPC
carrier random        random blocks, every window, every format, gaps
carrier static_phase  constellations at static phases, estimate within one step
carrier phase_noise   Wiener phase noise at 2e-4 and 1e-3 and frequency offset
carrier gaps          gaps at every position relative to the look-ahead
carrier resets        hard and soft resets in mid-stream
pilot acquire         acquisition in every format, with and without swap, at
                      random quarter turns and gaps, frame numbers across the
                      wrap, no wrong-data event
pilot slips           common cycle slips of one and three quarter turns, each
                      reported once, one polarization turned alone reported as
                      wrong data and resolved again by a new epoch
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
freq offsets          coarse pull-in from one offset to the next up to 200 MHz
                      in QPSK, then 16-QAM and 64-QAM over longer windows
freq saturation       offsets beyond the range hold the word at the limit with
                      SAT set and never wrap to the other sign
freq drift            a slow drift across the range followed by the loop
freq hold             hold pulses and commits, and a long hold standing for a
                      loss of signal that keeps the word
freq manual           manual words, auto mode from a manual word, soft and hard
                      resets in mid-traffic
freq fine             the fine path on the carrier phase with phase noise and
                      slips, and the switch back to coarse
freq random           gaps, formats, commits, holds, configuration moves, soft
                      resets and fine switches at random
====================  =========================================================

2.3 Design review cases
-----------------------

The cases raised in the design reviews are mapped to the tests that cover
them in the following table. Top-level tests are named alone and unit tests
by bench and name.

==============================  ===============================================
Case                            Covering tests
==============================  ===============================================
a singularity during a          op_collide, with the singularity declared in
false-lock search               the clock of the rotation request, and adapt
                                resets, whose random re-initialization requests
                                can fall inside a search
a rotation and a                op_collide, adapt full_scale and adapt
re-initialization requested in  loop_timing
the same clock
a software load during a        op_collide, adapt coef_ops and adapt
rotation                        loop_timing
a swapped channel that          acquire_swap, pilot_swap and pilot acquire
acquires with no wrong-data
event
a false-lock rotation while     not covered at the top level, and pilot epochs
frame-locked                    for the pilot unit's part (new epochs and
                                quadrants while locked)
a DPC false lock of about 28    not covered at the top level, and pilot phase
degrees revealed by the pilot   for the pilot unit's part (acq_false_lock
phase error                     starts at 31 degrees and checks the escape by
                                the search, not the pilot phase error)
two rows converged on one       dup_sync and pilot duplicate
polarization one symbol apart
a format change at a frame      format_target, with the received frame start
number chosen by the            at every lane, and commit_boundary for
transmitter                     next-boundary commits
the same change with a gap      format_target and format_outage
longer than ``L`` and a LOS
before the target
a target frame that passes      format_target, whose commit then applies at the
during a loss of signal         first received frame start after the
                                realignment
loss of signal mid-track and    los_resume, and los_restart with the pilots
resume                          moved during the outage
==============================  ===============================================

3 Mutants
=========

One-line faults are drawn with ``shuf`` from the units' RTL lines, half in
control logic, and kept in ``dv/mutants/mutants.tsv`` as old text, new text
and the test that must catch each. The table holds 30 rows across the
units, 15 in control logic and 15 in the data path. They are deliberate
test bugs, applied only to a copy of the RTL. ``make mutants`` runs the rows
of the units that ``dv/mutants/enabled_units.list`` names, which are the
units whose own tests pass. The pilot and freq benches run the rows of
their own units. A build error or a time-out counts as an error, never as a
kill.

4 Results
=========

The figures measured by ``make test`` and by the target runs are given in
the following table, each with the make target that measured it.

=============================================  ====================================  ==================
Figure                                         Measured                              Make target
=============================================  ====================================  ==================
latency, S = 16                                29 clocks on every block              ``make test``
latency, S = 4                                 32 clocks on every block              ``make test``
butterfly output to coefficient in use         14 (CMA, CMA-QAM), 15 (DPC),          ``make test``
                                               16 (MDDA) clocks
acquisition of 16-QAM, 100 channels            100 of 100 within 50,000 symbols,     ``make acquire``
                                               mean 29,223 symbols
required SNR against the double-precision      QPSK 0.05 dB, 16-QAM 0.09 dB          ``make accuracy``
model, dfT = 2e-4
tracking penalty, 500 krad/s, 16-QAM           0.13 dB                               ``make tracking``
cycle slips at dfT = 1e-3, QPSK                8 slips corrected in 32 frames,       ``make test``
                                               BER 6.8e-3
=============================================  ====================================  ==================

The target runs ran once, in Verilator on the product build, and not in the
team simulator or on the layout build. The tests that fail for a known
reason are listed, each with its reason, in ``dv/tests/known_issues.list``.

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
``L`` clocks earlier. In every test the bench requires ``prdata_o`` and
``pslverr_o`` to be zero while ``rst_ni`` is low, at every rising edge in
hard reset, one time unit after time zero and one time unit after every
fall of ``rst_ni``. A cycle watchdog ends a hung test. Tests start from a
random initial state of the slice.

The scoreboard also checks the centre-tap invariant of the requirements in
every clock in which the sequencer is in SEQ_TRACK, in every top-level test
and target run. It reads the centre-tap matrix of the active bank from the
bit-exact model, which the comparison holds equal to the slice, and fails
the test in the first clock in which ``8*|det|^2 > P0*P1`` does not hold
in exact integers (section 14.1 of the microarchitecture). The least ratio
``|det|^2/(P0*P1)`` seen in SEQ_TRACK is printed at the end of each test.

Six benches test units alone, because their state is hard to reach
from the ports: the adaptation loop (``dv/unit/adapt``, the blind error
unit and the gradient engine wired as in the slice), the carrier recovery
(``dv/unit/carrier``), the pilot unit (``dv/unit/pilot``), the frequency
estimator (``dv/unit/freq``), the event counters (``dv/unit/events``) and
the tap monitor with the singularity check (``dv/unit/mon``).
The first four compare every output of their unit in every clock with the
stage model. The
pilot bench sends frames of the pilot scheme from the channel emulator's
quadrant sequences through a channel of its own (lane swap, quarter turns,
static angles, delays, noise) and also checks, without the model, the
latency, the pilot flags and frame starts against the transmitted pilots,
and the lock, swap, quadrant corrections, frame number and frame check
after each acquisition.

Every test runs in Verilator and in the team simulator, in CI or in
``make regress`` (section 1.3). A test passes only when the simulator
exits with 0 and its log holds TEST PASSED and no failure line. Failure
lines are TEST FAILED, a simulator error or fatal report, and a failed
assertion in the words of either simulator. Before its verdict, every
top-level test checks that the scoreboard compared at least one output
block with the model, and exactly as many as the block checker saw leave
the slice.

A test on the known-issues list is entered with its bench, build, name and
seed, one or more patterns and its reason
(``bench build test seed | "pattern" ... | reason``). It counts as a known
failure only when it fails the way its entry gives. The bench must end
with its verdict, every failed check that it prints must hold one of the
patterns, and the log must show no mismatch with the model, no watchdog,
no failed assertion and no early end. A time-out or a test that cannot
run is never a known failure. A listed test that passes is reported with
a note and does not fail the run.

1.3 Runs
--------

The test lists ``dv/tests/unit.list`` and ``dv/tests/top.list`` name each
test with its bench, build and seed. The simulation runs of CI
(``make ci``, which ``.ci/run`` calls) and of ``make regress``, which is
run by hand and is not part of CI, are given in the following table.

=====================  ===============================  ===============================
Runs                   CI (``make ci``)                 ``make regress``
=====================  ===============================  ===============================
Verilator, product     every listed test                every listed test
build                  (``make test-verilator``)
Verilator, layout      every listed test                every listed test
build                  (``make test-verilator``)
team simulator,        the tests of                     every listed test
product build          ``dv/tests/team_product.list``
                       (``make test-team``)
team simulator,        every listed test                every listed test
layout build           (``make test-team``)
mutants                every mutant of section 3 in     none
                       the team simulator on the
                       layout build (``make mutants``)
=====================  ===============================  ===============================

``make regress`` also runs the tests of ``dv/tests/long.list`` in both
simulators, which CI leaves out because each is long and known to fail
(fmt_run_low, section 2.1).

``make test`` runs the three test targets of CI, ``test-models``,
``test-verilator`` and ``test-team``. CI also runs the proofs of section 4
(``make formal``) and the proofs of the equivalent mutants
(``make mutant-proofs``). The coverage of section 6 is taken from the
Verilator runs of CI on both builds. Each target of ``make ci`` prints its
wall and CPU time.

Before the mutants, each test that a mutant names runs once in the team
simulator on the unmutated RTL, with the mutant runner's own commands. This
run is not a repeat of the run of ``make test-team``, which simulates the
design in two states from random register values, while the mutant runner
simulates it in four states, and two of these tests (``adapt random 1`` and
``carrier random 1`` of the layout build) are not in the lists.

The product subset holds the tests that reach each unit and feature at
S = 16 in the team simulator, as the following table gives. The other
tests of the product build take these features to further cases, lanes
and seeds, and run in Verilator in CI and in both simulators in
``make regress``.

==============================================  ===================================
Unit or feature                                 Tests of the subset
==============================================  ===================================
every unit against the model in every clock     ``smoke``
ingress, gaps, LOS, AGC                         ``gaps``, ``los``
butterfly, coefficient loads and snapshots      ``coef_load``
registers, shadows, resets                      ``registers``, ``resets``
APB response in hard reset, access held         ``apb_reset_outputs``,
through it                                      ``apb_reset_held``
commits at the boundary and at a target         ``commit_boundary`` (lanes 0 to 3)
frame, format change, lanes of the frame start
events, counters, interrupt                     ``events``, ``events saturation``
demapper, three formats                         ``formats_identity``
loop latency, gradient engine, gains            ``loop_latency``, ``adapt loop_timing``
coefficient operations and cancellation         ``op_collide``
blind error unit, CMA, CMA-QAM, DPC,            ``acquire_easy``
false-lock search, MDDA, sequencer to
tracking, pilot lock and quadrants
frequency estimator                             ``acquire_easy``, ``freq offsets``
pilot phase check, wrong data                   ``pilot phase``
singularity check and re-initialization         ``dup_sync``
SNR, PDL and DGD monitors, LLR scale            ``monitors``
skew report and output skew alignment           ``skew_shift``
==============================================  ===================================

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
run takes all four lanes. Every top-level test takes ``+LEAK=n``, which
writes ADAPT.LEAK after the reset and commits it, so that a test can be run
with another leakage than the reset value. No list entry uses it.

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
apb_reset_outputs   ``prdata_o`` and ``pslverr_o`` zero before the first edge
                    after power-up, and from the fall of ``rst_ni`` when it
                    cuts the access phase of a read of ID, of an unmapped and
                    of an unaligned address (the master drops its select at
                    the fall), then the same reads after the reset
apb_reset_held      an access phase that the master holds through a hard reset
                    of 2 to 6 clocks, its setup phase before the fall, in the
                    clock of the fall or in the reset, completes in the first
                    clock after the rise: legal writes of FORMAT and
                    EVENT_MASK take effect, writes to ID, to an unmapped
                    address and of FORMAT 3 fail with no effect, reads of ID
                    and of FORMAT at its reset value return their data and
                    unmapped and unaligned reads fail, with the response zero
                    and ``pready_o`` low throughout the reset
commit_boundary     commits at the next boundary and at a target frame, the
                    collisions of a commit with shadow writes, requests and
                    cancels, a format change end to end, then, locked to the
                    emulated transmitter, a next-boundary commit written in
                    the frame before each of its switches, alone, after an
                    input gap longer than ``L`` and with a loss of signal
                    over the switch (the commit waiting for the relock),
                    the output format changing only at the received frame
                    start symbol of every lane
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
cma_example         acquisition on the example matrix (33) of section IV.A
                    of Electronic Polarization Control Algorithms for
                    Coherent Optical Transmission, product build
carrier_noise       the three formats with Wiener phase noise at 2e-4 on the
                    identity channel, bit-exact, BER against an absolute bound
                    and within twice the double-precision model's BER on the
                    same samples
gain_range          GAIN_RANGE status, event and interrupt on commits into and
                    out of the stable range (2^-9 in, 2^-8 out), saturation at
                    2^-2 without a wrap, convergence of QPSK at 2^-9
loop_latency        butterfly output to first use of the updated coefficients,
                    15 clocks on the CMA path, and the input-to-output latency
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
monitors            SNR at the BER 1e-3 point of each format with the taps at
                    the identity, four consecutive windows of the reset
                    SNR_WINDOW (``+SNR_READINGS`` sets their number) each
                    against its bound; PDL and DGD of staged sets; PDL of
                    3 dB of 16-QAM along the Y axis and at 45
                    degrees after the full acquisition at the BER 1e-3 SNR,
                    the mean of 16 consecutive evaluations from eight frames
                    into tracking against its bound; bounds from the monitor
                    accuracy of the microarchitecture; with ``+MON_FULL=1``
                    (``make monitors-long``) PDL of 0 to 3 dB in every format
monitors_dgd        DGD of 0.5 and 1 symbol between the transmitted
                    polarizations, alone and followed by a 45-degree
                    rotation, in tracking of QPSK at its BER 1e-3 SNR, the
                    mean of 16 consecutive evaluations against the monitor
                    accuracy; with ``+MON_FULL=1`` every quarter symbol from
                    0 to 1
cma_modulus         plain CMA with the reset QPSK modulus and with a committed
                    modulus of 12000, bit-exact, the tap gain at least 5 %
                    lower with the lower modulus
acq_target          16-QAM acquisition from the centre tap at the SNR of BER
                    1e-3, within 50,000 symbols, with the right assignment and
                    quadrant, over two channels in these runs; with
                    ``+FORMAT=2`` 64-QAM at its own SNR (``make
                    acquire-qam64``, 100 channels without offset)
acq_false_lock      escape from a DPC false lock of 31 degrees by the
                    false-lock search, and no clean tracking with the search
                    made powerless, product build
acq_slips           QPSK with a linewidth of 1e-3 near the BER 1e-3 SNR, cycle
                    slips corrected, the right quadrant kept and the BER within
                    five times that of ideal detection 1 dB lower
dpc_false_lock      64-QAM from a staged set with row 0 turned by 20 degrees
                    against row 1, held in SEQ_DPC at a DPC gain of 2^-8 with
                    no search: the differential phase of the centre taps stays
                    in the DPC false lock; a short DPC duration then lets the
                    search rotate out of it, and the slice tracks with the
                    right assignment and quadrant
dpc_false_missed    the same false lock, then a search of no pairs and the
                    hunt: the phase check must keep the sequencer out of
                    SEQ_TRACK while the false lock lasts
dpc_phase_wrong     16-QAM with 28 degrees left after a search of no pairs,
                    adaptation off: the pilots lock, the phase check raises
                    WRONG and PILOT_STATUS.WRONG_DATA and keeps the sequencer
                    out of SEQ_TRACK; the search run again by the hunt rotates
                    the set and the slice tracks with clean frames
dpc_false_caught    the 64-QAM false lock staged at 16 degrees in the layout
                    build and 13 degrees in the product build, the smallest
                    starts from which seed 1 was seen to hold it with the
                    reset leakage (section 5), held in SEQ_DPC, then a
                    search of no pairs and the hunt: the pilots lock, the
                    phase check raises WRONG and keeps the sequencer out of
                    SEQ_TRACK, and the search of the reset length rotates
                    the set out of the false lock into clean tracking
phase_alarm         each format acquires on a random unitary matrix at 30 dB
                    and tracks at its BER 1e-3 SNR: no wrong-data report and
                    no sequencer move, and the mean and deviation of the
                    differential phase of every judged window within their
                    bounds around the derived deviation (65,536 symbols per
                    format, 10 million in ``make phase-alarm``)
dpc_lock_rotate     a search started by FLS_CMD in SEQ_TRACK turns the
                    differential phase by about 82 degrees while the pilots
                    hold frame lock: the quadrant is resolved again with no
                    WRONG, UNLOCK or LOCK event, the sequencer stays in
                    SEQ_TRACK and the frames after it are clean
load_at_ack         a software load left pending through a soft reset and
                    the load that the move to SEQ_INIT requests in the clock
                    of its acknowledge: both are applied, in consecutive
                    clocks, and SEQ_INIT moves on with the second
init_los            LOS declared in the first clock of SEQ_INIT (GAP_LIMIT of
                    1, DEBOUNCE of 1): the staged load is applied under LOS,
                    the state is frozen for the whole loss and moves on at the
                    end of the first clock without LOS
rotate_stale        a load applied in the clock in which the false-lock search
                    decides, so that its rotation request carries an old
                    epoch: the request is dropped, counted as a CANCEL and
                    read as CANCELLED; then a load in the picking clocks
                    restarts the search, which ends K pairs later and rotates
seq_reinit          re-initializations of a singular set applied in SEQ_HUNT
                    (one SEQ event to SEQ_SEARCH and a new search) and in
                    SEQ_SEARCH (no SEQ event, the search ends K pairs after the
                    re-initialization)
hunt_restart        hunts of 8 blocks with RETRIES of 1 on random input: one
                    retry, then SEQ_RESTART with an identity load although a
                    staged set was loaded, round after round
snr_zero            a constant input that lands exactly on the QPSK levels
                    gives a zero error power and an SNR of 255 over a window
                    of one block, and a nearby input reads below 255
acquire_qpsk,       QPSK, 16-QAM and 64-QAM, one test each, from the centre
acquire_qam16,      tap through the whole sequence into SEQ_TRACK, on a random
acquire_qam64       unitary matrix with 2 dB PDL at the format's BER 1e-3 SNR,
                    with the right assignment and quadrant, and the BER within
                    the bound below of the double-precision model's on the
                    same window
skew_shift          staged rows on X and Y whose outputs lie SKEW symbols apart
                    (+1 and -1 in both builds, +2 and -2 in the product
                    build): one shift puts both main taps on the centre tap,
                    with the row shifts in SKEW, and the slice tracks with the
                    transmitted assignment and quadrants and no restart
skew_dgd            the same with a skew of one symbol on a channel with half a
                    symbol of DGD, main taps within one T/2 position of the
                    centre
dup_centre          rows on X at taps 5 and 3 (T = 7) or 7 and 3 (T = 11): the
                    re-initialization centres row 0 before it forms row 1, and
                    the slice tracks with both main taps on the centre tap and
                    no shift
dup_cma             a duplicate-polarization start reached by CMA from the
                    centre tap, not staged: QPSK at 18 dB on a channel with one
                    symbol of DGD and a random unitary matrix, taking the first
                    of six channels from ``+DUP_CHANNEL`` on which the slice
                    declares a singularity with its rows, just before the
                    re-initialization, at in-band delays at least 1.5 taps
                    apart (both on one polarization, outputs a symbol apart);
                    the re-initialization centres row 0 on its in-band delay,
                    and the slice tracks with the transmitted assignment and
                    quadrants and both main taps within one T/2 position of
                    the centre
skew_load           a software load while the shift is computed: no shift from
                    the report of the old epoch, one shift from the new one
skew_reinit         a singularity while the shift is computed: the
                    re-initialization replaces the shift
skew_los            a loss of signal while the shift is computed: the
                    computation is dropped, and the one shift follows once the
                    signal is back
skew_restart        rows one symbol further apart than a shift can take, with
                    adaptation off: the skew is reported in SEQ_HUNT and
                    restarts acquisition with no shift
fmt_pairs           six format switches in SEQ_TRACK, one for every ordered
                    pair of formats, at frames chosen by the transmitter, with
                    the automatic LLR scale over windows of 32 blocks: the
                    first SNR result after each switch comes 32 blocks after
                    the switch block, its code and the scale of the new format
                    are noted, and there is no wrong-data event, no change of
                    the sequencer state and no bit error at 35 dB
fmt_run             50 switches between QPSK and 16-QAM in SEQ_TRACK, one every
                    two frames, at the SNR of a 16-QAM BER of 1e-3: no
                    wrong-data event, no change of the sequencer state and no
                    symbol demapped in another format than sent
fmt_run_low         fmt_run at the SNR of a QPSK BER of 1e-3, in
                    ``make regress`` only and on the known-issues list
fmt_search          a format switch at a target frame half a frame into a
                    false-lock search of two frames of pairs: the search ends
                    at least its pairs after the switch, in 16-QAM, and the
                    frames on both sides are clean
commit_lock         commits of both kinds written between frame lock and the
                    realignment, at every lane as in commit_boundary: the
                    target commit names a frame that the free-running counter
                    has passed, and both land at the received frame start,
                    the target at its frame and the other at the first
                    boundary of the realigned counter
commit_los          a next-boundary commit written during a loss of signal in
                    SEQ_TRACK, at several lanes: it stays pending until the
                    sequencer is back in SEQ_TRACK and lands at the boundary
                    after the one of that clock, at the received frame start
load_offcentre      a software load in SEQ_TRACK of a set with both main taps
                    one symbol later: one loss of lock and no wrong data, and
                    the slice tracks again with the pilots one symbol later
                    and clean frames
reinit_dgd          both rows staged on X on a channel with half a symbol of
                    DGD: the re-initialization makes the pilot unit hunt
                    again, and the slice tracks with the transmitted
                    assignment and quadrants
los_loads           128 software loads, twice the epochs, in a loss of signal
                    from an idle input, of a set with both main taps one
                    symbol later: one loss of lock, the pilots found one
                    symbol later and confirmed in SEQ_RESUME, clean frames
sync_straddle       a shift that lands between pilots 3 and 4 of a sync word,
                    placed by a first run that measures where the shift lands:
                    with UNLOCK of 1 the moved histories must match that sync
                    word, so lock is kept into SEQ_TRACK
skew_rotate         a false-lock rotation applied while the shift is computed,
                    or cancelled by the shift request: the shift comes from
                    the report of the new epoch, once, and the slice tracks
gain_staged         16-QAM with the centre tap of M00 staged at 0.59 of unity,
                    adaptation off until SEQ_TRACK and MDDA for ten frames
                    after: a WRONG event, and at most two frames delivered in
                    SEQ_TRACK with an output above a BER of 0.1 (the BER of
                    each output per frame from the downstream model)
sing_unitary        a unitary set of components 1800 loaded on the centre tap
                    in SEQ_CMA with adaptation on and a zero input: no check
                    finds it low over 16 checks, with no SINGULAR event, no
                    re-initialization and the set unchanged
sing_track          QPSK through a fixed unitary matrix, with its inverse at
                    1.75 of unity loaded on the centre tap and the AGC gain
                    settling from unity: the slice reaches SEQ_TRACK and
                    holds it for 8,192 blocks, some 250 checks, with no
                    singularity, no re-initialization and clean frames
==================  ===========================================================

Every skew test also checks, in every clock, that no shift is applied while
the skew report holds an epoch other than that of the active bank.

Every top-level test in tracking runs its formats at or above their BER
1e-3 SNR, the lowest operating SNR for which the phase check of section
13.5 of the microarchitecture is derived. A run that switches between two
formats therefore takes the SNR of the higher one, and fmt_run runs at
16.54 dB. At the QPSK point of 9.80 dB a 16-QAM frame has a BER of about
6e-2. In the Verilator run of the layout build at that SNR the carrier
recovery began to slip in the first 16-QAM frame, most 16-QAM frames
exceeded PILOT.ERR_THRESH, and each WRONG event returned the sequencer to
SEQ_DPC as specified. Where frame lock was lost too, a target commit
waited while the frame number was stale and then while the frame was held,
so it could not apply at its frame. That run is kept as fmt_run_low, in
``make regress`` only, and stays on the known-issues list.

The dpc tests run on the identity channel with no frequency offset, so
that the differential phase of the slice can be read from its centre taps.
The common carrier recovery leaves each output half of the differential
phase away from its ideal point, and the phase check judges the difference
between the two outputs, so it sees the whole 28 degrees.

The double-precision model in the acquire tests runs its timed sequence
with the reset durations and gains of the slice, and tracks after a fixed
hunt instead of pilots, so its downstream model resolves the quadrants.
Both downstream models count the same window of blocks, which starts two
frames after both the slice and the model track. The slice passes when

``BER_slice <= 1.5 * BER_model + 20 / bits``,

where ``bits`` is the number of bits that the slice's window counted. A
required SNR 0.3 dB higher raises the BER by a factor of 1.37 to 1.42 at
1e-3 in the three formats, so the factor of 1.5 holds the 0.3 dB accuracy
target with a small allowance for the spread of the counts, and the 20
errors cover windows with few errors.

The acquisition, accuracy and tracking targets are those of the product
build (S = 16, T = 11), on which ``make acquire`` (acq_target), ``make
accuracy`` (target_accuracy) and ``make tracking`` (target_tracking) run,
and the layout build is not held to them. The rotation of target_tracking
turns the state of polarization on the Poincare sphere at 500 krad/s, so
the Jones rotation angle turns at 250 krad/s.

2.2 Unit tests
--------------

The unit tests of the six unit benches (adapt, carrier, pilot, freq,
events and mon) are listed in the following table. Each runs in both
builds. The
freq bench compares the frequency estimator of the tracking unit with its
stage model in every clock. The events bench runs the event counters with a
width of 4 bits, so that saturation is reached, against a reference of its
own.

====================  =========================================================
Test                  What it checks
====================  =========================================================
adapt loop_timing     an update from the block at clock 0 is written at the end
                      of clock 12 and reaches the bank load strobe at clock 14,
                      the scaling of every gain shift and leakage, the gating
                      by freeze, adapt and loads, and every coefficient
                      operation alone and during a rotation
adapt random          random X and R with gaps, all formats, gains and commits,
                      error modes, DPC and false-lock searches
adapt coef_ops        loads, re-initializations with a centring shift, row
                      shifts and rotations alone and meeting, priority,
                      cancellation, a load that abandons a rotation
adapt full_scale      accumulators driven to full scale at both signs, then
                      re-initialization and rotation, with no wrap
adapt resets          hard and soft resets in mid-stream and during searches,
                      with requests in the first clock after each
adapt cma_start       plain CMA in every format with commits of random moduli,
                      the modulus cost of QPSK on a mixing channel falling
                      from the centre tap, 16-QAM going on from plain CMA to
                      CMA-QAM
adapt dpc             the DPC loop latency of 16 clocks, static differential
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
adapt fls_saturate    a QPSK search of 18,000 pairs at a differential phase of
                      pi/4 that takes W_0 to 2^32 - 1 and still picks offset 8
                      and rotates
adapt fls_restart     a load in the picking clocks of a search: the result is
                      abandoned, K new pairs are collected and the same offset
                      is picked
adapt dd_saturate     butterfly outputs at full scale with random level
                      indices: the MDDA error saturates at 2047 and -2048 and
                      never wraps to the other sign
adapt mode_switch     every coefficient step equal to one blind or one MDDA
                      update across switches of the error mode, one of them in
                      a gap
adapt gain_timing     commits of gain shift, leakage and DPC gain every few
                      clocks with an update in every clock, in every error mode
                      with and without DPC
carrier random        random blocks, every window, every format, gaps, and
                      full-scale X that saturates Z in at least one block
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
                      9 degrees between the outputs pass and a common 24
                      degrees pass, 10 degrees apart fail at a threshold of 16
                      and pass at 32, 15 degrees apart fail in 64-QAM and pass
                      in QPSK, 25 apart fail in QPSK, pilot errors against the
                      error threshold
pilot epochs          single epochs, epochs in consecutive clocks, new
                      quadrants at an epoch and a swap while locked, without
                      loss of lock
pilot duplicate       one polarization on both outputs at six offsets from 0 to
                      more than half a frame raises duplicate events and never
                      locks
pilot unlock          shifted pilots drop the lock and lock again, pilots
                      switched off drop the lock
pilot resets          hard and soft resets in mid-traffic, a block in the first
                      clock after each, acquisition after each
pilot random          random thresholds (zero included), noise, channels,
                      slips, epochs, counter offsets and resets
pilot skew            skews of -4 to 3 symbols reported with their epoch,
                      cleared by an epoch without a shift until both syncs are
                      seen again, and a shift epoch that moves the tracked lane
                      and locks without a new hunt; no report for 20 symbols
pilot delays          delay reports of the coefficient operations: an aligning
                      shift in the middle of a sync word with UNLOCK of one, a
                      shift followed in the same gap by a rotation, a load in
                      tracking that moves both outputs a symbol later, a
                      re-initialization that exchanges and moves them,
                      rotations and equal shifts that keep lock, and a full
                      turn of the epoch during a gap with and without lock
pilot formats         phase-check windows across format switches: 15 degrees
                      between the outputs fail in 16-QAM and pass in QPSK, the
                      window that ends at a switch is judged in its own format,
                      and a window that a switch in mid-frame splits is never
                      judged
pilot amplitude       pilot sums of each output one step of ``as[o]`` below, at
                      and above the amplitude limit of each format, with the
                      limits computed by the bench from the nominal corner,
                      raise wrong data and a WRONG event only below it and
                      keep PHASE_OK, and one output at 0.36 of the nominal
                      gain in 16-QAM, 0.72 in 64-QAM or 0.45 in QPSK raises
                      wrong data while 0.9 in 64-QAM and 0.55 in QPSK pass
freq offsets          coarse pull-in from one offset to the next up to 200 MHz
                      in QPSK, then 16-QAM and 64-QAM over longer windows
freq saturation       offsets beyond the range hold the word at the limit with
                      SAT set and never wrap to the other sign
freq drift            a slow drift across the range followed by the loop
freq hold             hold pulses and commits, and a long hold standing for a
                      loss of signal that keeps the word
freq manual           manual words, auto mode from a manual word, soft and hard
                      resets in mid-traffic
freq reset_auto       auto mode from a manual word beyond the limit one to
                      three clocks after a hard reset, with the fine path on
                      and off: the word is clamped to the limit with SAT set
                      and then pulls in to 30 MHz
freq fine             the fine path on the carrier phase with phase noise and
                      slips, and the switch back to coarse
freq angle_busy       windows of one, two and four blocks in back-to-back traffic:
                      results that arrive while the angle engine is busy are
                      dropped, and the word steps at most once in 15 clocks
freq random           gaps, formats, commits, holds, configuration moves, soft
                      resets and fine switches at random
events saturation     flags, mask, interrupt and 4-bit counters against a
                      reference in every clock, every counter held at 15 under
                      further events, clears in the clock of an event
mon constructed       PDL, DGD, epoch, VALID and the row delays of the tap
                      monitor against the model for pure row delays of every
                      tap, rotations with and without row delays, PDL of 0 to
                      6 dB on the axes and at 45 degrees, AGC gains that add
                      or undo a column loss, a swap, near-singular and
                      singular sets (the largest DGD code), full-scale taps,
                      a zero set and zero gains, with the copy, write and
                      restart clocks of every evaluation
mon random            random sets of four magnitude ranges, gains and epochs
                      changed at random clocks, so that copies meet changes,
                      and clear_i at random clocks
mon sing_scale        every singularity decision and declaration against
                      steps 1 to 5 of the check computed in unbounded
                      integers and against the model, at the centre tap and
                      as tap sums, for each normalized scale of 1,024 to
                      2,047: orthogonal rows of equal power (the largest
                      determinant at 2,047 in four phases), random unitary
                      sets and sets near the limit, with FRACTION over 1 to
                      255
mon sing_random       the same against random, unitary, near-limit and rank-one
                      sets, with TAP_SUM, FRACTION, CHECKS, the enable and the
                      two epochs changed at random clocks, so that evaluations
                      are dropped and low counts cleared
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
a false-lock rotation while     dpc_lock_rotate, and pilot epochs for the
frame-locked                    pilot unit's part (new epochs and quadrants
                                while locked)
a DPC false lock of about 28    dpc_phase_wrong (28 degrees staged with
degrees revealed by the pilot   adaptation off) and pilot phase;
phase error                     dpc_false_missed for the 64-QAM false lock of
                                DPC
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
outputs skewed by whole         skew_shift, skew_dgd and pilot skew
symbols on different
polarizations
a re-initialization of rows     dup_centre
off the centre
the part of the centre-tap      the centre-tap check of the scoreboard in
start outside the signal band   every top-level test and target run, the
left in the taps: monitors      runs of ``make tracking`` among them,
that read low, centroids        monitors, monitors_dgd, dup_cma and the
pulled to the centre, and a     leakage measurement of ``make leak-sweep``
centre tap near singular in
tracking
PDL read low by the MMSE        mon constructed (near-singular and singular
solution, D formed without the  sets), mon random, monitors and
common delay, det(H0) = 0       ``make monitors-long``
a stale skew report and a       skew_shift, skew_load, skew_reinit, skew_los,
shift that meets a load, a      skew_rotate and pilot skew, and the
re-initialization, a rotation   coefficient-operation proof with a free shift
or a loss of signal             request
a software load or a            load_offcentre, reinit_dgd, los_loads and pilot
re-initialization that moves    delays
the outputs without a shift,
and loads past the epoch range
a sync word across a shift      sync_straddle and pilot delays
a format change during a        fmt_search, fmt_pairs, fmt_run and pilot formats
false-lock search, an SNR
window or a pilot phase window
a commit after frame lock and   commit_lock and commit_los
after a loss of signal
==============================  ===============================================

2.4 Cover points
----------------

The cover properties of the RTL are listed in the following table. Each
must be hit in both builds by the Verilator runs of ``make test``, summed
over the instances and tests. ``make coverage`` prints the count of each,
and fails when one is never hit or when the RTL holds a cover property that
the table does not list.

===============  ========================  =======================================
Module           Cover property            Situation
===============  ========================  =======================================
wsc_blind_error  cma_block_c               a block updated with the plain CMA
                                           error
wsc_blind_error  dpc_weighted_c            a DPC term weighted by the ring powers
wsc_blind_error  dpc_extreme_c             a DPC phase beyond plus or minus 6000
wsc_false_lock   rotation_c                a search that ends in a rotation
                                           request
wsc_false_lock   no_rotation_c             a search that ends without a rotation
wsc_false_lock   restart_collect_c         a restart while the sums are collected
wsc_false_lock   restart_pick_c            a restart while the best offset is
                                           picked
wsc_false_lock   start_busy_c              a start while a search runs
wsc_false_lock   held_pair_c               a pair arriving during a hold
wsc_false_lock   saturated_c               a saturated sum reaching the pick
wsc_false_lock   empty_search_c            a search that counted no pair
wsc_dd_error     c_err_saturated           an MDDA error at either limit
wsc_freq_est     c_coarse_step_applied     a coarse frequency step applied
wsc_freq_est     c_fine_step_applied       a fine frequency step applied
wsc_freq_est     c_step_held               a step dropped during a hold
wsc_freq_est     c_saturated               the frequency word at its limit
wsc_freq_angle   c_result_dropped          a non-zero sum arriving while the angle
                                           unit is busy
wsc_freq_angle   c_half_turn               a sum in the left half-plane
wsc_butterfly    c_xsat                    a butterfly output saturated
wsc_butterfly    c_load_with_block         a coefficient load in the clock of a
                                           block
wsc_butterfly    c_gap                     a single-clock input gap
wsc_coef_window  identity_load_c           an identity load acknowledged
wsc_coef_window  load_request_at_ack_c     a new load request in the clock of an
                                           acknowledge
wsc_coef_ops     both_pending_c            a re-initialization and a rotation
                                           pending together
wsc_coef_ops     dropped_c                 a request dropped
wsc_coef_ops     rotate_stale_c            a rotation request of an old epoch
wsc_coef_ops     rotate_cancelled_c        a pending rotation cancelled
wsc_coef_ops     grant_in_soft_reset_c     an operation granted for a clock of
                                           soft reset, which cancels it
wsc_coef_ops     rotation_held_c           a request held off by the copy of a
                                           rotation in flight
wsc_commit       commit_at_target_c        a commit applied at its target frame
wsc_commit       realign_carry_c           a frame realignment that carries into
                                           the frame number
wsc_commit       target_held_stale_c       a target held at a boundary while the
                                           frame number is stale
wsc_commit       request_at_commit_c       a commit request in the clock of a
                                           commit
wsc_commit       commit_split_c            a format commit that starts inside its
                                           boundary block, at a lane above 0
wsc_seq          init_entered_c            SEQ_INIT entered
wsc_seq          init_frozen_c             SEQ_INIT held by a loss of signal
wsc_seq          hunt_retry_c              a failed pilot hunt that searches again
wsc_seq          hunt_restart_c            a failed pilot hunt that restarts
                                           acquisition
wsc_seq          skew_restart_c            a skew beyond the shift range that
                                           restarts acquisition
wsc_seq          resume_confirmed_c        a resume confirmed by the pilots
wsc_seq          resume_timeout_c          a resume that times out and restarts
wsc_seq          reinit_search_c           a re-initialization during the search,
                                           settle or hunt
wsc_singular     decision_low_c            a singularity check that finds a low
                                           determinant
wsc_singular     declared_c                a singularity declared
wsc_singular     aborted_by_epoch_c        a singularity check abandoned on a new
                                           epoch
wsc_mon_snr      window_end_c              an SNR window ended
wsc_mon_snr      error_zero_c              a zero error in the SNR sums
wsc_mon_taps     written_c                 the tap monitors written
wsc_mon_taps     pdl_nonzero_c             a non-zero PDL reading
wsc_mon_taps     dgd_nonzero_c             a non-zero DGD reading
wsc_commit       commit_held_lock_c        a commit due at a boundary held between
                                           frame lock and the realignment
wsc_commit       commit_held_loss_c        a commit due at a boundary held after a
                                           loss of signal with lock
wsc_commit       commit_after_hold_c       a commit applied after a hold kept it
                                           from a boundary
wsc_mon_snr      format_restart_c          the SNR window restarted by a block of
                                           a new format
wsc_mon_snr      format_split_c            a block whose format changes inside it
wsc_false_lock   format_restart_collect_c  a format restart while the sums are
                                           collected
wsc_false_lock   format_restart_pick_c     a format restart while the best offset
                                           is picked
wsc_mon_taps     singular_c                an evaluation with a singular in-band
                                           response
wsc_mon_taps     delay_off_centre_c        an evaluation with row 0 off the centre
                                           tap
wsc_pilot_check  amplitude_only_c          a judged window with wrong data from
                                           the amplitude alone
===============  ========================  =======================================

3 Mutants
=========

One-line faults are drawn with ``shuf`` from the units' RTL lines, half in
control logic, and kept in ``dv/mutants/mutants.tsv`` as old text, new text
and the test that must catch each. The table holds 38 rows across the
units, 19 in control logic and 19 in the data path. They are deliberate
test bugs, applied only to a copy of the RTL. ``make mutants`` runs the rows
of the units that ``dv/mutants/enabled_units.list`` names, in the team
simulator from unknown register values, and ``make mutants MUTANTS=32,33``
runs the named rows alone. The pilot and freq benches run the rows of their
own units.

A row follows its line when the line moves. When a rewrite removes the line,
the row is placed on the line that now does the same job, under its old id.
Rows 32 and 33 were placed this way on the tap monitor, which now holds the
centroid evaluation that the skew alignment held before: row 32 on the end
of the evaluation at its write step, and row 33 on the loop that adds up the
per-polarization sums and moments. Row 4 was placed on the rewritten
read-only decode of the register file in the same way. Rows 5, 6, 17, 18,
24, 34 and 37 run against other tests than the ones first named. Rows 17
and 18 moved to ``format_target`` while their first test,
``commit_boundary``, failed on the unmutated RTL of an earlier revision.

Before any mutant, ``make mutants`` runs each distinct test of the enabled
rows once on an unmutated copy of the RTL, with the same build and
simulation commands as the mutants, and stops unless every one passes. A
mutant is killed only when its simulation ends with a failing exit and the
log shows the bench's own failure: a TEST FAILED verdict, which the cycle
watchdog also gives, or the message of a failed assertion macro in the RTL
or in a checker bound to it. Anything else is an error of the run and
never a kill, such as a build error in the elaboration or in the
simulator's own build, a simulator crash, a wall-clock time-out, a bench
that cannot start its test, a failing exit without a failure of the bench,
or a log with neither verdict. A surviving mutant is proved equivalent, or
waived with a reason (at most two, each also on the known-issues list as
``mutant ID``), or it fails the run. The run ends with one line of counts.

A surviving mutant is proved equivalent by ``make mutant-proofs``, with the
proofs listed in ``dv/mutants/equivalent.list``. Each proof compares the
module that holds the fault with and without it in eqy. A row with a miter
of its own in ``dv/mutants/proofs`` is proved on that miter instead: yosys
maps the miter, which drives both copies from the same inputs, to an AIG
whose registers start at zero, and ABC ``dprove`` must prove its output
never raised. A module without feedback and with few input bits can
instead be shown by a bench in ``dv/mutants/proofs`` that drives every
input word through both designs in Verilator, which is a simulation and not
a tool proof. Any other answer, a time-out included, fails the run. The
rows are shown as follows.

=====  ==========================  ==========================================
Row    Module                      Proof
=====  ==========================  ==========================================
13     ``wsc_arith_pkg``           every value in Verilator
15     ``wsc_bps_rotate``          eqy
28     ``wsc_pilot_step``          eqy
30     ``wsc_dd_error``            eqy
21     ``wsc_fls_grid``            every input word in Verilator
33     ``wsc_mon_taps``            miter, ABC dprove
=====  ==========================  ==========================================

Every register of the tap monitor of row 33 is reset to zero, so the zero
start of its miter is the reset state. eqy splits the tap monitor into 4133
partitions, which would take about 100 minutes at the rate measured here.
The miter route was checked once on row 32, which ``dprove`` reported as
not equivalent.

Row 13 is the compare of the symmetric saturation, which the blind error
unit took from its own rounding of the ring difference when that moved to
the arithmetic package, so the row now names the package line that does
its job for every unit. Its bench drives every value of every input width
from 8 to 22 bits through the package and its mutant copy, at every output
width from 4 to 16 bits below it, which holds every pair of widths that a
unit uses. The mutant copy renames the package and its classes, because
Verilator takes two classes of one name and specialization for one. eqy had
proved the row on the blind error unit before, and timed out after 1800 s
with 4 of 1,115 partitions proved on its carry-save products, and the
formal reader cannot take one class function at two widths in one design,
so no miter of the package could be read either.

The grid of row 21 is equivalent only for the test sets of the constant
table. A miter that feeds both grids from the table, as the false-lock
search does, was tried in place of the bench. Yosys took about 9 minutes
and 10 GB to map it to an AIG of about 280,000 AND nodes, and ``dprove``
gave no answer within 15 minutes, so row 21 still rests on the bench.

On this revision the 16 tests of the table pass on the unmutated RTL, and
``make mutants`` runs 38 rows: 30 are killed, 6 survive on the equivalence
list (13, 15, 21, 28, 30 and 33) and 2 are waived (25 and 29). Row 32 is
killed by ``skew_dgd`` and row 33 survives it. ``make mutant-proofs``
proves four rows of the equivalence list by a tool and prints SHOWN for
rows 13 and 21, whose benches compare every input in simulation and are not
tool proofs. The weaknesses are listed as ``mutant_13_proof`` and
``mutant_21_proof``.

4 Formal proofs
===============

4.1 Proofs
----------

The properties that simulation reaches least easily are proved with
SymbiYosys on small builds of the units. Each proof has a formal bench in
``dv/formal`` that instantiates the unit, or the units wired as in the
slice where several take part, and leaves every other input free. The
properties sit in one checker module per unit, written twice: as immediate
assertions, which yosys reads through ``read_slang``, and as concurrent SVA
with the project's assertion macros. The testbenches bind the checkers
into the units (``wsc_ctrl_bind.sv`` in the top-level bench,
``wsc_adapt_bind.sv`` in the top-level and adaptation benches), so every
proved property is also checked in every test of both simulators.

The formal benches assume a reset in the first clock and nothing else,
with three exceptions. The commit bench takes a realignment delta inside
one frame, as the pilot unit gives it. The sequencer bench takes a
boundary only with an accepted block and a CONFIRM other than 0, which the
register file refuses, and treats a pending load as applied in every
clock outside soft reset, which the coefficient proof shows. The increment
bench takes accumulators and DPC terms without the most negative code, as
the accumulators (accum_sat) and the saturation of the DPC unit give them;
the DPC unit itself has no proof. Yosys turns
some case statements into ROMs, whose contents are free state in an
induction step, so every proof maps memories to logic before its engine
runs.

Every formal bench also holds cover properties, written like its
assertions as immediate covers read through ``read_slang``. They name the
states and events that the assertions of the proof speak of. Each sby file
has a cover task that reaches these covers by bounded model checking with
smtbmc, under the same assumptions as the proof, so an assumption that cut
off part of the behaviour would leave a cover unreached. The covers reach
the following:

* every state of the sequencer, a first and a second retry of the hunt, a
  hunt that runs out of retries, both exits of SEQ_RESUME and a
  re-initialization,
* each applied coefficient operation, a load that cancels a request, a
  pending request cancelled by another operation, a stale rotation
  dropped, a re-initialization held off by a rotation in flight, a shift
  applied over a pending rotation, a shift request raised in the clock of
  a rotation and counted events,
* a commit applied at once, one applied at its AT_FRAME target and one
  past it, a commit held before its target, by a stale frame or by the
  frame hold after lock or a loss of signal, one applied in the clock after
  a hold ends, a cancel, a format split, a frame wrap and a realignment
  with carry,
* a saturated accumulator write and coefficient of either sign, rotation
  writes clamped on either side and a re-initialization of non-zero
  accumulators,
* saturated gain shifts, leakage of either sign, saturated increments of
  either sign, and gradients counted, stepped or stale,
* a counter at all ones that holds under a further event, a clear in the
  clock of an event, flag clears and the interrupt,
* a successful shadow write and read, command writes, and error responses
  for a range check, a read-only register, an unaligned access and an
  unmapped address.

The cover task of the event counters builds them four bits wide, so that a
count reaches all ones within its depth. The proof runs at 32 bits.

``make formal`` runs the tasks of ``dv/formal/proofs.list``, ``JOBS`` at a
time, each with a limit of ``FORMAL_TIMEOUT`` seconds (1800 by default,
because accum_sat_cover took 574 s and more than 600 s in two full CI runs
of this revision on five and eight cores). A
proof passes only when sby ends in PASS and its model holds the number of
assertions that the list gives. A cover task passes only when sby ends in
PASS, its model holds the number of covers that the list gives, and sby
reports every one of them reached within the depth of the task. FAIL,
UNKNOWN, ERROR, an unreached cover, a wrong count, a missing status and a
time-out fail the target. The proofs are given in the following table,
with the run time of each measured by ``make formal`` with ``JOBS=2`` on
an 8-core machine shared with other runs, whose load average stood at
about 12.

================  ====================================  ================  ======================  ======  =======
Proof             Units and size                        Engine            Bound                   Result  Time
================  ====================================  ================  ======================  ======  =======
coef_ops          wsc_coef_window, wsc_coef_ops,        abc pdr           unbounded               pass    26.1 s
                  wsc_grad_accum, wsc_event_counters,
                  T = 3, shift request free
commit_s4         wsc_commit, S = 4                     abc pdr           unbounded               pass    4.7 s
commit_s16        wsc_commit, S = 16                    abc pdr           unbounded               pass    5.4 s
commit_s4_ahead   wsc_commit, S = 4, ahead_a alone      smtbmc yices      unbounded (k-induction  pass    1.0 s
                                                                          at depth 2)
commit_s16_ahead  wsc_commit, S = 16, ahead_a alone     smtbmc yices      unbounded (k-induction  pass    1.1 s
                                                                          at depth 2)
seq_progress      wsc_seq with wsc_coef_window          abc pdr           unbounded               pass    2.9 s
seq_retries       wsc_seq with wsc_coef_window          abc pdr           unbounded               pass    2.9 s
accum_sat         wsc_grad_accum with wsc_grad_rotate,  smtbmc bitwuzla   unbounded (k-induction  pass    16.7 s
                  T = 3                                                   at depth 2)
increment_sat     wsc_grad_increment, T = 3             smtbmc bitwuzla   unbounded (k-induction  pass    126.5 s
                                                                          at depth 2)
counters          wsc_event_counters                    smtbmc yices      unbounded (k-induction  pass    1.8 s
                                                                          at depth 2)
apb               wsc_apb_regs, S = 4, T = 3            smtbmc yices      unbounded (k-induction  pass    25.8 s
                                                                          at depth 2)
================  ====================================  ================  ======================  ======  =======

The cover tasks are given in the following table, from the same run, with
the deepest step at which a cover was reached and the depth of the task.

===================  ================  ======  =======  ============  ======
Cover task           Engine            Covers  Reached  Step / depth  Time
===================  ================  ======  =======  ============  ======
increment_sat_cover  smtbmc bitwuzla   9       9        4 / 6         6.8 s
coef_ops_cover       smtbmc yices      13      13       5 / 8         31.3 s
commit_s4_cover      smtbmc yices      13      13       4 / 8         4.5 s
commit_s16_cover     smtbmc yices      13      13       4 / 8         4.1 s
seq_cover            smtbmc yices      17      17       11 / 14       1.6 s
accum_sat_cover      smtbmc bitwuzla   7       7        8 / 10        44.6 s
counters_cover       smtbmc yices      7       7        17 / 20       2.1 s
apb_cover            smtbmc yices      9       9        3 / 6         3.6 s
===================  ================  ======  =======  ============  ======

The whole run of the 17 tasks took 130 s with ``JOBS=2`` at that load.
The rows of coef_ops and commit were measured again, with the shift
request of the coefficient proof free and the hold flags in the commit
checker, by the same runner for those six tasks with ``JOBS=3`` at a load
average of about 30. A
k-induction proof that passes holds in every reachable state, like one by
abc pdr.

4.2 Properties
--------------

The properties of each proof are given in the following table under the
names of their assertions. Each holds in every clock outside reset, and a
property of two clocks compares the clock with the one before.

.. list-table::
   :header-rows: 1
   :widths: 26 14 60

   * - Property
     - Proof
     - Rule
   * - one_writer_a
     - coef_ops
     - at most one of an operation, a rotation write and an update writes the
       accumulators in a clock
   * - ack_of_request_a
     - coef_ops
     - an operation is applied only when requested, never in soft reset
   * - load_first_a
     - coef_ops
     - a pending load outside soft reset is applied in that clock
   * - rotation_idle_a
     - coef_ops
     - no re-initialization or rotation starts while a rotation is in flight
   * - grant_exact_a
     - coef_ops
     - the operation that the control unit granted a clock ahead is the one
       that the priority gives for the requests of its clock and the rotation
       of the gradient engine, and none in soft reset
   * - epoch_step_a
     - coef_ops
     - the epoch advances by exactly one per applied operation and clears in
       soft reset
   * - reinit_kept_a, rotate_kept_a, shift_kept_a, load_kept_a
     - coef_ops
     - a raised request is pending in the next clock, or its clock raises
       CANCEL (outside soft reset), and a load request is always pending in
       the next clock
   * - reinit_left_a, rotate_left_a, shift_left_a, load_left_a
     - coef_ops
     - a pending request leaves only when applied, cancelled (with CANCEL) or
       cleared by soft reset, and a pending load only when applied
   * - ack_pending_a
     - coef_ops
     - an acknowledge names a pending request
   * - applied_once_a, load_once_a
     - coef_ops
     - no request is pending in the clock after an operation, and a load is
       not pending after its application unless requested again
   * - cancel_real_a
     - coef_ops
     - CANCEL is raised only in a clock that cancels or drops a request
   * - events_match_a
     - coef_ops
     - LOAD, REINIT and ROTATE are raised exactly in the clock of their
       operation
   * - load_counted_a, cancel_counted_a
     - coef_ops
     - CNT_LOAD and CNT_CANCEL step by one per event, saturate and follow the
       clear rule
   * - at_boundary_a
     - commit
     - a commit applies only with an accepted block at position 0
   * - on_time_a
     - commit
     - a commit applies only when pending and the frame is not held and,
       with AT_FRAME, only while the frame number is not stale and meets the
       target
   * - not_late_a
     - commit
     - a pending commit applies at the first boundary that meets its rule
   * - once_a, registered_a
     - commit
     - an applied commit is no longer pending, unless requested in the same
       clock, and the copy to the active registers follows one clock later
   * - kept_a, taken_a, dropped_a
     - commit
     - a pending commit stays pending through gaps and loss of signal, a
       request takes AT_FRAME and TARGET, a cancel drops it
   * - ahead_a
     - commit
     - the boundary and the commit due at the next block, registered a clock
       ahead, equal the rules of the clock that holds them (proved alone by
       k-induction, and assumed by the other commit proofs)
   * - counter_step_a, counter_hold_a, counter_cleared_a
     - commit
     - the frame counter steps once per accepted block, holds in a gap and
       clears in soft reset
   * - position_range_a
     - commit
     - the position stays below 2048/S
   * - stale_rule_a
     - commit
     - the frame number becomes stale on UNLOCK or LOS while aligned and only
       a realignment or soft reset clears it
   * - hold_rule_a
     - commit
     - FRAME_HOLD is the OR of the lock hold, set by a LOCK event and cleared
       by a realignment and also set by a loss of lock during the loss
       hold, and the loss hold, set by LOS_SET while locked and cleared by
       the entry to SEQ_TRACK, by a loss of lock, or by a realignment
       without LOS outside the states that wait for lock, a set winning over
       a clear and soft reset clearing both
   * - format_tag_a
     - commit
     - the boundary block of a commit carries the shadow format
   * - legal_a
     - seq_progress
     - the state is one of the eleven states
   * - idle_left_a, load_left_a
     - seq_progress
     - SEQ_IDLE is left in the first clock without LOS, SEQ_INIT and
       SEQ_RESTART in the first such clock once no load is pending
   * - dwell_left_a, hunt_left_a
     - seq_progress
     - SEQ_CMA, SEQ_CMA_QAM, SEQ_DPC, SEQ_SETTLE and SEQ_HUNT are left at the
       latest with the counted block that brings the count to the duration
       register (at least one)
   * - search_left_a, search_started_a
     - seq_progress
     - SEQ_SEARCH starts a search in the clock after entry and is left when
       the search completes
   * - resume_left_a
     - seq_progress
     - SEQ_RESUME is left at the boundary whose count exceeds CONFIRM
   * - dwell_count_a, boundary_count_a
     - seq_progress
     - the dwell count equals the counted blocks since entry, and the
       boundary count those of SEQ_RESUME since entry or LOS
   * - retries_bounded_a
     - seq_retries
     - a hunt timeout retries the search only while fewer timeouts than
       RETRIES have occurred since the last entry to SEQ_IDLE, SEQ_RESTART or
       SEQ_TRACK
   * - acc_no_wrap_a
     - accum_sat
     - no accumulator part holds the most negative code
   * - coef_no_wrap_a
     - accum_sat
     - no coefficient part holds -2048
   * - sum_exact_a
     - accum_sat
     - an update writes acc + inc, computed exactly and saturated
       symmetrically
   * - negate_exact_a
     - accum_sat
     - the negations of a re-initialization are exact
   * - coef_exact_a
     - accum_sat
     - a coefficient is the accumulator rounded at bit 14 and saturated,
       computed exactly
   * - round_exact_a, write_exact_a
     - accum_sat
     - the rotation sums round without overflow, and a rotation writes the
       rounded sum saturated symmetrically
   * - shift_range_a
     - increment_sat
     - the gain shift never exceeds 12
   * - shift_exact_a
     - increment_sat
     - the shifted gradient is the gradient times 2^shift, computed exactly
       and saturated symmetrically
   * - leak_exact_a
     - increment_sat
     - the leakage is the drain of the accumulator divided by 2^LEAK,
       truncated toward zero, and zero for a LEAK of 0
   * - net_exact_a
     - increment_sat
     - the shifted gradient less the leakage is computed without a wrap
   * - inc_exact_a
     - increment_sat
     - an increment is the sum of the terms that count, computed exactly and
       saturated symmetrically
   * - counts_step_a
     - counters
     - every counter steps by one per event of its own, sticks at all ones
       and follows the clear rule
   * - flags_step_a
     - counters
     - a flag is set by its event, cleared by W1C, and an event wins
   * - irq_level_a
     - counters
     - ``irq_o`` is the OR of the masked flags
   * - read_live_a
     - apb
     - a read of a counter, the event flags or the AGC gains returns them as
       held in the access clock
   * - reset_blocks_a
     - apb
     - a clock in hard reset changes no register
   * - error_rule_a
     - apb
     - ``pslverr_o`` is raised exactly in the access phase of an unmapped,
       misaligned, read-only or out-of-range access
   * - read_zero_a, read_shadow_a
     - apb
     - read data is zero outside a successful read, and a read of a shadow or
       active register returns it
   * - no_commands_a, no_effect_a
     - apb
     - a failed write gives no command and changes no register
   * - active_rule_a
     - apb
     - the active copies change only in the clock after a commit, to the
       shadows of the commit clock
   * - fields_legal_a
     - apb
     - no range-checked field holds an illegal value

4.3 Fault checks
----------------

Each property was shown able to fail. For each, a one-line fault was applied to
a scratch copy of the RTL (for events_match_a, to the formal bench's copy
of the event wiring) and its proof was run. These faults are deliberate
test bugs and were never committed. Each proof failed on its property: 42
with a counterexample from reset found by abc pdr (coef_ops, commit_s16,
seq_progress), 22 with a counterexample from reset found by smtbmc (the
base case, or BMC to depth 6 or 8 where the base case of depth 2 was too
short),
and two in the induction step alone. These two are counts_step_a, whose
fault removes the saturation of a counter, which wraps only after 2^32
events, and write_exact_a, whose fault lets a rotation result one below
ACC_MIN through, which BMC to depth 8 did not reach within 600 s. An
induction step that fails leaves the proof undecided, which fails
``make formal``. The property of seq_retries needed no planted fault,
because it failed on the RTL before the failed-hunt count was limited to
hunt timeouts. Each cover task was also shown able to fail, on a scratch
copy of the formal benches with one assumption tightened in each of the
sequencer, commit and increment benches: every proof still passed, and
the cover task of each left covers unreached and failed.

5 Results
=========

The figures measured by ``make test`` and by the target runs are given in
the following table, each with the make target that measured it.

=============================================  ====================================  ==================
Figure                                         Measured                              Make target
=============================================  ====================================  ==================
latency, S = 16                                34 clocks on every block              ``make test``
latency, S = 4                                 37 clocks on every block              ``make test``
butterfly output to coefficient in use         15 (CMA, CMA-QAM), 16 (DPC),          ``make test``
                                               16 (MDDA) clocks
acquisition of 16-QAM, 100 channels            98 of 100 within 50,000 symbols,      ``make acquire``
                                               mean 29,322 symbols
required SNR against the double-precision      QPSK 0.04 dB, 16-QAM 0.06 dB          ``make accuracy``
model, dfT = 2e-4
tracking penalty, 500 krad/s, 16-QAM           0.16 dB                               ``make tracking``
cycle slips at dfT = 1e-3, QPSK                S = 16: 9 slips corrected in 32       ``make test``
                                               frames, BER 7.2e-3, S = 4: 5
                                               slips, BER 4.2e-3
BER after full acquisition, 2 dB PDL, BER      slice against model: QPSK 2.46e-3     ``make test``
1e-3 SNR, S = 16, one channel per format       and 2.37e-3, 16-QAM 2.48e-3 and
                                               2.32e-3, 64-QAM 3.80e-3 and no
                                               alignment of the model (known issue)
BER after full acquisition, 2 dB PDL, BER      slice against model: QPSK 2.02e-3     ``make test``
1e-3 SNR, S = 4, one channel per format        and 1.98e-3, 16-QAM 2.07e-3 and
                                               1.92e-3, 64-QAM 3.25e-3 and 2.33e-3
64-QAM DPC false lock held with no search      13.0 to 15.3 degrees over 8 frames    ``make test``
(S = 4) and over 12 frames (S = 16)            (S = 4), 17.5 to 18.0 degrees
                                               (S = 16)
64-QAM DPC false lock staged at 16 degrees     held at 14.0 to 15.0 degrees (S = 4)  ``make test``
(S = 4) and 13 degrees (S = 16) and caught by  and 13.5 to 17.9 degrees (S = 16),
the phase check                                WRONG raised, escaped by the search
phase statistic in tracking at the BER 1e-3    no wrong data, deviations 9 to 26     ``phase_alarm``,
SNR, 128 windows per format and build          percent above the derived ones        262,144 symbols
                                               (microarchitecture, section 13.5)     (team simulator)
SNR monitor at BER 1e-3, four windows of       QPSK 10.00 to 10.25 dB, 16-QAM        ``make test``
2^8 blocks, X and Y, S = 4                     16.00 to 16.75 dB, 64-QAM 22.25 to
                                               22.75 dB
SNR monitor at BER 1e-3, four windows of       QPSK 10.00 to 10.25 dB, 16-QAM        ``make test``
2^8 blocks, X and Y, S = 16                    16.25 to 16.50 dB, 64-QAM 22.25 to
                                               22.50 dB
SNR monitor at BER 1e-3, 256 windows of        S = 4: means 10.10, 16.41 and         ``monitors``,
2^8 blocks per format, X and Y                 22.39 dB, deviations 0.18, 0.23 and   seed 2 with
                                               0.20 dB; S = 16: means 10.11, 16.42   ``+SNR_READINGS``
                                               and 22.44 dB, deviations 0.17, 0.20   of 256, not a
                                               and 0.18 dB                           make target
PDL monitor in tracking, 16-QAM, 3 dB on       means of 16 evaluations, S = 4:       ``make test``
the Y axis and at 45 degrees                   2.83 and 2.93 dB, S = 16: 2.91 and
                                               2.93 dB
DGD monitor in tracking, QPSK, 0.5 and 1       means of 16 evaluations, S = 4:       ``make test``
symbol                                         0.439 and 0.921 symbol on the axes,
                                               0.421 and 0.946 symbol at 45
                                               degrees, S = 16: 0.606 and 1.135,
                                               0.598 and 1.088 symbol
PDL monitor in tracking, 0 to 3 dB, Y axis     means of 16 evaluations, Y/45         ``make``
and 45 degrees, every format                   degrees, 0 to 3 dB, S = 4: QPSK       ``monitors-long``
                                               0.73/0.75, 1.15/1.02, 1.76/1.76,
                                               2.50/2.54 dB; 16-QAM 0.34/0.39,
                                               1.02/0.99, 1.93/1.89, 2.83/2.89 dB;
                                               64-QAM 0.18/0.19, 1.00/0.99,
                                               2.04/1.98, 2.99/2.96 dB; S = 16:
                                               QPSK 0.87/1.03, 1.48/1.19,
                                               2.20/1.84, 2.84/2.56 dB; 16-QAM
                                               0.43/0.41, 0.99/1.09, 1.89/1.86,
                                               2.68/2.92 dB; 64-QAM 0.19/0.24,
                                               1.11/0.96, 1.95/2.06, 3.04/3.03 dB
DGD monitor in tracking, 0 to 1 symbol in      means of 16 evaluations, axes/45      ``make``
quarters, axes and 45 degrees                  degrees, S = 4: 0.110/0.098,          ``monitors-long``
                                               0.224/0.204, 0.434/0.420,
                                               0.672/0.661, 0.927/0.953 symbol;
                                               S = 16: 0.232/0.190, 0.354/0.362,
                                               0.636/0.607, 0.895/0.883,
                                               1.148/1.102 symbol
least centre-tap ratio in SEQ_TRACK of the     0.88 (monitors, Verilator) to         ``make test``
runs of this revision                          0.9998 (skew_shift, team
                                               simulator), bound 1/8, never
                                               crossed
=============================================  ====================================  ==================

The monitor figures above were measured in Verilator on both builds, each
against its bound of section 14.4 of the microarchitecture, and every one
lies within it. The PDL and DGD bounds are those of the mean of 16
evaluations: up to 8 of the 16 single evaluations of a point lie outside
them. The team simulator did not run these tests on this revision.

The acquisition, accuracy and tracking figures above were measured on the
RTL of this revision, with the pilot amplitude check and the widened
singularity check. The double-precision model with the same leakage is
given in section 14.1 of the microarchitecture (``make leak-sweep`` and
``make leak-sweep-qam64``).

With the leakage of the out-of-band mode, these top-level tests were run in
Verilator on both builds: acquire_easy, monitors, monitors_dgd, the dpc
tests, phase_alarm (whole, and its 64-QAM part with ``+ALARM_FORMAT=2``),
acquire_qam64 and the skew tests, with the unit tests of the gradient
engine. Every one passes, dpc_false_caught from the starts given below.
acquire_qam64 reaches SEQ_TRACK after 26,160 symbols with a BER of 3.25e-3 against its bound of 3.43e-3 on the layout build, and after
27,920 symbols with 3.31e-3 against 3.96e-3 on the product build. The
monitor readings are given in the results table above. The least
centre-tap ratio in SEQ_TRACK of the runs of monitors and monitors_dgd is
0.874 on the layout build and 0.906 on the product build (``make
monitors-long``). Of
these tests, the team simulator ran the layout build's acquire_easy,
dpc_phase_wrong, phase_alarm (both), acquire_qam64 and skew_shift and the
adapt loop_timing and random tests, with the same outcomes, and nothing
else of the product build or of ``make test``. On that RTL ``make
acquire`` tracked 98 of 100 16-QAM channels within 50,000 symbols on the
product build in Verilator (mean 29,353 symbols), and ``make
acquire-qam64`` 42 of 100 64-QAM channels (a known weakness, no figure is
specified).

With the reset leakage the start of 15 degrees that dpc_false_caught used
before no longer held the false lock in the layout build. The test was run
in Verilator from starts of 15 to 24 degrees (``+FL_ANGLE``) with several
seeds, with the results in the following table. In every run that holds,
the set lies near the false lock from the second frame on, whatever the
start, so the phase at which it is held does not follow the start. Whether
the set stays there for the hold (6 frames at S = 4, 8 at S = 16) depends
on the noise of the seed. In the layout build seed 1 holds it from 16
degrees but not from 15 or 18, so the start is 16 degrees there. In the
product build seed 1 holds it from every start tried, and the start is 13
degrees, the smallest tried. With these starts the test passes on both
builds in Verilator and in the team simulator, with the same figures.

========  =====  ==================  ====================  ==========================
Build     Seed   Starts (degrees)    Held from (degrees)   Phase while held (degrees)
========  =====  ==================  ====================  ==========================
layout    1      15 to 24            16, 17, 19 to 24      13.9 to 15.5
layout    2      15 to 24            17, 19                13.9 to 15.0
layout    3      15 to 24            none                  none
layout    4      15 to 24            every start           14.2 to 16.5
product   1      13 to 17, 19, 21    every start           13.5 to 19.2
product   2      13 to 17, 19, 21    none                  none
product   3      13 to 17, 19, 21    every start           15.6 to 19.5
========  =====  ==================  ====================  ==========================

With ``+LEAK=0`` the layout build held the false lock in 12 of 18 runs
(seeds 1 to 6, starts of 15, 18 and 21 degrees), against 4 of the 12 runs
of seeds 1 to 4 at the same starts with the reset leakage. The leakage
therefore shortens the hold without moving the phase at which it is held.
The hold of this marginal false lock rests on the seed, which is listed as
a known weakness.

The target runs ran once each on the RTL of this revision, in Verilator
on the product build, and not in the team simulator or on the layout
build. The slice reached SEQ_TRACK at every SNR point of ``make accuracy``
and ``make tracking``. The two channels that ``make acquire`` misses
(channels 5 and 36, offsets of -71 and 181 MHz) were still in SEQ_HUNT at
50,000 symbols, and the least centre-tap ratio in SEQ_TRACK of the 98
others is 0.949. The tests that fail for a known reason are listed, each
with its reason, in ``dv/tests/known_issues.list``.

6 Coverage
==========

Line and branch coverage of the RTL is measured by Verilator on the runs of
``make test``. The Verilator binaries are built with coverage on the RTL
files only, and every run writes its own data file. ``make coverage``
merges the data of each build with ``verilator_coverage``, writes an
annotated copy of the sources to ``build/coverage/product`` and
``build/coverage/layout``, and checks each build on its own against the
limits of 90 % of lines and 90 % of branches. When called alone, it builds
and runs what it needs first.

A source line counts as hit when a block that holds it ran in any instance.
A branch is one arm of an ``if`` or a ``case`` at one place in the source,
hit when it was taken in any instance. Only the runs that passed count.
The test runner writes a manifest of every Verilator run with its outcome
and data file, and ``make coverage`` merges the data files of the passing
runs of each build and no others. The check fails when the manifest is
missing, when a run failed, when a listed test of the build is missing from
the manifest, or when the merged files are not exactly those of the
passing runs. A known failure is printed, and any data it wrote is left
out of the figures. Lines of
functions that Verilator evaluates only at elaboration, such as the level
count of the carry-save tree and the identity sets of the coefficient
banks, never count as run and stay in the figures.

Exclusions are kept in ``dv/coverage/exclusions.list``, one a line, each
with its build, its lines, a pattern and its reason. Three kinds are
allowed: the entries of a generated constant table, a line that cannot be
reached at the parameters of one build, and code that only serves an
assertion. An exclusion matches by content. Every line of its range must
match its pattern and hold a coverage point of the build, and the lines
just before and after the range must not match the pattern, so a range
that an edit has moved or cut short fails the check. A cover property
never hit, or a limit missed, fails the check unless it stands on the
known-issues list with its reason.

The coverage measured on this revision is given in the following table.
It was computed by the check of ``make coverage`` in a run of ``.ci/run``
from a clean clone. The sine tables are now one generated package read by
their units, and the exclusion list holds no entry.

=======  =======================  ======================  ================  ========
Build    Lines                    Branches                Cover properties  Excluded
=======  =======================  ======================  ================  ========
product  4,489 of 4,663 (96.3 %)  1,032 of 1,072 (96.3 %)  59 of 60 hit      none
layout   4,490 of 4,664 (96.3 %)  1,031 of 1,072 (96.2 %)  59 of 60 hit      none
=======  =======================  ======================  ================  ========

The cover property that no simulation hits is ``rotation_held_c`` of
``wsc_coef_ops``, a request held off by the copy of a rotation in flight.
It stands on the known-issues list, and the formal cover task
``coef_ops_cover`` reaches it.

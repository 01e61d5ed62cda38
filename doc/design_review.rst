.. ============================================================================
.. design_review.rst: findings of the plan reviews and their coverage
.. ============================================================================

====================
Design Review Record
====================

1 Findings
==========

The design plan went through two reviews before the RTL was written, in
which concrete cases were worked through it. The following table gives
every finding that held, its severity, the change made, and the test or
run that covers it. A finding whose test does not exist yet says so.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - Two coefficient operations meet. A rotation computed on the old
       matrix is applied after another operation, a re-initialization in
       the middle of a false-lock search mixes two matrices in the W_f
       sums, and a determinant read across an operation returns zero.
     - high
     - Every operation advances a coefficient epoch, at most one applies
       per clock with a load first, and the others pending are cancelled
       and counted. A polarization swap is no coefficient operation. The
       W_f sums, the singularity check and the determinant restart on a
       new epoch.
     - Top-level test ``op_collide`` (a singularity declared in the clock
       of a rotation request, a rotation and a re-initialization in one
       clock, a load during a rotation, each with its epoch, cancellation
       flag and counters). Unit tests ``adapt coef_ops`` and ``adapt
       resets``, and the formal proof ``coef_ops`` (one operation a clock,
       load first, every request applied or cancelled and counted, one
       epoch step per operation, at T = 3), run by ``make formal``.
   * - A swap or rotation lands about 17 blocks before its effect reaches
       the pilots, so a part of a frame is judged against the wrong
       sequence and trips wrong-data.
     - medium
     - The pilot unit exchanges its own lanes and state, and restarts
       quadrant resolution and error counting on a new epoch.
     - Unit tests ``pilot acquire`` (swapped channels acquire with no
       wrong-data event) and ``pilot epochs`` (epochs and a swap while
       locked, without loss of lock), and top-level tests
       ``acquire_swap`` and ``pilot_swap``, and top-level test
       ``dpc_lock_rotate`` (a false-lock rotation of about 82 degrees of
       differential phase in SEQ_TRACK while frame-locked, after which the
       quadrant of one output is resolved again with no WRONG, UNLOCK or
       LOCK event and the frames stay clean).
   * - A 30 dB drop of input power is hidden by the AGC, which raises its
       gain while the decision-directed loop walks the taps on noise.
     - high
     - Loss of signal is detected on the raw input power before the gain.
       Fast loss freezes adaptation and the AGC at once, and LOS follows
       after a debounce.
     - Top-level test ``los``.
   * - A commit or coefficient load issued during a long outage never
       completes, because boundaries advance only on valid blocks.
     - medium
     - Loads never wait for data. Commits wait for their frame boundary
       by design, which the second review's first case requires.
     - Top-level tests ``coef_load`` and ``commit_gap``.
   * - An accumulator at full scale rounds to 2048 and wraps, a negation of
       -2048 wraps, and a rotation leaves the range.
     - medium
     - Saturation is symmetric and applied after every rounding, negation
       and rotation, with an assertion at each point.
     - Unit test ``adapt full_scale`` (full scale at both signs followed by
       re-initialization and rotation, with the no-wrap assertions on), and
       the formal proofs ``accum_sat`` (accumulators, coefficients, the
       negations of a re-initialization and the rounding and saturation of
       a rotation, at T = 3), ``increment_sat`` (the gain shift, leakage
       and increment, at T = 3) and ``counters`` (the event counters), run
       by ``make formal``.
   * - With the block update and a loop delay of about 17 blocks, gains
       above about 0.09 per block diverge.
     - medium
     - The specification states the stable gain range, the reset value
       lies inside it, and a status bit flags a committed gain outside it.
     - Top-level test ``gain_range``.
   * - A format change at the next frame boundary cannot be matched by the
       far end, because frames carry no identity.
     - medium
     - A commit may name a target frame number. Eight pilots of every
       frame carry the number, and the control unit moves its frame
       counter to the received frame once the pilot unit is locked.
     - Top-level tests ``commit_boundary`` for the local side and
       ``format_target``, in which the emulated transmitter switches at a
       frame number of its own, with the received frame start at every
       lane.
   * - The layout build is near 300,000 cells, far past the size at which
       a block would be laid out in parts.
     - medium
     - The layout build stays at 4 symbols per clock and 7 taps, and
       ``make pnr`` lays it out unit by unit from one configuration and
       one set of constraints.
     - ``make synth-layout`` (1,148,422 cells, well over the expected
       300,000), ``make synth`` (3,649,587 cells) and ``make pnr`` (every
       unit routed, section 4 of Wainscot-PDM Layout).
   * - The plain fourth-power frequency estimate needs about 45,000
       symbols on 16-QAM, which overruns the acquisition budget.
     - medium
     - QPSK partitioning with per-ring normalization, running from reset
       beside CMA, and fine tracking from the carrier phase. The inner
       16-QAM ring is scaled to half modulus and only the outer 64-QAM ring
       is used, which lowers the noise of the estimate.
     - ``make acquire`` (100 of 100 channels with offsets up to 200 MHz)
       and the unit tests of the frequency estimator bench.
   * - An input gap of L clocks, or a short LOS, makes a commit scheduled
       for a later frame take effect at once, so the slice demaps the old
       format as the new one.
     - high
     - Commits are never completed by idle time or LOS. They wait for the
       boundary they name, and a target that passed applies at the next
       boundary.
     - Top-level test ``commit_gap``, and the formal proofs ``commit_s4``
       and ``commit_s16`` (a commit applies once, only at the boundary or
       target frame it names, and never early after a gap or LOS), run by
       ``make formal``.
   * - A target-frame commit 1,000 frames ahead completes at once after a
       gap longer than L clocks or a short LOS, because the plan still
       completed commits during idle time.
     - high
     - Only coefficient loads complete during idle time or LOS. A commit
       waits for the frame it names, and the new format starts at exactly
       the first symbol of that frame in every unit that reads the format,
       from the lane of the received frame start that the control unit
       tags on each block.
     - Top-level tests ``format_target`` (a gap longer than L before the
       target frame, a LOS before it and a LOS spanning it, QPSK to 16-QAM
       to 64-QAM and back, the frame start at every lane, bit-exact and
       without bit errors at 35 dB), ``format_tracking`` (a switch in
       SEQ_TRACK with every unit that reads the format adapting),
       ``format_outage``, ``commit_gap`` and ``commit_boundary``.
   * - Corner pilots judged by quadrant cannot reveal a DPC false lock of
       about 28 degrees, so tracking holds a state in which most symbols
       are wrong.
     - high
     - The pilot unit averages the pilot phase error of each
       polarization after quadrant correction and raises wrong-data when
       the differential phase of the two means exceeds a threshold well
       below the smallest false-lock angle (9.75 degrees by default, 18.97
       degrees in QPSK), and the sequencer requires this check before
       tracking. Judging each output alone missed the 64-QAM false lock,
       because the common carrier recovery leaves each output only half the
       difference away.
     - Unit test ``pilot phase`` (28 degrees on one output and 15 degrees
       split over both outputs in 64-QAM raise wrong-data, a common angle
       passes) and top-level test ``dpc_phase_wrong`` (16-QAM with 28
       degrees left after a search of no pairs raises WRONG and
       PILOT_STATUS.WRONG_DATA, keeps the sequencer in SEQ_HUNT, and the
       search run again by the hunt leads to clean tracking). The 28
       degrees are staged with adaptation off, because DPC left no static
       16-QAM false lock in the runs of ``acq_false_lock``. Top-level test
       ``dpc_false_lock`` holds the 64-QAM false lock of DPC with no search
       and leaves it by the search, and ``dpc_false_missed`` holds that
       false lock, 14 to 17 degrees, through a search of no pairs and the
       hunt, and the sequencer must not enter SEQ_TRACK in it.
   * - Both rows converge on one polarization with different delays, so
       the centre-tap determinant looks orthogonal and no
       re-initialization follows.
     - high
     - When both outputs show the same sync word repeatedly, at any pair
       of positions, the pilot unit reports a singularity, which requests
       the re-initialization.
     - Unit test ``pilot duplicate`` (one polarization on both outputs at
       six offsets up to more than half a frame) and top-level test
       ``dup_sync``.
   * - CMA-QAM ring selection started from the centre tap mis-assigns rings
       while the outputs are still mixed, and neither the RTL nor the
       double-precision model settled on most random unitary matrices.
     - medium
     - Acquisition starts with plain CMA for a programmable number of
       blocks, then switches to ring selection. The double-precision model
       also showed singular results that the centre-tap determinant misses,
       so the singularity check works on the sum of the taps by default.
     - ``make acquire`` (100 of 100 channels within 50,000 symbols) and
       top-level tests ``acquire_easy`` and ``acq_target``, with a
       polarization-isolation measure in the double-precision model.
   * - A re-initialization puts row 1 at tap T-1-c when the main tap of
       row 0 lies at c. At T = 7, rows on X at taps 5 and 3 become X and Y
       two symbols apart, beyond the shift range of one symbol, so
       acquisition restarts. At T = 11, rows at taps 7 and 3 lie two T/2
       positions either side of the centre, and shifting one row onto the
       other leaves both off the centre with only sidelobes on the centre
       tap.
     - high
     - The shift moves each row by its own even number of T/2 positions,
       chosen from the in-band delays of the rows so that both main taps
       land as near the centre tap as the split allows, with ties going to
       the split with the earlier outputs. A re-initialization first
       centres row 0 by the even shift that brings its in-band delay
       nearest the centre tap and then forms row 1 from it.
     - Top-level tests ``skew_shift`` (skews of +1 and -1 symbol in both
       builds, +2 and -2 in the product build, from staged rows with
       off-centre main taps), ``skew_dgd`` (the same on a channel with
       half a symbol of DGD) and ``dup_centre`` (rows on X at taps 5 and 3
       at T = 7, 7 and 3 at T = 11), each reaching SEQ_TRACK with the
       transmitted assignment and quadrants, the main taps on the centre
       tap (within one T/2 position with DGD), one shift or none and no
       restart. Unit test ``adapt coef_ops`` (shifts and centred
       re-initializations at random against the model).
   * - A skew of one symbol is reported and shifted, but the pilot unit
       keeps the old position of the shifted output, so the same skew is
       reported again and the control unit shifts a second time or
       restarts. A shift cancelled by a load or a re-initialization is
       requested again from the stale report.
     - high
     - Every skew report carries the coefficient epoch of the blocks it
       was made on, and the control unit acts only on a report of the
       current accumulator epoch. The butterfly passes the row shifts of an
       epoch in the block tag, and the pilot unit moves the tracked
       position of each output by its shift in the first block of the new
       epoch, taking the aligned pair as its frame lock without a new hunt.
     - Unit test ``pilot skew`` (reports of skews from -4 to 3 symbols,
       the move and the frame lock at the shift epoch, no report beyond 15
       symbols). Top-level tests ``skew_shift`` (one shift, no second shift
       and no restart), ``skew_load`` (a software load while the shift is
       computed), ``skew_reinit`` (a singularity while it is computed, so
       the re-initialization replaces it) and ``skew_los`` (a loss of
       signal while it is computed). Every skew test checks that no shift
       is applied while the report holds an epoch other than that of the
       bank.
   * - With 3 dB PDL along the X and Y axes the AGC gains are 1 and
       1.41 and the taps converge to the identity. Scaling only the
       columns of the tap sums by the gains reads 1.5 dB.
     - medium
     - The PDL estimate works on ``G*S*G``, which scales entry ``(q, r)``
       of the Hermitian sum ``S`` by ``g_q*g_r``. With the estimates taken
       from the in-band response (finding below), ``S`` is the Gram matrix
       of the summed taps and each column of that sum is multiplied by its
       gain.
     - Top-level test ``monitors`` (PDL of 0 to 3 dB with the loss along
       the Y axis and at 45 degrees, DGD of 0 to 1 symbol; the points other
       than 3 dB and 1 symbol run in ``make monitors-long``).
   * - The part of the centre-tap start outside the signal band never
       adapts, so after CMA the centre tap is about 0.55*U + 0.45*I. A
       swapped solution U whose row phases sum to about zero gives a
       centre tap whose rows are about 11 degrees apart (ratio 0.04),
       against the requirement's invariant in tracking. At T = 7 a row
       whose in-band main tap lies at tap 5 has a tap-energy centroid near
       3.9, so no centring shift is made before a re-initialization, the
       complement lands at tap 1 two symbols away, and acquisition
       restarts on every retry.
     - high
     - The skew split and the centring take the in-band delay of each row,
       ``Re(h1_p*h0_p^H)/|h0_p|^2``, from the sums ``H0`` and ``H1`` of the
       tap monitor, which serves both. ADAPT.LEAK has a non-zero reset
       value, chosen by measurement so that the part outside the signal
       band decays while the accuracy and tracking targets hold, and the
       leakage takes only the out-of-band mode of each tap row, the
       (T-1)-th difference along the taps, so that it leaves the signal
       band to the gradient in every format. The
       testbench checks the centre-tap invariant, ``8*|det|^2 > P0*P1``,
       in every clock of SEQ_TRACK.
     - The invariant check of the scoreboard in every top-level test that
       reaches SEQ_TRACK and in ``make tracking``. Top-level test
       ``dup_cma`` (rows on one polarization a symbol apart, reached by CMA
       from the centre tap at T = 7, centred, re-initialized and tracking
       with the transmitted assignment and quadrants). ``make accuracy``
       and ``make tracking`` with the reset leakage.
   * - The pilot unit follows only shifts. A software load in tracking of a
       set whose main taps lie a symbol off, or a re-initialization that
       mirrors row 1 under DGD, moves the outputs without a shift, so the
       pilots are judged on the wrong symbols and wrong data follows with
       frame lock held. Sixteen loads during a LOS wrap a 4-bit epoch, so
       the first block after the resume looks current. A shift that another
       operation follows in the same gap never reaches the pilot unit, and
       a sync word that straddles a shift is missed.
     - high
     - Every applied operation reports its delay change per row: a rotation
       none, a shift its row shifts, a load or a re-initialization an
       unknown change. The gradient engine and the bank merge the reports
       of the operations applied while no block passes, and every block
       carries the merged report in its tag. The pilot unit moves its
       histories, lane trackers and alignment by a known change, and drops
       frame lock and clears the hunt at an unknown one. The epoch has 6
       bits, a unit marks a new epoch by the report instead of comparing
       the epochs of two blocks, and every operation clears the stored
       skew report, so no epoch compare aliases.
     - Top-level tests ``load_offcentre`` (a load in SEQ_TRACK of a set
       with both main taps a symbol later), ``reinit_dgd`` (a
       re-initialization with half a symbol of DGD), ``los_loads`` (128
       loads during a LOS, then the resume), ``sync_straddle`` (a shift
       between pilots 3 and 4 of a sync word with an UNLOCK count of one)
       and ``skew_rotate`` (a false-lock rotation that meets the split job
       of a shift), each reaching SEQ_TRACK with the transmitted assignment
       and quadrants. Unit tests ``pilot delays`` (loads and
       re-initializations in lock, a common shift in lock, aligning shifts
       across a sync word, a shift and a rotation in one gap, 64 loads in a
       gap) and ``adapt coef_ops``, and the formal proof ``coef_ops`` with a
       free shift request. A rotation cannot follow a shift in one gap at
       the top level, because its request needs pairs filtered by the
       shifted set, so only the unit test orders them.
   * - A format change during a false-lock search leaves W_f sums built
       from the test phases of two formats, and an SNR window across the
       change sets the LLR scale from powers of both. After a loss of
       signal the held frame lock gives boundaries that the pilots have
       not confirmed, and between frame lock and the realignment the
       free-running counter does, so a commit lands on one of them.
     - medium
     - The W_f sums and the SNR window restart at the first symbol of a
       new format, and the search goes on in that format. The automatic
       LLR scale of a block follows its own format, from the last SNR
       until the first full window of that format. A commit of either kind
       waits while the frame is held, from frame lock until the
       realignment and from a loss of signal until the sequencer next
       enters SEQ_TRACK or the pilots lock to the frame again and realign
       the counter, which STATUS.FRAME_HOLD shows. A loss of frame lock
       during the loss keeps the frame held until the realignment after the
       relock.
     - Top-level tests ``fmt_search`` (a format commit half a frame into
       a search, which ends at least K blocks after the switch),
       ``fmt_pairs`` (switches in SEQ_TRACK between every ordered pair of
       formats with the automatic LLR scale, the first SNR window after
       each switch and no WRONG, restart or bit error), ``fmt_run`` (50
       switches between QPSK and 16-QAM at the 16-QAM BER 1e-3 SNR),
       ``commit_lock`` (commits of both kinds between frame lock and the
       realignment, at several lanes) and ``commit_los`` (a next-boundary
       commit written during a LOS in SEQ_TRACK) and ``commit_boundary``
       (a next-boundary commit pending across a LOS over which the far end
       switches). The formal proofs
       ``commit_s4`` and ``commit_s16`` include the hold flags.
   * - At finite SNR the equalizer is MMSE, so 3 dB of PDL reads about
       2.4 dB at QPSK's BER 10^-3 point. Forming D as
       ``tr(B)^2 - 4*det(H0)*det(H1)`` loses precision to the common delay,
       and ``det(H0) = 0`` has no code.
     - medium
     - The accuracy statement carries the MMSE solution of the emulated
       signal and noise at each format's BER 10^-3 point. D is formed as
       ``(b11 - b22)^2 + 4*b12*b21``, and ``det(H0) = 0`` gives the
       largest DGD code.
     - Unit tests ``mon constructed`` (pure row delays, rotations, PDL, a
       swap and a near-singular ``H0``, against the model) and ``mon
       random``. Top-level tests ``monitors`` and ``monitors_dgd`` against
       the derived accuracy, with every point in ``make monitors-long``.

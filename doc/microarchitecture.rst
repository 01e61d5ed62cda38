.. ============================================================================
.. microarchitecture.rst: units, arithmetic and timing of the slice
.. ============================================================================

=================================
Wainscot-PDM Microarchitecture
=================================

1 Pipeline
==========

1.1 Data path
-------------

The slice is one pipeline on ``clk_i``. Every pipeline register advances in
every clock, and a valid bit travels with each block, so an input gap is a
bubble that moves down the pipeline and the latency is fixed. State that
spans blocks advances only on valid blocks. The units on the data path, in
order, are the ingress, the butterfly, the carrier recovery, the pilot
unit and the demapper. The blind error unit and the gradient engine close the
adaptation loop from the butterfly output back to its coefficients. The
control unit holds the registers, the frame counter, the commit logic and
the sequencer.

1.2 Clock numbering
-------------------

A value is said to be held at clock ``c`` when the register that holds it was
written at the rising edge that starts clock ``c``. A block enters at clock
``c`` when it is on the input port with ``in_valid_i`` high in clock ``c``.
Every timing rule below is stated in these terms, and the bit-exact model
follows them clock by clock.

1.3 Latency
-----------

The following table gives the clock at which a block that entered at clock
``c`` is held in each unit's output register. The look-ahead ``A`` of the
carrier recovery is ``ceil(16/S)`` blocks (1 at ``S = 16``, 4 at
``S = 4``).

=========================  ====================  ======  =====
Register                   Clock                 S = 16  S = 4
=========================  ====================  ======  =====
ingress input register     c + 1                 1       1
ingress output (R)         c + 9                 9       9
butterfly output (X)       c + 15                15      15
carrier output (Z)         c + 15 + 12 + A       28      31
pilot output               c + 16 + 12 + A       29      32
slice output               c + 34 + A - 1        34      37
=========================  ====================  ======  =====

The measured latency is checked on every block by ``make test``.

2 Arithmetic
============

Every quantity is an integer in two's complement. Two operators are used
throughout.

* ``rnd(v, k) = floor((v + 2^(k-1)) / 2^k)`` rounds half up, and
  ``rnd(v, 0) = v``.
* ``sat(v, n)`` clamps ``v`` to ``[-(2^(n-1)-1), 2^(n-1)-1]``. Saturation is
  symmetric, so a saturated value can always be negated.

Products of complex values are exact. A complex ``a`` times ``b`` is
``(a.re*b.re - a.im*b.im, a.re*b.im + a.im*b.re)`` and ``conj(b)`` negates
``b.im``. Constant tables use ``round()``, which rounds half away from zero.

3 Ingress
=========

3.1 Derotation and gain
-----------------------

The oscillator phase ``PA`` is a 24-bit binary angle. A block that enters
at clock ``c`` uses ``PA``, the gain ``G_p`` of each polarization and the
frequency word ``FW`` in use (section 12.4) as held at clock ``c+1``. After
that clock, ``PA`` advances by ``2S*FW`` modulo 2^24. Sample ``n`` of the block has the
phase ``theta_n = (PA + n*FW) mod 2^24`` and the phasor index
``i_n = rnd(theta_n, 14) mod 1024``. The phasor tables hold
``cos_tab[i] = round(2047*cos(2*pi*i/1024))`` and
``sin_tab[i] = round(2047*sin(2*pi*i/1024))``. Reset and soft reset set
``PA`` to zero.

The complex scale of the sample is

* ``C.re = rnd(G_p*cos_tab[i_n], 8)``,
* ``C.im = rnd(-G_p*sin_tab[i_n], 8)``,

and the output sample is ``R = (sat(rnd(P.re, 11), 8), sat(rnd(P.im, 11), 8))``
with ``P = x*C``, where ``x`` is the input sample. A block in which any
component of ``R`` saturated is an RSAT event.

The registers of a block that is held in the ingress input register at
clock ``c + 1`` are given in the following table. Every multiplier of a
signal by a signal has a clock to itself, and the word and the gain are
copied for every sample a clock before they are used, so that no single
register drives all the samples. The phasor register holds the sign ``s``
and the magnitude of each phasor, once for each polarization, and the gain
is held once for each scale product. The tables are read without the
quadrant, which selects magnitude and sign in the phasor clock. The scale
product ``G_p*|phasor|`` is taken in two parts, by the upper five and the
lower six bits of the magnitude. The scale register holds
``|C| = floor((G_p*|phasor| + 128 - s) / 256)``, which equals the magnitude
of ``rnd(G_p*phasor, 8)``, in two copies, and the sample is held with the
sign of the part of ``C`` that it meets, once for each real product. The
product is taken in two parts, ``x*C_H`` and ``x*C_L`` with
``|C| = 256*C_H + C_L``, and the rounding adder joins them. Products and
multi-operand sums are formed as rows in carry-save form, ended by a
parallel-prefix carry chain.

========  ===============  ===================================================
Clock     Register         Contents
========  ===============  ===================================================
c + 2     step             copies of ``FW`` for every sample, and of ``PA``
c + 3     index            ``i_n``
c + 4     table part       the four parts of the rising and falling
                           quarter-wave tables, and the quadrant
c + 5     phasor           sign and magnitude of ``cos_tab[i_n]`` and
                           ``-sin_tab[i_n]``, with copies of ``G_p`` for every
                           scale product
c + 6     scale product    the two parts of ``G_p*|phasor|``, and the signs
c + 7     scale            ``|C|`` in two copies, and ``x`` with the sign of
                           the part of ``C`` for each real product
c + 8     sample product   ``x*C_H`` and ``x*C_L`` for the four real products
                           of ``x*C``, 16 bits each
c + 9     output           ``R`` and RSAT, with the valid bit, and four copies
                           of ``R`` for the butterfly
========  ===============  ===================================================

3.2 AGC
-------

The AGC of polarization ``p`` sums ``|R|^2 = R.re^2 + R.im^2`` over the
``2S`` samples of each accepted block and over a window of ``2^WINDOW``
accepted blocks. At the end of a window it takes the mean
``P = floor(sum / (2S * 2^WINDOW))`` and the error ``E = TARGET - P``. The
gain register ``GA`` is 20 bits, unsigned, with ``G = floor(GA / 256)``.
The update is ``GA = min(max(GA + floor(E / 2^SHIFT), 0), 2^20 - 1)``.

The window whose last block entered at clock ``c`` writes ``GA`` at the end
of clock ``c + 13``, so blocks that enter from clock ``c + 13`` on use the new
gain. The update is skipped when AGC_EN is clear or the fast-loss flag is
held at clock ``c + 13``. Window membership is decided as blocks enter. The
first block after reset or soft reset and the boundary block of every
commit start a new window, and a partial window before them is discarded.
A window uses the WINDOW, TARGET and SHIFT held while its blocks are in the
ingress input register (clock ``c + 1`` of each block). Because a commit
starts a new window, these values are the same for every block of a
window, and a commit that lands while the last block of a window is still
in the pipeline does not change that window's update. ``GA`` resets to
65536 (unity) at reset and soft reset.

3.3 Loss-of-signal detector
---------------------------

A block is low when the sum of ``x.re^2 + x.im^2`` over both polarizations
and all ``2S`` samples of each is below ``THRESH * 4S``. The detector is a
state machine that processes the input port of clock ``c`` (valid and low)
in clock ``c + 3``, so its flags after that step are held from clock
``c + 4``. Each step, with ``v`` the valid bit and ``lo`` the low bit:

1. ``idle = v ? 0 : min(idle + 1, 2^16 - 1)`` and
   ``run = v ? (lo ? min(run + 1, 2) : 0) : run``.
2. ``fire = (v and lo and run >= (FAST_TWO ? 2 : 1))`` or
   ``(not v and CLOCKS != 0 and idle == CLOCKS)``, with the new ``idle``
   and ``run``.
3. Outside LOS: fast loss rises on ``fire`` and falls on ``v and not lo``.
   The debounce count ``deb`` is then ``fast ? min(deb + 1, 2^16 - 1) : 0``
   with the new fast-loss value, and LOS is declared when
   ``deb >= DEBOUNCE`` while fast loss is held. Declaring LOS clears the
   good-block count ``good``.
4. In LOS: ``good = v ? (lo ? 0 : good + 1) : good``. When
   ``good >= RESUME``, LOS and fast loss both fall and ``deb`` clears.

Whether the step runs under rule 3 or rule 4 depends on the LOS flag held
before the step, and the test ``deb >= DEBOUNCE`` uses the new ``deb`` and
the new fast-loss value, so a DEBOUNCE of one or less declares LOS in the
step in which fast loss rises. The step in clock ``c + 3`` uses THRESH,
FAST_TWO, CLOCKS, DEBOUNCE and RESUME as held in that clock. Reset and soft
reset set ``idle``, ``run``, ``deb`` and ``good`` to zero and clear both
flags. The detector steps in every clock from the first clock after reset
or soft reset, and its first three steps see no valid block, so they count
as idle clocks.

A rise of fast loss is a FAST_LOSS event, a declaration a LOS_SET event and
the end of LOS a LOS_CLEAR event. Each event is signalled for one clock,
the first clock in which the new flag value is held (clock ``c + 4``). Fast
loss and LOS freeze adaptation and the AGC, and LOS freezes the sequencer.

4 Butterfly
===========

Output symbol ``k`` of polarization ``p`` is

``X_p[k] = (sat(rnd(A.re, 8), 12), sat(rnd(A.im, 8), 12))`` with
``A = sum over q in {0,1} and t in [0, T) of M_pq[t] * R_q[2k + 1 - t]``.

``R_q[j]`` for ``j < 0`` is sample ``j + 2S`` of the previous accepted
block, and zero before the first block after reset. The centre tap is
``t = (T-1)/2``. A block in the ingress output register at clock ``c`` is
filtered with the active bank held at clock ``c``. The active bank takes a
whole coefficient set from the gradient engine in one clock together with
its epoch and its delay report (section 5.4). The block carries the epoch
of the bank and the delay reports of the sets taken since the previous
valid block in its tag (``xtag_t``). A block in which any component of
``X`` saturated is an XSAT event.

4.1 History and active bank
---------------------------

The history holds the last ``T - 2`` samples of each polarization of the
last block that was valid in the ingress output register, and a gap leaves
it unchanged. Hard and soft reset set it to zero, so the first block after
either sees zero for every ``j < 0``.

The active bank takes the set and its epoch at the end of every clock in
which the gradient engine strobes a load, whether or not a block is
present. A block in the ingress output register in that clock is still
filtered with the previous set and carries the previous epoch. Hard and
soft reset put the identity into the bank and zero into the epoch, and a
soft reset in the same clock as a load takes precedence over the load. A
coefficient of the active bank lies in ``[-2047, 2047]``, as every
coefficient the gradient engine computes does, which keeps every product
within 19 bits.

The bank merges (section 5.4) the delay reports of the sets it takes into
a running report. A valid block in the ingress output register at clock
``c`` carries the running report held at ``c``, and at the end of that
clock the running report becomes the report of a set taken in clock ``c``,
or the empty report when none is taken. In a clock without a valid block
the report of a set taken in that clock is merged into the running report.
A block therefore reports every operation that took effect on the bank
since the previous valid block, however many there were. Hard and soft
reset empty the running report.

XSAT is raised only for a valid block. The symbols, tag, epoch and delay
report in the butterfly output register have no meaning in a clock without
a valid block.

4.2 Pipeline
------------

Every real product of a coefficient component and a sample component has
its own register, and the sums are exact. A product is taken in two parts,
by the upper half ``M_H`` and the unsigned lower half ``M_L`` of the
coefficient component (``M = 64*M_H + M_L``), and the term sums join the
parts. The butterfly reads its own copy of ``R`` and of the history for
each output row and coefficient component, so that a sample bit drives the
multipliers of one row and component only, and its own copy of the
coefficient bank for each output symbol. The history is held once for the
even and once for the odd output symbols. It holds data only and is not
reset. It is emptied in the first clock after reset and by a soft reset.
Products and sums are formed as rows in carry-save form, ended by a
parallel-prefix carry chain, and the pair sums by a carry select. The
registers of a block held in the ingress output register at clock ``c``
are given in the following table.

========  ==========  =========================================================
Clock     Register    Contents
========  ==========  =========================================================
c + 1     product     the parts of the four real products of every complex
                      product, 14 bits each
c + 2     term sum    one complex product per symbol and component, 20 bits,
                      the real part less two
c + 3     pair sum    two term sums, 21 bits
c + 4     quad sum    up to four pair sums, 23 bits
c + 5     rounded     ``rnd(A, 8)`` of each component, 17 bits
c + 6     output      ``X``, XSAT, tag, epoch and delay report, with the
                      valid bit
========  ==========  =========================================================

5 Adaptation
============

5.1 Symbol selection
--------------------

The gradient engine keeps four slot indices ``s_i``. The block held in the
butterfly output register at a clock uses symbols ``k_i = s_i mod S``. After
each valid block ``s_i = (s_i + STEP) mod S``. In the clock after a commit,
which is the first clock that holds the new active PATTERN, the slots are
loaded from it instead of stepped. The load takes effect at the end of that
clock, so a block held in the butterfly output register in that clock still
uses the old slots. Reset loads the slots from the reset value of PATTERN,
and a soft reset loads them from the active PATTERN, which it keeps.

5.2 Blind error (CMA and CMA-QAM)
---------------------------------

The blind error unit gives one error per selected symbol. Plain CMA drives
every symbol toward one modulus, which acquisition uses first, and CMA-QAM
drives it toward the nearest ring power of the format. The error mode
(``err_mode``), the ring powers and DPC_WEIGHT are taken as held at the
block's butterfly output clock. Each selected symbol uses the format of its
own slot ``k_i`` (section 8.4) and the ring powers ``Phat_h`` of that
format, so the symbols of one block may use two formats. In ERR_DD the blind errors are computed as in
ERR_CMA_QAM but are not used. The control unit never drives the code 3,
which an assertion flags, and the unit then computes as in ERR_CMA_QAM.

For each selected symbol ``X`` of polarization ``p``:

1. ``P = X.re^2 + X.im^2``.
2. ``d_h = Phat_h - P`` for every ring ``h`` of the format, and ``h*`` is the
   ring (the ring class of the symbol) with the smallest ``|d_h|``, the
   lowest ``h`` on a tie. The class is found in every error mode.
3. In ERR_CMA, ``d = Rcma_f - P`` with the modulus ``Rcma_f`` of the
   format, and in every other mode ``d = d_h*``.
4. ``dP = sat(rnd(d, 4), 12)``, with unity at 1024.
5. ``e = (sat(rnd(dP*X.re, 10), 12), sat(rnd(dP*X.im, 10), 12))``.

The modulus ``Rcma_f`` is the active value of CMA_MOD_A or CMA_MOD_B for
the format of the block (interface document, section 5), with unity at
2^14. Its reset value is ``E|a|^4 / E|a|^2`` of the constellation scaled to
unit mean power, as given in the following table.

======  ===================  =========
Format  ``E|a|^4/E|a|^2``    Reset
======  ===================  =========
QPSK    1                    16384
16-QAM  1.32                 21627
64-QAM  1.380952             22626
======  ===================  =========

The 64-QAM rings group the nine radii of the square constellation into six
classes, {2}, {10, 18}, {26, 34}, {50, 58}, {74} and {98} in units where the
levels are odd integers, and each class power is the mean power of its
points divided by 42.

The errors of the block held in the butterfly output register at clock 0 are
held in the blind error output register at clock 8, with the block's epoch,
in every error mode.

5.3 Gradient and update
-----------------------

The accumulator ``acc_pq[t]`` of row ``p``, column ``q`` and tap ``t`` is a
26-bit complex value with unity at 2^24. The coefficient is
``M_pq[t] = sat(rnd(acc_pq[t], 14), 12)``. The accumulators move by at most
one update per clock, written at the end of that clock, and an update adds
one increment ``inc`` to every accumulator:

``acc = sat(acc + inc, 26)`` per component.

The increment is the sum of two terms, the gradient term of one block and
the differential phase (DPC) term of one block, each of which counts or is
zero on its own:

``inc = sat(G + D, 27)`` per component.

The saturation to 27 bits never changes a result, because a term of that
size saturates the accumulator either way. An update in which any
component of any accumulator saturated at 26 bits is an ACC_SAT event, in
the clock after it is written, which is the first clock that holds the
saturated value.

**Error source.** The errors of a block come from the blind error unit in
the modes ERR_CMA and ERR_CMA_QAM, held in its output register at clock 8
after the block's butterfly output clock, and from the decision-directed
error unit in ERR_DD, held in its output register at clock 9. The engine
multiplies in clock ``c`` the errors held at ``c`` of the source that
``err_mode`` selected in clock ``c - 1``, so a change of ``err_mode`` takes
effect one clock later and every product of a clock comes from one source.
Because the blind path is one clock shorter, a change from a blind mode to
ERR_DD would meet the block that the blind path has just used again.
The products of a clock are therefore discarded when its source is the
DD unit and the source of the clock before was the blind
error unit. A change from ERR_DD to a blind mode skips one block. Every
block contributes to at most one gradient term, and every update holds at
most one gradient term, so a change of mode never adds more than one
normal update to the accumulators. An ``err_mode`` of 3 selects the blind
error unit.

**Gradient term.** For row ``p``, column ``q`` and tap ``t`` the gradient of
a block is

``Gr_pq[t] = sum over i of e_p[k_i] * conj(R_q[2k_i + 1 - t])``,

with ``R`` as in section 4 for the same block. Its term is

``G = Gr * 2^(12 - m) - leak(A3)`` per component,

where ``m`` is MU_CMA for a block of the blind source (MU_CMA + 1 while
FORMAT is 64-QAM) and MU_DD for a block of the DD source, taken as 12 when
it is larger, ``A3`` is the accumulator held three clocks before the
update, and ``leak(a)`` is ``a / 2^l`` truncated toward zero, or zero when
``l = 0``. The shift ``m`` is formed from the active values (FORMAT
included) held three clocks before the update, in the clock that computes
the leakage, and the leakage ``l`` is the active value held a clock before
that one. The leakage is taken a clock
ahead of the shift so that the clocks of the shift, of the increment and
of the write each hold a single carry chain. With an update in each clock,
the leakage of one update is thus taken from the value before the three
updates that precede it.

**DPC term.** While ``dpc_en`` is high the blind error unit's phase
difference ``dphi`` of a block (``dpc_phase``, the sum of the four pair
differences in binary-angle units of ``2*pi/2^12``) turns row 0 by
``-j*g*dphi/2`` and row 1 by ``+j*g*dphi/2`` (Electronic Polarization
Control Algorithms for Coherent Optical Transmission, section II.B and
II.C). With ``a = floor(A3 / 2^10)`` for each component of the accumulator
``A3`` held three clocks before the update, and
``d(a) = sat(rnd(dphi * a, MU_DPC), 26)``, the term is

============  =============================  =============================
Row           ``D.re``                       ``D.im``
============  =============================  =============================
0             ``d(A3.im)``                   ``-d(A3.re)``
1             ``-d(A3.im)``                  ``d(A3.re)``
============  =============================  =============================

MU_DPC is the value held three clocks before the update, in the clock of
the products. The term measures
``dphi/2`` in units of ``pi/4`` (``dphi / 2^10``), so the gain in radians is
``4/pi * 2^-MU_DPC``. A value of ``dphi`` enters when ``dpc_valid`` and
``dpc_en`` are both high in the clock in which it is held, which is
clock 10 after the block's butterfly output clock.

**Timing.** The following table gives, for a block held in the butterfly
output register at clock 0, the clock at the end of which each term is
written and the loop latency from the butterfly output register to the
first block filtered with the update.

=====================  ==============  =============  ============
Term                   Input held at   Written at     Loop latency
=====================  ==============  =============  ============
gradient, blind modes  8               12             15
gradient, ERR_DD       9               13             16
DPC                    10              13             16
=====================  ==============  =============  ============

Every path stays within the requirement of 16 clocks. The DPC path takes
four clocks more than the budget of 12 in the slice architecture, because
its product of two signals and its rounding by MU_DPC each take a stage,
and the blind error unit registers the symbols ahead of its dot products.

The gradient term passes these registers, with ``c`` the clock that
holds the errors.

========  ====================================================================
Clock     Register
========  ====================================================================
c + 1     the four real products of every ``e * conj(R)``, with the source
c + 2     ``Gr``, the sum over the four selected symbols, and ``leak(A3)``,
          ``A3`` read in clock ``c + 1``
c + 3     ``Gr * 2^(12 - m) - leak(A3)``
c + 4     ``inc``
========  ====================================================================

The DPC term passes the partial products of ``dphi`` with the upper and
lower halves of ``a`` (clock ``c + 1``, with ``A3`` read in clock ``c``),
the rounded ``d`` (``c + 2``) and ``inc`` (``c + 3``), with ``c`` the clock
that holds ``dphi``. In steady state the update of
one clock thus holds the gradient term of one block and the DPC term of the
block before it.

A term counts only if its block was valid and the block's epoch equals the
accumulators' epoch at the clock of the update. An update is written only
if one of its terms counts, no coefficient operation is applied in that
clock and no rotation is in flight (section 5.4), ADAPT_EN is set, the
sequencer is in a mode that adapts, and neither fast loss nor LOS is held
in that clock. Accumulators written at the end of clock ``u`` filter the
block held in the ingress output register at clock ``u + 3``. The gradient
engine registers the coefficients and the epoch at the end of clock
``u + 1`` and raises the load strobe of the active bank in clock ``u + 2``.
The strobe is high in the clock after every write of the registered set,
even one that leaves the values unchanged, and the registered set always
matches the bank.

**Stable range.** The gains that keep each loop stable were measured with
the double-precision model of the same block update (``make gain-sweep``,
16-QAM at 17 dB, 30 to 40 seeded channels per gain), and are given in the
following table. The ranges were measured with the loop delays and the
DPC gain scale of this section, in which the update of a block reaches
the block that enters 21 clocks after it for CMA and 22 for DPC and MDDA.
The RTL has not been swept.

==============  ==========================  ==================
Loop            Stable gain shift           Reset default
==============  ==========================  ==================
plain CMA       9 to 12 (QPSK 8 to 12)      MU_CMA 9
CMA-QAM         9 to 12                     MU_CMA 9
DPC             5 to 10, the highest swept  MU_DPC 6
MDDA            8 to 11, the highest swept  MU_DD 8
==============  ==========================  ==================

Plain CMA on QPSK leaves both outputs on one polarization in 7 to 15 of
the 40 channels at each gain from 9 to 12, which is the case that the
singularity check of section 14.1 serves.

The ranges hold for 16-QAM. 64-QAM needs the lower gain of 2^-10 in its
blind loops, so it takes MU_CMA + 1 in the gradient term above, and the
reset value serves every format. At 2^-9 the blind stage leaves one output of most
64-QAM channels too poorly separated when MDDA takes over, and MDDA then
drives that output further off. The frequency loop plays no part in this,
because the double-precision model misses as many channels at 2^-9 with
the loop switched off (``make algo-acquire-qam64``).

A committed CMA gain shift MU_CMA below 9 raises STATUS.GAIN_RANGE. The
limit follows the delayed first-order loop, which is stable only while its
gain per block stays below ``2*sin(pi/(2*(2D+1)))``, about 0.10 at the loop
delay ``D`` of 15 blocks, with the sum of four products per block. The
test ``gain_range`` checks convergence inside the range and saturation
without a wrap at ``m = 2``.

5.4 Coefficient operations
--------------------------

A coefficient operation replaces every accumulator in one clock ``u`` and
advances the epoch by one, modulo 64. At most one operation applies per
clock, in the priority load, re-initialization, shift, rotation. A request
that is pending in a clock is applied in that clock, and when one applies
every other pending re-initialization, shift or rotation is cancelled,
which is a CANCEL event. A load is never cancelled. The shift sits below
the re-initialization, which centres row 0 itself and replaces row 1, and
above the rotation, because it writes in its own clock and a rotation
computed on the unshifted rows is derived from the old matrix like any
other. The operations are:

* load: ``acc = sat(stage, 12) * 2^14``, from the staging window as held at
  clock ``u``;
* shift by ``(s_0, s_1)``, with ``s_p`` in ``[-R, R]`` and
  ``R = floor((T-1)/4)``: ``acc_pq[t] = acc_pq[t - 2*s_p]`` for both columns
  ``q`` when ``0 <= t - 2*s_p < T``, and zero otherwise;
* re-initialization with the centring shift ``s_c`` in ``[-R, R]``: row 0
  is first shifted by ``s_c`` as above, giving ``a_0q``, and then
  ``acc_10[t] = -conj(a_01[T-1-t])`` and ``acc_11[t] = conj(a_00[T-1-t])``;
* rotation by a 10-bit binary angle ``a``: row 0 is multiplied by
  ``(rc[a], rs[a])`` and row 1 by ``(rc[a], -rs[a])``, each product followed
  by ``sat(rnd(., 15), 26)``, with ``rc[a] = round(32767*cos(2*pi*a/1024))``
  and ``rs[a] = round(32767*sin(2*pi*a/1024))``.

Each component of a rotated accumulator is rounded and saturated once, after
the two products that form it are added, for example
``sat(rnd(acc.re*rc[a] - acc.im*rs[a], 15), 26)`` for the real part in row 0.
The negations of a re-initialization are saturated as well, although a
symmetric accumulator never overflows there.

A positive ``s_p`` moves the taps of row ``p`` to higher indices, which
delays output ``p`` by ``s_p`` symbols.

An operation is applied in the clock in which it is pending: it is
acknowledged to the control unit in that clock, and every other pending
re-initialization or rotation is cancelled in that clock. No operation is
applied during soft reset, and a pending load is applied in the first clock
after it.

A rotation reads its phasor table and forms its products in stages of
their own, so it does not write the accumulators in its own clock ``u``. It reads the angle and the accumulators held at clock
``u``, advances the epoch at the end of clock ``u``, and writes the rotated
set tap by tap, so the last tap is written at the end of clock ``u + T + 4``,
which counts as the write of the whole set for the coefficient timing of
section 5.3. In clocks ``u + 1`` to ``u + T + 4`` no update is written and no
re-initialization, shift or rotation is applied; such a request stays
pending and is applied in the first clock after. A load is applied in those clocks as
in any other, and it overwrites the accumulators and abandons the rotation.
Until the rotated set is complete, the coefficients and epoch sent to the
active bank stay those from before the rotation.

The taps are written in ascending order, tap ``t`` of all four
accumulators at the end of clock ``u + 5 + t``. An update that falls due
during the rotation is dropped. An abandoned rotation is no CANCEL event,
because it was already applied, and the bank then goes from the epoch
before the rotation straight to that of the load. A soft reset ends a
rotation like any other state.

Reset and soft reset put the identity into the accumulators (``2^24`` at the
real part of the centre tap of ``acc_00`` and ``acc_11``) and the active bank,
and zero into the epoch. They discard every term in flight, and
``err_mode`` counts as selecting the blind error unit in every clock of the
reset, for the source of the next clock and for the discard rule of
section 5.3.

**Delay report.** Every applied operation reports what it did to the delay
of each output, so that the pilot unit can follow it (section 13). A delay
report (``delay_report_t``) has three fields: ``op``, set when it holds an
operation, ``unknown``, set when it holds an operation whose new set can
place an output at any delay, and ``shift``, a signed 6-bit number per row,
the number of symbols by which the operations delay the output of that row.
The report of each operation is given in the following table, and the empty
report has every field zero.

==================  ======  ===========  ======================
Operation           ``op``  ``unknown``  ``shift``
==================  ======  ===========  ======================
load                1       1            0
re-initialization   1       1            0
shift               1       0            ``(s_0, s_1)``
rotation            1       0            0
==================  ======  ===========  ======================

A re-initialization is unknown although its centring shift is known,
because row 1 is replaced by the complement of row 0, whose delay mirrors
that of row 0 about the centre tap.

Merging an older report ``a`` with a newer report ``b`` gives ``op = a.op or
b.op`` and, with ``v_p = a.shift_p + b.shift_p``, ``unknown = a.unknown or
b.unknown or v_p`` outside ``[-16, 15]`` for either row. The merged
``shift_p`` is ``v_p`` when ``unknown`` is clear and 0 when it is set. The
function ``delay_merge`` of ``wsc_pkg`` forms it, and every merge below
takes the older report first.

The gradient engine keeps a pending report. In the clock ``u`` of every
applied operation it merges the operation's report into it. In a clock in
which it registers the coefficient set for the active bank (section 5.3),
the register takes the pending report as held in that clock, and the
pending report then becomes the report of an operation applied in that
clock, or the empty report. The report therefore travels with the first
set that holds the operation: the set of a load, re-initialization or shift
registered at the end of ``u + 1``, and the completed set of a rotation. A
load that abandons a rotation hands over both reports merged, with its own
set. A registered set with no operation since the previous one carries the
empty report. Reset and soft reset empty both reports. The active bank takes
the registered report with the set and merges it into its running report
(section 4.1).

**Epoch range.** The epoch never aliases, so a block's epoch identifies its
coefficient set in every compare. The units compare epochs in two ways.

* A unit that acts on the first block of a new epoch (the pilot unit) reads
  ``op`` in the block's delay report rather than comparing the block's
  epoch with that of the previous block. ``op`` is set exactly when an
  operation took effect on the bank since the previous valid block, however
  many were applied while no block passed, for example loads during a loss
  of signal.
* The other compares set the epoch of a block, or a value derived from the
  block, against the accumulator epoch (the gradient terms, the false-lock
  pairs and rotation request, the skew report) or the bank epoch against
  the accumulator epoch (the singularity check and the monitors). At most
  one operation is applied per clock. The bank at clock ``c`` holds the set
  of every operation applied up to clock ``c - 3``, except a rotation still
  in flight, which only a load can follow. A block filtered at clock ``c``
  is compared at the latest at clock ``c + L``, and the skew report, which
  is kept after its block, is cleared by every applied operation (section
  13.2). The accumulator epoch is thus at most ``L + 4`` operations, 41 at
  ``S = 4``, past any epoch it is compared with, well below the 64 values of
  the 6-bit epoch.

No operation waits for the epoch. STATUS.EPOCH, COEF_CMD.SNAP_EPOCH,
SKEW.EPOCH and the epochs of PDL and DGD show its low four bits.

6 Carrier recovery
==================

6.1 Test phases
---------------

Each symbol of both polarizations is reduced to
``Xq = (sat(rnd(X.re, 3), 8), sat(rnd(X.im, 3), 8))``. For test phase
``i = 0..31``, with ``phi_i = (i - 16)*pi/64``,
``bc_i = round(64*cos(phi_i))`` and ``bs_i = round(64*sin(phi_i))``, the
rotated symbol is

* ``Y_i.re = sat(rnd(Xq.re*bc_i + Xq.im*bs_i, 6), 8)``,
* ``Y_i.im = sat(rnd(Xq.im*bc_i - Xq.re*bs_i, 6), 8)``.

The distance of a symbol is ``D_i = DT_f(Y_i.re) + DT_f(Y_i.im)`` with the
table ``DT_f(y) = min(255, round((y - l)^2))`` for the level ``l`` of format
``f`` nearest to ``y``, where ``f`` is the format of the symbol (section
8.4). The levels, in units of 1/16, are
``16/sqrt(2)`` for QPSK, ``16*{1,3}/sqrt(10)`` for 16-QAM and
``16*{1,3,5,7}/sqrt(42)`` for 64-QAM, each with both signs.

6.2 Window and decision
-----------------------

A group is four consecutive symbols of one block, and its sum
``GS_i`` adds ``D_i`` over the four symbols of both polarizations. The groups
of all valid blocks, in order, form one sequence. The window of a group
adds ``GS_i`` of the group itself, of the ``HALF`` groups before it in that
sequence (zero where the sequence has none since reset) and of the ``HALF``
groups after it. The later groups of the group's own block always count.
Groups of later blocks count only if those blocks are held in the butterfly
output register in the ``A`` clocks after the group's own block, up to the
first of those clocks with no valid block. ``HALF`` is the value held when
the group's block is in the butterfly output register. The estimate
``i_g`` is the test phase with the smallest window sum, the lowest ``i`` on
a tie. The selection takes two clocks. The first compares all pairs
within each quarter of the test phases (``i = 4k..4k+3``), the second all
pairs of the eight quarter winners, and the lower index wins every tie.

6.3 Unwrapping and rotation
---------------------------

The unwrapper keeps the previous estimate ``i_p`` (reset 16) and a quadrant
count ``q`` (reset 0, modulo 4), and steps once per valid group in order.
With ``d = i_g - i_p``, ``q`` falls by one when ``d > 16`` and rises by one
when ``d < -16``. The carrier phase is
``Phi = (i_g - 16 + 32q) mod 128`` in units of ``pi/64``, with ``q`` as it
stands after the step of the group, and ``i_p`` then takes ``i_g``. Reset
and soft reset return the unwrapper and the window history to their reset
values. Every symbol of the group is rotated at full precision:

* ``Z.re = sat(rnd(X.re*rc7[Phi] + X.im*rs7[Phi], 11), 12)``,
* ``Z.im = sat(rnd(X.im*rc7[Phi] - X.re*rs7[Phi], 11), 12)``,

with ``rc7[j] = round(2047*cos(j*pi/64))`` and
``rs7[j] = round(2047*sin(j*pi/64))``. Each block in the carrier output
register carries the ``Phi`` of its last group.

The phasor of each group is copied for every symbol and polarization when
it is read, so that no phasor register drives the multipliers of a whole
group. The rotation can take a component up to a factor of ``sqrt(2)``
past the range of ``Z``, and a block in which ``sat`` held any component is
flagged with ``zsat``, which the control unit counts as a ZSAT event. The
carrier output register holds one flag per symbol and polarization, and
``zsat`` is their OR.

6.4 Short estimate
------------------

For the decision-directed error unit the carrier recovery gives, for every
valid block, the short estimate ``i_s``, the test phase with the smallest
sum of ``GS_i`` over the block's own groups (lowest ``i`` on a tie), and
for the four selected symbols of each polarization the nearest level index
of each dimension of ``Y_i`` at every test phase. Both are held six clocks
after the block's butterfly output clock. The level index counts the levels
of the format of the selected symbol's slot (section 8.4) from the most
negative one, which is index 0, upward,
and a component of zero takes the lowest positive level. The selected
symbols are those of the slots ``k_i`` that the block uses in the blind
error unit.

7 Demapper
==========

Each dimension ``y`` of ``Z`` is demapped against the levels ``n*A_f`` with
``n`` odd and ``|n| < sqrt(M)``, where ``A_f`` is 91 for QPSK, 40 for 16-QAM
and 20 for 64-QAM. The labels of a dimension are Gray codes with bit 0 the
sign (1 for negative). For 16-QAM bit 1 is 1 on the inner levels. For 64-QAM
the labels from ``-7A`` to ``7A`` are 100, 101, 111, 110, 010, 011, 001,
000, written as bit 0, bit 1, bit 2.

The max-log metric of bit ``b`` is

``Lambda_b = (min over levels with b = 1 of (y - l)^2 - min over levels
with b = 0 of (y - l)^2) / (4*A_f)``,

which is an exact integer. The LLR is
``sat(rnd(Lambda_b * SCALE_p, 8), 5)`` with the LLR scale of the symbol's
polarization held when the block is in the pilot output register, and
the hard decision is 1 when ``Lambda_b < 0``. The product by the scale takes
two clocks. In the first, the lower seven bits of ``Lambda_b`` and the
upper seven bits, the top one of weight ``-2^6``, are each multiplied by the
scale in digits of two bits, each of which selects 0, 1, 2 or 3 times the
scale. The second clock adds the two products. The scale and three times the
scale are copied for every lane a clock before the first, so that no
register drives the multipliers of a whole polarization.
Symbol ``k`` is demapped, and its lanes ordered, in its own format from the
tag (section 8.4), which is also the format of ``out_format_o[k]``. The
pilot flags of the block and the frame start of its tag pass through the
demapper unchanged.

The metric is a piecewise-linear function of ``y`` and ``u = |y|``. The
following table gives it for every bit, with ``A = A_f`` and ``sgn(y)``
equal to 1 for ``y >= 0`` and -1 otherwise. At a segment boundary both
segments give the same value.

=======  ===  ======================  ==========================
Format   Bit  Segment                 ``Lambda_b``
=======  ===  ======================  ==========================
QPSK     0    all ``y``               ``y``
16-QAM   0    ``u <= 2A``             ``y``
16-QAM   0    ``u > 2A``              ``2y - 2A*sgn(y)``
16-QAM   1    all ``y``               ``u - 2A``
64-QAM   0    ``u <= 2A``             ``y``
64-QAM   0    ``2A < u <= 4A``        ``2y - 2A*sgn(y)``
64-QAM   0    ``4A < u <= 6A``        ``3y - 6A*sgn(y)``
64-QAM   0    ``u > 6A``              ``4y - 12A*sgn(y)``
64-QAM   1    ``u <= 2A``             ``2u - 6A``
64-QAM   1    ``2A < u <= 6A``        ``u - 4A``
64-QAM   1    ``u > 6A``              ``2u - 10A``
64-QAM   2    ``u <= 4A``             ``2A - u``
64-QAM   2    ``u > 4A``              ``u - 6A``
=======  ===  ======================  ==========================

8 Control
=========

8.1 Sequencer
-------------

The sequencer runs the acquisition of the slice. From the centre-tap
identity (or the staged coefficients) it adapts with plain CMA, then with
CMA-QAM ring selection, adds the DPC row term, runs the false-lock search,
lets the frequency loop and the carrier recovery settle, and hunts for the
pilots. It enters MDDA tracking only when the pilot unit reports frame
lock with a passed phase check. The state is held in ``state`` of type
``seq_state_e``, every change of state is a SEQ event, and STATUS.SEQ_STATE
reads it.

The state drives the outputs given in the following table. ``adapt`` is
high only while CTRL.ADAPT_EN is set, in the states marked.

=============  =====  =============  ======  =========
State          adapt  ``err_mode``   dpc_en  freq_fine
=============  =====  =============  ======  =========
SEQ_IDLE       0      ERR_CMA        0       0
SEQ_INIT       0      ERR_CMA        0       0
SEQ_CMA        1      ERR_CMA        0       0
SEQ_CMA_QAM    1      ERR_CMA_QAM    0       0
SEQ_DPC        1      ERR_CMA_QAM    1       0
SEQ_SEARCH     1      ERR_CMA_QAM    1       0
SEQ_SETTLE     1      ERR_CMA_QAM    1       0
SEQ_HUNT       1      ERR_CMA_QAM    1       1
SEQ_TRACK      1      ERR_DD         0       1
SEQ_RESTART    0      ERR_CMA        0       0
SEQ_RESUME     1      ERR_DD         0       1
=============  =====  =============  ======  =========

Durations are counted in blocks. A clock counts a block when a block is
accepted on the input port and neither fast loss nor LOS is held. The dwell
count ``D`` is the number of such clocks since the state was entered, and
``D'`` is ``D`` plus one if the current clock counts a block. A duration of
``N`` ends in the clock in which ``D' >= N``, so a duration of 0 ends in the
first clock of the state. The failed-hunt count ``H`` is cleared on entry to
SEQ_IDLE, SEQ_RESTART and SEQ_TRACK. In SEQ_RESUME the boundary count ``B``
counts accepted boundary blocks (position 0), ``B'`` includes the current
clock, and ``B`` is cleared on entry to SEQ_RESUME and at the end of every
clock in which LOS is held. The pilot check ``P`` is
``pilot_status.lock and pilot_status.phase_ok and not pilot_status.wrong_data``.

The state is SEQ_IDLE in the first clock after a hard reset, and after a
soft reset from the second clock in which CTRL.SOFT_RESET reads 1 up to the
first clock in which it reads 0. Every transition is taken at the end of a
clock. The rules are applied in the order of the following table, and the
first that matches decides. ``first`` stands for SEQ_CMA when ACQ_CMA.CMA is
not zero and for SEQ_CMA_QAM otherwise, so a CMA duration of 0 skips the
state.

=====  =============================  =============  ==============================================
Rule   From                           To             Condition
=====  =============================  =============  ==============================================
1      any                            SEQ_IDLE       SOFT_RESET reads 1
2      any                            (no change)    LOS held
3      SEQ_SEARCH, SEQ_SETTLE,        SEQ_SEARCH     the gradient engine applies a re-initialization
       SEQ_HUNT, SEQ_TRACK,                          in the clock
       SEQ_RESUME
4      SEQ_IDLE                       SEQ_INIT       INIT_STAGED set
5      SEQ_IDLE                       ``first``      INIT_STAGED clear
6      SEQ_INIT, SEQ_RESTART          ``first``      a load is applied in the clock, or none is pending
7      SEQ_CMA                        SEQ_CMA_QAM    ``D' >= ACQ_CMA.CMA``
8      SEQ_CMA_QAM                    SEQ_DPC        ``D' >= ACQ_CMA.QAM``
9      SEQ_DPC                        SEQ_SEARCH     ``D' >= ACQ_DPC.DPC``
10     SEQ_SEARCH                     SEQ_SETTLE     the false-lock unit signals a completed search
11     SEQ_SETTLE                     SEQ_HUNT       ``D' >= ACQ_DPC.SETTLE``
12     SEQ_HUNT                       SEQ_TRACK      ``P``
13     SEQ_HUNT                       SEQ_RESTART    a skew restart (section 14.5)
14     SEQ_HUNT                       SEQ_SEARCH     ``D' >= ACQ_HUNT.HUNT`` and ``H + 1 <= RETRIES``
15     SEQ_HUNT                       SEQ_RESTART    ``D' >= ACQ_HUNT.HUNT`` and ``H + 1 > RETRIES``
16     SEQ_TRACK                      SEQ_RESUME     LOS was held in the previous clock
17     SEQ_TRACK                      SEQ_DPC        an UNLOCK or WRONG event of the pilot unit
18     SEQ_RESUME                     SEQ_TRACK      a boundary block, ``B' >= 2`` and ``P``
19     SEQ_RESUME                     SEQ_RESTART    a boundary block and ``B' > CONFIRM``
=====  =============================  =============  ==============================================

Rules 14 and 15 add one to ``H``. A state whose rules do not match is kept.
In SEQ_HUNT the control unit also aligns outputs whose pilots lie whole
symbols apart with a shift operation, which leaves the state and its dwell
count unchanged (section 14.5).
Rule 3 in SEQ_SEARCH keeps the state, so it is no SEQ event, and restarts
the search.

The move to SEQ_INIT or SEQ_RESTART makes a load pending from the next
clock, exactly as a COEF_CMD.LOAD write does, and it merges with a load that
software has left pending. The load of SEQ_RESTART is the identity unless
INIT_STAGED is set, and the move makes the pending load an identity load
even if software left one pending. A COEF_CMD.LOAD write, in the same clock
or later, and the move to SEQ_INIT make it a load of the staging window. A
load pending in SEQ_INIT or SEQ_RESTART is still applied while LOS is held,
and rule 6 then moves on at the end of the first clock without LOS.

Loss of signal freezes the state with the taps, the AGC gain and the
frequency word. When it ends in SEQ_TRACK, the slice goes on from the frozen
values in SEQ_RESUME, which adapts as SEQ_TRACK does, and the pilots must
confirm lock at one of the boundaries 2 to ``CONFIRM + 1`` counted after the
loss, or acquisition restarts through SEQ_RESTART from the centre tap (or
the staged set with INIT_STAGED). A
loss that ends in any other state lets that state go on, with its dwell
count as it stood. The fast-loss flag alone does not freeze the state,
but it stops the dwell count, the adaptation, the AGC, the frequency loop
and the false-lock sums (``freeze`` is fast loss or LOS).

The false-lock start ``fls_start`` is high in clock ``c + 1`` when the
sequencer enters SEQ_SEARCH at the end of clock ``c``, when the gradient
engine applies a re-initialization in clock ``c`` while the state is
SEQ_SEARCH and LOS is not held, or when FLS_CMD is written with START in
clock ``c``. A re-initialization therefore always runs the false-lock search
again, either by rule 3 or by a restart of the running search.

8.2 Unit boundaries
-------------------

The signals between units are listed in the following table. Each
block-carrying signal travels with a valid bit.

=====================  ===============  ===============  ==================================================
Signal                 From             To               Contents
=====================  ===============  ===============  ==================================================
``in_tag``             control          ingress          formats, format lane and frame start of the block
                                                         on the port
``r_*``                ingress          butterfly,       R block, tag
                                        gradient
``x_*``                butterfly        carrier, blind   X block, tag with epoch and delay report
                                        error, gradient
``sel_slot``           gradient         blind error,     slot indices of the block at the butterfly output
                                        carrier
``e_*``                blind error      gradient         errors of the selected symbols, epoch
``coef``               gradient         butterfly        whole coefficient set, epoch, delay report, load
                                                         strobe
``op_applied``         gradient         pilot            high in every clock in which an operation is
                                                         applied
``coef_op``            control          gradient         pending load with staging set, re-initialization
                                                         with its centring shift, shift with its row
                                                         shifts, rotation with its angle
``z_*``                carrier          pilot            Z block, tag
``cfg``                control          all              active configuration
``cfg_commit``         control          ingress,         high in the first clock that holds a newly
                                        gradient         committed configuration
``fast_loss``          ingress          control          fast-loss flag
``los``                ingress          control          loss-of-signal flag
``err_mode``           control          blind error,     error that drives the update (``err_mode_e``)
                                        gradient
``dpc_en``             control          blind error,     DPC row term enabled
                                        gradient
``dpc_*``              blind error      gradient         phase difference of the block, epoch
``pair``               blind error      false-lock       phase difference and ring classes of one selected
                                                         pair (``pair_t``), format, epoch
``acc_epoch``          gradient         false-lock       epoch of the accumulators
``fls_*``              control          false-lock       start; busy, done, best offset
``rot_req``            false-lock       control          rotation request with its angle
``short_*``            carrier          DD error         short estimate and tentative decisions
``dd_*``               DD error         gradient         MDDA errors of the selected symbols, epoch
``phase``              carrier          frequency        unwrapped carrier phase of the block
                                        estimator
``freq_word``          frequency        ingress,         oscillator frequency word in use, saturation
                       estimator        control
``zp_*``               pilot            demapper         corrected Z block, tag, pilot flags
``pilot_status``       pilot            control          lock, swap, quadrants, position, frame number,
                                                         skew with its epoch (``pilot_status_t``)
``pilot_events``       pilot            control          one-clock events (``pilot_events_t``)
``frame_align``        pilot            control          received frame of a block against the counter
                                                         (``frame_align_t``)
``reinit_req``         control          gradient         re-initialization from the singularity check or
                                                         the pilot unit's duplicate report
``freeze``             control          gradient,        fast loss or LOS, which holds the updates, the
                                        frequency        loop of the estimator and the W_f sums
                                        estimator,
                                        false-lock
``freq_fine``          control          frequency        fine tracking from the carrier phase enabled
                                        estimator
=====================  ===============  ===============  ==================================================

8.3 Registers and commit
------------------------

The control unit has no pipeline of its own. Address decoding, read data
and ``pslverr_o`` are combinational in the APB access phase, and every
write, command and event acts at the end of its clock. ``pready_o`` follows
``rst_ni``. Each shadowed register has a shadow copy and an active copy, and
the active copies form ``cfg``, except that the LLR scale of ``cfg`` is
the automatic scale of the SNR monitor for the block in the pilot output
register (section 14.2) while MON.LLR_AUTO is set and SNR is valid. The
pending coefficient operations and their cancellation follow section 7.1 of
the interface document.

The frame counter holds the number and position of the next block. An
accepted block with position 0 is a boundary and carries the frame start
in ``in_tag``. A pending commit is due at a boundary when neither hold flag
(below) is set and either AT_FRAME is clear, or the frame number is not
stale and the boundary's frame number ``F`` and TARGET satisfy
``(F - TARGET) mod 2^16 < 2^15``. The comparison uses registered values and
the input valid only. A realignment from
``frame_align`` at clock ``c`` (interface document, section 6.1) sets the
counter and the lane register ``LANE`` held from ``c + 1``, ``LANE`` taking
``frame_align.lane``. Reset and soft reset clear ``LANE``. The stale flag is set at the end of a clock
with an UNLOCK or LOS_SET event while the counter is aligned, and cleared
at the end of a clock with a realignment, which also sets the aligned flag.

Two hold flags keep every commit, of either kind, from landing on a
boundary that the pilots have not confirmed. Both are registers of the
commit unit that reset and soft reset clear, and STATUS.FRAME_HOLD reads
their OR. They are given in the following table, where a rule in the set
column wins over one in the clear column in the same clock.

==========  ==============================================  ===============================================
Flag        Set at the end of a clock with                  Cleared at the end of a clock with
==========  ==============================================  ===============================================
lock hold   a LOCK event of the pilot unit                  a realignment (``frame_align`` valid)
loss hold   a LOS_SET event while ``pilot_status.lock``     ``pilot_status.lock`` clear, or the sequencer
            is set                                          entering SEQ_TRACK by rule 12 or rule 18 of
                                                            section 8.1, or a realignment while LOS is not
                                                            held and the sequencer is in none of SEQ_HUNT,
                                                            SEQ_TRACK and SEQ_RESUME
==========  ==============================================  ===============================================

A commit requested between frame lock and the first realignment after it
therefore waits, and it is due at the first boundary of the realigned
counter, with its format starting at the lane that the realignment reports.
After a loss of signal the held frame lock goes on giving boundaries, but
no commit is due at them until the pilots have judged a frame after the
loss and the sequencer has confirmed lock. The boundary block of the clock
in which the sequencer enters SEQ_TRACK is not yet used, so the commit is
due at the next boundary. A sequencer that is not working towards lock
(any state other than SEQ_HUNT, SEQ_TRACK and SEQ_RESUME) gives no such
confirmation, so there the first realignment after the loss ends the hold.
When the pilot unit drops frame lock, the pilots give no boundary, and the
hold ends, so that a commit can still bring the slice to a format that the
far end changed during the loss. The counter is then stale, and the commit
follows the stale rule above until the next frame lock. A loss of signal
without frame lock holds nothing. While a hold flag is set, a pending
commit stays pending and readable, a new request replaces it as usual, and
a cancel drops it. Neither flag changes with a request or a cancel.

The timing of the control actions is listed in the following table, where
clock ``c`` is the clock of the write, block or event.

=====================================  ===================================================
Action at clock ``c``                  Effect
=====================================  ===================================================
register write                         new value held from ``c + 1``
SOFT_RESET set                         ``clear`` high and no block accepted from ``c + 1``,
                                       frame counter and sequencer at reset from ``c + 2``
SOFT_RESET cleared                     ``clear`` low and blocks accepted from ``c + 1``
COMMIT request                         commit pending from ``c + 1``
boundary block with a commit due       ``in_tag`` carries the formats and lane of
                                       section 8.4, ``cfg`` holds the new values from
                                       ``c + 1`` and ``cfg_commit`` is high at ``c + 1``
COEF_CMD.LOAD                          load request high from ``c + 1``
load acknowledged by the gradient      load request low from ``c + 1``, unless a new load
                                       was requested at ``c``
COEF_CMD.SNAPSHOT                      snapshot window holds the active bank of ``c``
                                       from ``c + 1``
event                                  flag and counter updated at ``c + 1``, ``irq_o``
                                       follows at ``c + 1``
=====================================  ===================================================

8.4 Format of each symbol
-------------------------

The tag of every block (``blk_tag_t``) carries the format in three fields:
``format``, ``format_prev`` and ``format_lane``. Symbol ``k`` of the block,
of both polarizations, is in ``format_prev`` when ``k < format_lane`` and in
``format`` otherwise, which the function ``symbol_format`` of ``wsc_pkg``
gives. The control unit sets the fields of the block on the input port as
listed in the following table, where ``A`` is the active FORMAT and ``N``
the shadow FORMAT held in the clock.

====================================  ============  ===============  ================
Block                                 ``format``    ``format_prev``  ``format_lane``
====================================  ============  ===============  ================
boundary block with a commit due,     ``N``         ``A``            ``LANE``
``N != A`` and ``LANE != 0``
boundary block with a commit due,     ``N``         ``N``            0
``N == A`` or ``LANE == 0``
any other block                       ``A``         ``A``            0
====================================  ============  ===============  ================

A block therefore has ``format_prev == format`` whenever ``format_lane`` is
0. The fields travel unchanged with the block to the output port, and no
unit reads the active FORMAT of ``cfg`` for its data, except the false-lock
search, which compares it with the format of each pair. Each unit applies
the rule to the symbols it reads, as stated in its own section: the carrier
recovery to every symbol and to the selected symbols of its short estimate,
the blind and decision-directed error units to the selected symbols, the
false-lock search through the format of pair 0, the frequency estimator to
every symbol, the pilot unit to the window of its frame check, the demapper
to every symbol and the SNR monitor to the four symbols it reads. The pipeline depth of every unit is the same as with one
format per block.

Because the latency is fixed and blocks keep their order, the lane of the
received frame start at the output is also its lane at the input. Before
the first realignment a boundary of the free-running counter is a block
boundary, so ``LANE`` is 0.

8.5 Events and counters
-----------------------

The events of a clock are the input pulses RSAT, XSAT, ZSAT, ACC_SAT,
FAST_LOSS, LOS_SET, LOS_CLEAR, FREQ_SAT and FLS_DONE, the pilot events
SLIP, LOCK, UNLOCK and WRONG, the acknowledges of a load, a rotation and a
re-initialization, a cancellation (the cancel pulse of the gradient engine
or a request dropped because another operation is applied in the clock it
is raised), an applied commit, a commit that moves the active gains out
of their stable ranges (interface document, section 9), a change of the
sequencer state, and a singularity
(declared by the check of section 14.1 or reported as a duplicate by the
pilot unit). The
interrupt register takes the OR of the next flags and the next mask, so
``irq_o`` equals the OR of the masked flags as they read in the same clock.
A counter at 2^32 - 1 stays there until it is written.

9 Differential phase compensation
=================================

With DPC enabled, the blind error unit measures the phase of row 0 against
row 1 on the four selected symbol pairs of every block and gives one sum per
block, which the gradient engine turns into the DPC row term. Each pair
``i`` is ``X1 = X_0[k_i]`` and ``X2 = X_1[k_i]``, the two polarizations of
the same selected slot. Angles are binary angles with 4096 units per turn
(DPC_ANGLE_W = 12), so a value modulo a quarter turn is its low 10 bits.
The operator ``wrap(v) = ((v + 512) mod 1024) - 512`` maps an angle into
``[-512, 511]``, which is ``[-pi/4, pi/4)``.

9.1 Phase difference
--------------------

The angle of ``X1*conj(X2)`` is found by a vectoring CORDIC.

1. ``u = X1.re*X2.re + X1.im*X2.im`` and ``w = X1.im*X2.re - X1.re*X2.im``,
   exact.
2. Range: ``s`` is 0 when ``u`` and ``w`` both lie in ``[-2^15, 2^15)``,
   otherwise 4 when both lie in ``[-2^19, 2^19)``, otherwise 8.
   ``u' = floor(u / 2^s)`` and ``w' = floor(w / 2^s)``.
3. Quarter-turn start: if ``w' >= 0``, ``x_0 = w'``, ``y_0 = -u' - 1`` and
   ``z_0 = 16392``, otherwise ``x_0 = -w' - 1``, ``y_0 = u'`` and
   ``z_0 = 49160``.
4. Steps ``i = 0..7``: with ``d_i = (y_i >= 0)``,

   * ``x_(i+1) = x_i + (y_i >> i)`` if ``d_i``, else ``x_i - (y_i >> i)``,
   * ``y_(i+1) = y_i - (x_i >> i)`` if ``d_i``, else ``y_i + (x_i >> i)``,
   * ``z_(i+1) = (z_i + AT_i) mod 2^16`` if ``d_i``, else
     ``(z_i - AT_i) mod 2^16``,

   where ``>>`` is the arithmetic shift (floor).
5. ``z_9 = (z_8 + AT_8) mod 2^16`` if ``y_8 >= 0``, else
   ``(z_8 - AT_8) mod 2^16``. The phase difference is
   ``A = floor(z_9 / 16)``, a 12-bit binary angle.

``AT_i = round(2^16*atan(2^-i)/(2*pi))`` are 8192, 4836, 2555, 1297, 651,
326, 163, 81 and 41 for ``i = 0..8``. The offset of 8 in ``z_0`` rounds
``z_9`` to 12 bits. Every ``x_i`` and ``y_i`` lies in ``[-2^17, 2^17)``, so
the steps are exact in 18 bits. The step gain (about 1.647) does not enter
``A``. On circles of ``|X1*conj(X2)|`` from 3000 (about 0.18 of the unit
power 16384 of ``X``) up to full scale, the largest error of ``A`` against
``atan2(w, u)`` is 3.4 units, as measured by
``scripts/gen_dpc_tables.py --accuracy``. This is a measured figure, not a
bound, and the error grows for smaller products. For ``u = w = 0``, ``A``
is whatever the steps give.

9.2 Test phases
---------------

Each pair ``(h1, h2)`` of ring classes, ``h1`` of ``X1`` and ``h2`` of
``X2`` as found in section 5.2, has a set of test phases. It holds
``wrap(round(4096*(theta_1 - theta_2)/(2*pi)))`` for every angle
``theta_1`` of a first-quadrant constellation point of class ``h1`` and every
``theta_2`` of class ``h2``, each value once. The points are those with odd
levels ``a, b > 0`` and ``a^2 + b^2`` in the class, and
``theta = atan2(b, a)``. QPSK has the single set {0}. The sets of 16-QAM are
listed in the following table. They are the values 0, ±0.46 rad and
±0.64 rad of Electronic Polarization Control Algorithms for Coherent Optical
Transmission, section II.C.

==============================  ====================
Classes ``(h1, h2)``            Test phases
==============================  ====================
(0, 0), (0, 2), (2, 0), (2, 2)  0
(0, 1), (1, 0), (1, 2), (2, 1)  -302, 302
(1, 1)                          -419, 0, 419
==============================  ====================

The sets of 64-QAM are listed in the following table. Every set is symmetric
about zero and the set of ``(h2, h1)`` equals that of ``(h1, h2)``, so only
the positive phases of ``h1 <= h2`` are listed, and a set holds zero where
the column says so.

===========  ====  ====  =====================================================
Classes      n     Zero  Positive test phases
===========  ====  ====  =====================================================
(0, 0)       1     yes
(0, 1)       3     yes   302
(0, 2)       4     no    160, 383
(0, 3)       5     yes   248, 419
(0, 4)       2     no    108
(0, 5)       1     yes
(1, 1)       5     yes   302, 419
(1, 2)       12    no    81, 143, 160, 338, 383, 462
(1, 3)       13    yes   54, 117, 248, 302, 419, 474
(1, 4)       6     no    108, 195, 410
(1, 5)       3     yes   302
(2, 2)       9     yes   224, 257, 319, 481
(2, 3)       20    no    36, 88, 135, 160, 221, 260, 383, 393, 408, 445
(2, 4)       8     no    52, 267, 276, 491
(2, 5)       4     no    160, 383
(3, 3)       13    yes   171, 185, 248, 356, 419, 496
(3, 4)       10    no    108, 140, 312, 356, 497
(3, 5)       5     yes   248, 419
(4, 4)       3     yes   215
(4, 5)       2     no    108
(5, 5)       1     yes
===========  ====  ====  =====================================================

The tables are generated by ``scripts/gen_dpc_tables.py`` into
``rtl/adapt/wsc_dpc_tables_pkg.sv``, together with the CORDIC angles and the
moduli of section 5.2.

9.3 Selection, weight and sum
-----------------------------

For pair ``i`` with angle ``A_i`` and the test phases ``T_c`` of its classes,
``v_c = wrap(A_i - T_c)``. The difference ``dphi_i`` is the ``v_c`` of
smallest ``|v_c|``, and the positive one when two are equally small (two
distinct test phases can tie only as ``+D`` and ``-D``).

The weight is ``w_i = 64`` when DPC_WEIGHT is clear. When it is set,
``w_i = min(rnd(Phat_h1*Phat_h2, 22), 255)``, with the ring powers of the
two classes, so unity is 64 and a product above 3.98 is clamped, which only
the two outer classes of 64-QAM reach. The block's phase difference is

``dpc_phase = sum over i of floor(dphi_i * w_i / 64)``,

which lies in ``[-8160, 8144]`` and needs no saturation in its 14 bits
(DPC_SUM_W). Without the weight it is the plain sum of the four
``dphi_i``. A positive value means that row 0 leads row 1. It is a sum, so
the mean phase difference in radians is ``dpc_phase*2*pi/16384``.

9.4 Pair for the false-lock search
----------------------------------

Every block also exports selected pair 0 (slot ``k_0``) to the false-lock
search as ``pair_t``: the angle ``A_0``, which is ``arg X1 - arg X2`` modulo
a full turn and before any test phase, and the ring classes of ``X1``
(``ring[0]``) and ``X2`` (``ring[1]``). The format of slot ``k_0``
(section 8.4), in which the classes were found, and the block's epoch go
with it. The pair is exported in every error mode and whether DPC is enabled or
not.

9.5 Ports and timing
--------------------

The outputs of the DPC path of a block held in the butterfly output register
at clock 0 are listed in the following table. Every output is registered.

=================  ====================  =====  ==============================================
Port               Type                  Clock  Contents
=================  ====================  =====  ==============================================
``pair_valid_o``   logic                 8      the block was valid
``pair_o``         ``pair_t``            8      angle and classes of selected pair 0
``pair_format_o``  ``format_e``          8      format of slot ``k_0`` of the block
``pair_epoch_o``   ``[EPOCH_W-1:0]``     8      epoch of the block
``dpc_valid_o``    logic                 10     the block was valid and ``dpc_en`` was high
``dpc_phase_o``    signed ``[13:0]``     10     ``dpc_phase`` of the block
``dpc_epoch_o``    ``[EPOCH_W-1:0]``     10     epoch of the block
=================  ====================  =====  ==============================================

``dpc_en`` is taken at the block's butterfly output clock, like the error
mode. The contents of ``pair_o``, ``dpc_phase_o`` and the epochs have no
meaning while their valid is low. The internal registers of a block are
given in the following table, for information.

=====  ==============================================================
Clock  Register
=====  ==============================================================
1      ``X1`` and ``X2`` of every slot, and the slot of each pair
2      ``u`` and ``w`` of every slot, each in two parts, from the upper
       six bits and from the lower six bits of ``X2``, and the slot of each
       pair
3      ``x_0``, ``y_0`` and the start quadrant
4      state after CORDIC steps 0 and 1
5      state after steps 2 and 3, ring classes
6      state after steps 4 and 5, ring powers of the classes
7      ``A``, ``Phat_h1*Phat_h2``
8      ``dphi_i``, ``w_i``, exported pair
9      ``dphi_i*w_i``
10     ``dpc_phase``
=====  ==============================================================

Reset and soft reset clear every valid bit of the pipeline, so no pair and no
phase difference leaves the unit for a block that entered before them. The
soft reset acts in every clock in which ``clear`` is high, and a block held
in the butterfly output register in such a clock is dropped.

10 False-lock search
====================

The false-lock search looks for a differential phase offset that fits the
test phases better than the present one, as in Electronic Polarization
Control Algorithms for Coherent Optical Transmission, section II.C. It
takes the pair that the blind error unit exports for every block (section
9.4), evaluates all ``F = 8*sqrt(M)`` offsets of the format in parallel
(16, 32 and 64 for QPSK, 16-QAM and 64-QAM), sums the squared phase errors
of ``K`` pairs per offset and picks the offset with the smallest sum. When
that sum beats the sum of offset 0 by more than the margin, it requests a
rotation of the coefficients by the offset.

10.1 Offset sums
----------------

Offset ``f`` of a format with ``F`` offsets is ``phi_f = f*1024/F`` binary
angles, that is ``(f/F)*(pi/2)``. For a pair with angle ``A`` and the test
phases ``T_c`` of its classes in its own format (section 9.2),

``m_f = min over c of |wrap(A - T_c + phi_f)|``,

``q_f = m_f^2``, which is at most 262144. The offsets of all three formats
lie on the grid of 64 points spaced 16 binary angles apart, so the search
evaluates the grid once and offset ``f`` takes grid point ``f*64/F``. Each
counted pair adds to the sums

``W_f = min(W_f + q_f, 2^32 - 1)``, for every ``f < F``.

The sums saturate and never wrap. Each sum is held in two halves of 16
bits, and the carry out of the lower half reaches the upper half one clock
later. A flag is set by the first carry out of the upper half, and the sum
reads as ``2^32 - 1`` while it is set.

10.2 Search control
-------------------

The search is idle until ``fls_start_i`` is high, which the control unit
raises for the sequencer, for FLS_CMD.START and for a wrong-data report of
the pilot unit. A start in clock ``t`` sets, at the end of clock ``t``, every
``W_f`` and the pair count ``n`` to zero and latches the search epoch from
``acc_epoch_i``, the search format from the active FORMAT, ``K`` from
FLS.PAIRS and the margin from FLS.MARGIN, all as held in clock ``t``. A
start during a search starts it again in the same way. The search is busy
from clock ``t + 1`` on.

A pair is counted in the clock in which its squares are held, five clocks
after the pair is held at the output of the blind error unit, when all of
the following hold in that clock:

* the search is collecting (not idle and not picking),
* the pair was valid, its epoch equals the search epoch and its format
  equals the search format,
* ``n < K``,
* ``hold_i`` (fast loss or loss of signal) is low,
* no start and no restart happens in the clock.

A counted pair is added to the sums at the end of that clock and ``n``
advances by one.

The sums restart whenever ``acc_epoch_i``, the epoch of the gradient
engine's accumulators, differs from the search epoch in a clock in which the
search is collecting or picking. At the end of that clock the sums and
``n`` are cleared, the search epoch takes ``acc_epoch_i`` and a search that
was picking returns to collecting. Pairs of blocks filtered with the old
coefficients still arrive after a restart and are not counted, because
their epoch differs, so the sums never mix two coefficient sets.

The sums also restart at the first pair of a new format. In a clock in
which the search is collecting or picking, no start happens, and the pair
whose squares are held (clock ``p + 5``) is valid with a format other than
the search format, the search restarts as above, whatever the epoch of the
pair and ``hold_i``. At the end of that clock the search format also takes
the format of the pair, and with it ``F``, the offsets that enter the pick
and the angle of a rotation. The pair that restarts the search is not
counted, ``K`` and the margin keep the values latched at the start, and an
epoch restart in the same clock is the same restart. Pairs of the old
format still in flight after a start that latched a new FORMAT restart the
search in their own format, and the first pair of the new format restarts
it again, so the sums never mix two formats. A format commit therefore
never abandons a search, and the search completes ``K`` counted pairs
after the last restart.

10.3 Best offset and rotation
-----------------------------

In the first clock ``t`` in which the search is collecting with ``n = K``
and neither a start nor a restart happens, it starts picking, and the sums
no longer change once the last carries of their lower halves are added at
the end of that clock. The smallest sum is then found by a tree of six levels of
pairwise comparisons over the 64 sums, one level per clock, in which an offset ``f >= F`` enters as ``2^32 - 1``, and a pair
of sums keeps the lower offset unless the higher one is strictly smaller.
The best offset ``b`` is therefore the lowest offset with the smallest sum.
A rotation is requested when ``W_0 - W_b > MARGIN*1024``, so the margin
is in units of 1024 squared binary angles (about 2.4e-3 rad^2). With
``K = 0`` the search picks at once from sums of zero and ends with
``b = 0`` and no rotation.

The results are held from clock ``t + 8``: ``fls_done_o`` is high for that
one clock, ``fls_best_o`` holds ``b`` and ``fls_rotated_o`` whether a
rotation was requested, until the end of the next search. ``fls_busy_o`` is
low from clock ``t + 8``. A restart during the picking clocks abandons the
result. When a rotation is requested, ``rot_req_valid_o`` is high in clock
``t + 8`` with ``rot_req_angle_o = b*128/F`` and ``rot_req_epoch_o`` the
search epoch. The angle is in the rotation units of section 5.4, where row
0 is multiplied by ``e^(j*2*pi*a/1024)`` and row 1 by its conjugate, which
turns ``arg X1 - arg X2`` by ``phi_b``. The control unit holds the request
pending for the gradient engine and cancels it there if the epoch moves.

10.4 Ports and timing
---------------------

The ports of ``wsc_false_lock`` are listed in the following table.

=====================  =====  ========================  ==============================================
Port                   Dir    Type                      Contents
=====================  =====  ========================  ==============================================
``clk_i``, ``rst_ni``  in     logic                     clock, asynchronous reset
``clear_i``            in     logic                     soft reset
``cfg_i``              in     ``cfg_t``                 FORMAT, FLS.PAIRS, FLS.MARGIN
``acc_epoch_i``        in     ``[EPOCH_W-1:0]``         epoch of the accumulators
``hold_i``             in     logic                     fast loss or loss of signal
``pair_valid_i``       in     logic                     pair of a valid block (section 9.5)
``pair_i``             in     ``pair_t``                angle and ring classes
``pair_format_i``      in     ``format_e``              format of the pair's symbol
``pair_epoch_i``       in     ``[EPOCH_W-1:0]``         epoch of the block
``fls_start_i``        in     logic                     start a search
``fls_busy_o``         out    logic                     search collecting or picking
``fls_done_o``         out    logic                     one clock at the end of a search
``fls_best_o``         out    ``[FLS_OFFSET_W-1:0]``    best offset of the last search
``fls_rotated_o``      out    logic                     the last search requested a rotation
``rot_req_valid_o``    out    logic                     one-clock rotation request
``rot_req_angle_o``    out    ``[ROT_ANGLE_W-1:0]``     angle ``a`` of the rotation
``rot_req_epoch_o``    out    ``[EPOCH_W-1:0]``         epoch the request was computed on
=====================  =====  ========================  ==============================================

The pair held at the blind error output at clock ``p`` passes the following
registers. The pair count and the sums are those written at the end of
clock ``p + 5``.

=====  ==============================================================
Clock  Register
=====  ==============================================================
p + 1  pair, valid, format and epoch
p + 2  angle and test phases of the pair's classes
p + 3  ``wrap(A - T_c)`` for every test phase, the pair's format
p + 4  ``m_f`` at the grid point of every offset ``f`` of the pair's format
p + 5  ``q_f = m_f^2``
p + 6  ``W_f`` and ``n`` after the pair is counted
=====  ==============================================================

Reset and soft reset make the search idle, clear ``n``, the best offset,
the rotated flag and every valid bit, and drop a start in the same clock.
The sums are cleared by the next start. A search is not resumed after a soft reset. Because the input
registers are cleared as well, no pair that entered before a reset is
counted after it.

11 Decision-directed error
==========================

11.1 Error
----------

The decision-directed error unit gives the MDDA error of "Electronic
Polarization Control Algorithms for Coherent Optical Transmission", section
III.B (eq. 31 and 32), moved into the frame of the butterfly output. The
reference forms ``c - X*exp(-j*phi)`` behind the carrier recovery. Here the
error is that value multiplied by ``exp(j*phi)``, so the gradient engine can
correlate it with ``R`` exactly as it does the blind error:

``e_p = c_p*exp(j*phi_s) - X_p``.

The phase ``phi_s`` is the short estimate of section 6.4, and ``c_p`` is the
tentative decision of the same symbol at that test phase. Both come from the
carrier recovery, so the long estimate and its look-ahead stay out of the
adaptation loop.

For each of the four selected symbols ``X`` of polarization ``p`` of a valid
block (the slots ``k_i`` of section 5.1 that the block uses in the butterfly
output register), with the short estimate ``i_s`` of the block and the level
indices ``n_re`` and ``n_im`` of that symbol at test phase ``i_s``, the error is

* ``e.re = sat(cr - X.re, 12)``,
* ``e.im = sat(ci - X.im, 12)``,

with

* ``cr = DC_f[n_re][i_s] - DS_f[n_im][i_s]``,
* ``ci = DS_f[n_re][i_s] + DC_f[n_im][i_s]``.

The format ``f`` is that of the selected symbol's slot ``k_i`` (section
8.4), so the unit reads the rows of both formats of the tag at ``i_s`` and
picks one per selected symbol. The constant tables are

* ``DC_f[n][i] = round(128*(2n - m_f + 1)*cos(phi_i)/sqrt(E_f))``,
* ``DS_f[n][i] = round(128*(2n - m_f + 1)*sin(phi_i)/sqrt(E_f))``,

for ``n = 0..m_f-1`` and ``i = 0..31``, with ``phi_i = (i - 16)*pi/64`` as in
section 6.1, ``m_f`` equal to 2, 4 and 8 and ``E_f`` equal to 2, 10 and 42 for
QPSK, 16-QAM and 64-QAM. Level index ``n`` is the level ``2n - m_f + 1`` in
units of the format's half spacing, so index 0 is the most negative level, as
in section 6.4. The carrier recovery never gives an index of ``m_f`` or more.
The product ``c*exp(j*phi)`` is thus a table read and one addition, and the
unit has no multiplier.

11.2 Scaling
------------

The decisions have unit mean power at an amplitude of 128
(``2^X_UNIT_SHIFT``), which is the scale that the ring powers give ``X``
(unity 16384 for ``|X|^2``). The error is in units of one LSB of ``X``, which
is also the unit of the blind error, whose ``dP`` has unity 1024 (section
5.2). A symbol with a decision error ``d`` therefore gives an MDDA error of
magnitude ``|d|`` and a CMA-QAM error of about ``2*|X|^2*|d|``, so one gain
shift ``m`` gives steps of the same order in both modes.

11.3 Timing
-----------

The clocks of the unit are listed in the following table, counted from the
clock in which the block is held in the butterfly output register.

=====  ===================================================================
Clock  Register
=====  ===================================================================
0      ``X``, tag and epoch of the block, slots ``k_i`` (inputs)
1      selected symbols, format, epoch and valid
6      short estimate ``i_s`` and level indices at every test phase (inputs)
7      ``i_s`` and, for each group of four test phases, the level indices
       at the two lower bits of ``i_s``
8      ``cr`` and ``ci``
9      ``e``, epoch and valid in the output register (``dd_*``)
=====  ===================================================================

The group of ``i_s`` among the level indices and the table row of ``f``
and ``i_s`` are read in clock 7, ahead of ``cr`` and ``ci``.

``dd_valid`` at clock 9 is the block's valid at clock 0, and the short
estimate of the same block is valid at clock 6. The errors and the epoch have
no meaning in a clock without ``dd_valid``. Reset and soft reset clear the
valid bits of the pipeline, so a block that was in the unit when either
began gives no error. The unit has no other state.

The outputs are listed in the following table.

==============  =======================================  =======================================
Signal          Type                                     Meaning
==============  =======================================  =======================================
``dd_valid``    logic                                    errors of a valid block are present
``dd_err``      err_t [NUM_POL-1:0][NUM_SELECTED-1:0]    ``e`` per polarization and slot ``i``
``dd_epoch``    logic [EPOCH_W-1:0]                      coefficient epoch of the block
==============  =======================================  =======================================

12 Frequency estimator
======================

The frequency estimator closes a first-order loop from the butterfly output
to the oscillator of the ingress. From reset it estimates the residual
frequency offset from the fourth power of differential products of ``X``
(coarse estimate), in parallel with the blind adaptation. Once the control
unit reports that the carrier recovery is locked (``fine`` high) the loop
takes the slope of the unwrapped carrier phase instead (fine estimate). The
frequency word ``FW`` is a 24-bit signed phase step per T/2 sample, with
2^24 per turn, and it is the word that the oscillator of section 3.1 uses.

12.1 Coarse estimate
--------------------

Every symbol ``X`` of both polarizations of a valid block is reduced to

``V = (sat(rnd(X.re, 2), 8), sat(rnd(X.im, 2), 8))``

with unit amplitude at 32, and its power is ``P = V.re^2 + V.im^2``. The
symbol qualifies when ``P`` falls in the interval of a ring whose points all
lie at odd multiples of pi/4, and it is then scaled by that ring's constant
``G``. The intervals and constants, for the format of the symbol (section
8.4), are
given in the following table. The interval bounds are ``round(1024*b)`` for
the midpoints ``b`` between neighbouring ring powers. ``G`` is
``round(64/sqrt(p))`` for the ring power ``p``, which scales the ring to unit
modulus, except for the inner 16-QAM ring, which is scaled to half modulus.

=======  ================  ======================  =====
Format   Ring (power)      Qualifies when          ``G``
=======  ================  ======================  =====
QPSK     1                 always                  64
16-QAM   0.2               ``P < 614``             72
16-QAM   1.8               ``P >= 1434``           48
64-QAM   98/42             ``P >= 2097``           42
=======  ================  ======================  =====

The inner rings carry two to three times the phase noise of the outer ring
at the SNR of BER 10^-3, and the fourth power multiplies it by four. In a
fixed-point simulation of the estimate at that SNR, which is not part of the
test suite, giving the inner 16-QAM ring unit modulus doubled the spread of
a window estimate, and the two inner 64-QAM rings (powers 2/42 and 18/42)
made it worse than the outer ring alone. The weights above are therefore
used. At half modulus an inner-inner pair reaches only about 0.5 of unity in
``u4``, so at high SNR it adds rounding rather than signal, and the coarse
word of noise-free 16-QAM wanders by a few MHz. The fine estimate takes over
from there.

The scaled symbol, with unit modulus at 64, is

``W = (sat(rnd(V.re*G, 5), 9), sat(rnd(V.im*G, 5), 9))``.

A symbol that does not qualify takes no ``G``, and its ``W`` is not used.

The pairs are the consecutive symbols ``k-1`` and ``k`` of one block and one
polarization, for ``k = 1..S-1``, which gives ``2(S-1)`` pairs per block. No
pair spans two blocks. For each pair the unit forms

1. ``u = W[k]*conj(W[k-1])``, ``u1 = (sat(rnd(u.re, 5), 12), sat(rnd(u.im, 5), 12))``,
2. ``u2 = (sat(rnd(u1.re^2 - u1.im^2, 7), 12), sat(rnd(2*u1.re*u1.im, 7), 12))``,
3. ``u4 = (sat(rnd(u2.re^2 - u2.im^2, 7), 12), sat(rnd(2*u2.re*u2.im, 7), 12))``,

each with unit modulus at 128. The term of the pair is ``u4`` when both of its
symbols qualify and zero otherwise. The block sum ``B`` adds the terms of
all pairs of both polarizations exactly. The fourth power removes the
quadrant of every QPSK-like point, so the angle of ``u4`` is four times the
phase advance per symbol. For 16-QAM and 64-QAM only rings whose points lie
on the diagonals take part, because the other rings would add self-noise
that the fourth power does not remove.

12.2 Windows and angle
----------------------

A coarse window adds ``B`` of ``2^WINDOW`` valid blocks exactly, in a signed
sum ``C`` of 32 bits that cannot overflow. The window is complete in the
clock in which its count reaches ``2^WINDOW``, with WINDOW as held in that
clock, and the next window starts empty in the following clock. The result
register then holds ``C`` from the next clock, called clock ``E`` of the
window.

The angle engine accepts the result of clock ``E`` when at least one
component of ``C`` is not zero and it accepted no result in clocks ``E-14``
to ``E-1``. Otherwise the result is dropped. With WINDOW of 4 or more no
result is dropped. An accepted result is converted as follows.

1. Normalization: ``k`` is the smallest integer, from -15 up, for which both
   ``floor(C.re/2^k)`` and ``floor(C.im/2^k)`` lie in ``[-2^15, 2^15-1]``,
   and ``(x0, y0)`` are those two values. A negative ``k`` is an exact left
   shift.
2. Half turn: when ``x0 < 0`` the vector is ``(x, y) = (-x0, -y0)`` with
   ``z = 2^15``, and otherwise ``(x, y) = (x0, y0)`` with ``z = 0``.
3. Fourteen CORDIC iterations ``i = 0..13``, each from the ``x``, ``y`` and ``z``
   of the previous one. When ``y >= 0``: ``x' = x + floor(y/2^i)``,
   ``y' = y - floor(x/2^i)`` and ``z' = z + AT[i]``. Otherwise:
   ``x' = x - floor(y/2^i)``, ``y' = y + floor(x/2^i)`` and ``z' = z - AT[i]``.
   ``z`` is kept modulo 2^16.
4. The angle ``A`` is the final ``z`` read as a signed 16-bit value, in units
   of 2^-16 turn.

The table is ``AT[i] = round(2^16*atan(2^-i)/(2*pi))``, which gives 8192,
4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3 and 1. ``x`` and ``y``
stay within 18 signed bits. The coarse step is

``STEP_C = rnd(A*2^5, ACQ_SHIFT)``,

because ``A`` is four phase advances per symbol and ``FW`` counts 2^24 per
turn per half symbol, so ``A*2^5`` is the residual offset in units of ``FW``.

12.3 Fine estimate
------------------

The fine path takes the carrier phase ``Phi`` (section 6.3, 7 bits in units
of pi/64) of every valid block in the carrier output register. It keeps the
previous phase and a flag that says whether it holds one. For a valid block,
when the flag is set, the phase advance is
``d = ((Phi - Phi_prev + 64) mod 128) - 64``, which lies in ``[-64, 63]``, and
``d`` is added to the fine window sum ``D`` and counted. When the flag is
clear the block only sets the previous phase and is not counted. Every valid
block sets the previous phase and the flag.

A fine window is complete in the clock in which its count reaches
``2^WINDOW``. The result register holds ``D`` and that WINDOW value from the
next clock, clock ``F``, and the next window starts empty. The fine step is

``STEP_F = rnd(D*2^(16 - log2(S)), WINDOW + TRACK_SHIFT)``,

with TRACK_SHIFT as held at clock ``F``. ``D`` is the carrier phase advance
over ``2^WINDOW*S`` symbols, so ``D*2^16/(S*2^WINDOW)`` is the residual offset
in units of ``FW``. A quadrant slip of the carrier recovery adds 32 to ``D``
once, and the small tracking gain keeps its effect on ``FW`` small.

12.4 Loop and frequency word
----------------------------

The loop register ``FW`` is the word in use. It goes to the ingress and to the
FREQ_EST register. In a clock ``t`` the next value of ``FW`` is chosen in the
following order.

1. Reset or soft reset: ``FW = 0``.
2. FREQ.AUTO clear: ``FW`` takes FREQ_WORD as held at clock ``t``, unchanged
   and without limit, and SAT clears. Turning AUTO on therefore starts the
   loop from the manual word.
3. A step is applied when it is held at clock ``t`` from the path that
   ``fine`` selects at clock ``t`` (coarse when low, fine when high) and
   ``hold`` is low at clock ``t``. Then
   ``FW = min(max(FW + STEP, -LIMIT), LIMIT)`` with ``LIMIT = 174763``,
   which is ``round(2^23*200 MHz/9.6 GBd)``. SAT is set when ``FW + STEP``
   lies outside ``[-LIMIT, LIMIT]`` and cleared otherwise.
4. Otherwise ``FW`` and SAT keep their values.

The new ``FW`` is held from clock ``t+1``, so blocks that enter the ingress
from clock ``t`` on use it. A step of the other path, or one held while
``hold`` is high, is dropped. The word never wraps. A rise of SAT is a
FREQ_SAT event, signalled in the first clock that holds SAT set.

12.5 Hold, commit and resets
----------------------------

In a clock in which ``hold`` is high, a commit lands (``cfg_commit`` high),
or soft reset is active, both paths restart: the coarse and fine window
counts and sums return to zero and the fine path forgets its previous phase.
A block in that clock is neither added nor kept as the previous phase. A
hold does not stop the angle engine, but a step that reaches the loop while
``hold`` is high is dropped, so ``FW`` stays at its value from before the
hold. The control unit drives ``hold`` from fast loss and LOS.

Reset and soft reset also empty the pipelines and the angle engine, so no
step from before either reaches the loop, and they clear SAT. The estimator
runs from the first valid block after either.

12.6 Timing
-----------

The following table gives the clocks of the coarse path, counted from the
clock in which a block is held in the butterfly output register.

=============  ===================================================
Clock          Register
=============  ===================================================
0              ``X`` and tag (inputs)
1              ``V``
3              ``P``
4              qualification and ``G``
6              ``W``
9              ``u1``
12             ``u2``
15             pair terms
18             block sum ``B``, added to the window in this clock
``E``          window result ``C`` (clock 19 of the last block)
``E + 1``      normalization shift ``k``
``E + 2``      ``x``, ``y``, ``z`` after the half turn
``E + 3 + i``  ``x``, ``y``, ``z`` after iteration ``i``
``E + 17``     ``STEP_C``, with ACQ_SHIFT as held at clock ``E + 16``
``E + 18``     ``FW`` and SAT after the step
=============  ===================================================

The restart rules of section 12.5 apply in the clock in which ``B`` is added
(clock 18). The fine path adds the block in the clock in which it is held in
the carrier output register, holds its result at clock ``F`` (the next
clock), ``STEP_F`` at ``F + 1`` and ``FW`` after the step at ``F + 2``. With
blocks back to back a coarse step is applied at most every ``2^WINDOW``
clocks, and the angle engine is idle again before the next window ends.

12.7 Pull-in
------------

Each applied coarse step removes the fraction ``2^-ACQ_SHIFT`` of the offset
measured over one window. A block that enters the ingress at clock ``c`` is
added to a window in clock ``c + 33``, and its step reaches ``FW`` 19 clocks
after that, so the loop sees its own steps about three windows late at
WINDOW = 4. The loop is then stable for ACQ_SHIFT of 2 and more, and
unstable at 1 and 0.

The following pull-in times, in valid blocks back to back at S = 16 and
WINDOW = 4 from an offset of 200 MHz, were computed from the loop equation
with noise-free estimates. They were not measured in simulation.

=========  ===================  ====================  =========
ACQ_SHIFT  Within 20 MHz        Within 2 MHz          Overshoot
=========  ===================  ====================  =========
2          335 (5,360 symbols)  623 (9,968 symbols)   34 %
3          207 (3,312 symbols)  271 (4,336 symbols)   0.4 %
4          511 (8,176 symbols)  959 (15,344 symbols)  none
=========  ===================  ====================  =========

Noise adds jitter of about ``sqrt(g/(2-g))`` of one window's error, with
``g = 2^-ACQ_SHIFT``. In a fixed-point noise simulation of 16-QAM at the SNR
of BER 10^-3, which is not part of the test suite, the residual offset
settled with a spread of about 2.5e-3, 1.1e-3 and 7.9e-4 (in units of
``delta f*T``) at ACQ_SHIFT 2, 3 and 4 with WINDOW = 4. The reset value of
ACQ_SHIFT follows from these figures. The fine estimate then removes the rest. The
acquisition runs measure the whole chain.

In 64-QAM only one pair in 256 qualifies, about two in a window of 16
blocks at S = 16, so a coarse step rests on one or two pairs. While the
outputs are still mixed its angle is close to random, and the word wanders
by a large fraction of its range until the outputs separate. The fine
estimate brings the word back once the carrier recovery is locked.

13 Pilot unit
=============

The pilot unit sits between the carrier output register and the demapper.
It finds the pilot frame, exchanges the two outputs when they carry each
other's pilot sequence, corrects the quadrant of each polarization, marks
pilot symbols and checks over every frame that the data is not wrong. It
adds ``PILOT_LAT = 1`` clock to the data path in every state.

13.1 Pilot scheme and clocks
----------------------------

Every polarization carries one pilot in 32 symbols and 64 pilots in a frame
of 2048 symbols. Pilot ``j`` of a frame is frame symbol ``32j`` and is the
corner point of the active format in quadrant ``PQ_p[j]``. The quadrant of a
point is 0 for (+,+), 1 for (-,+), 2 for (-,-) and 3 for (+,-), so adding 1
is a rotation by ``pi/2``. ``PQ_p[j]`` is the pair of bits that a PRBS9
(``x^9 + x^5 + 1``) gives at step ``j``, from the start state 0x1FF for X and
0x0B5 for Y, the first bit of the pair being the high bit. Pilots 0 to 7
carry ``PQ_p[j]``. Pilots 8 to 15 carry the 16-bit frame number
differentially: pilot ``8 + i`` of polarization ``p`` has the quadrant of
the pilot before plus 2 when bit ``2i + p`` of the number is 1. Pilots 16 to
63 carry ``PQ_p[j]``. Pilots 0 to 7 and 16 to 63 are the known pilots.

The sync word ``SW_p`` of a polarization is its eight differential
quadrants ``(PQ_p[i] - PQ_p[i-1]) mod 4`` for ``i = 0..7``, with
``PQ_p[-1] = PQ_p[63]``, the one for ``i`` in bits ``2i+1:2i``. The words
are 0xC790 for X and 0x3020 for Y. No other window of eight consecutive
pilots matches a sync word in both polarizations at the same pilot for any
frame number. In Y alone, the window that ends at pilot 17 matches ``SW_Y``
for 512 frame numbers.

The quadrant of a received symbol is taken from the sign bits of ``Z``: a
component of zero counts as positive. ``rot(z, n)`` is ``z * j^n`` and is
formed by exchange and negation: ``rot(z, 1) = (-z.im, z.re)``,
``rot(z, 2) = (-z.re, -z.im)``, ``rot(z, 3) = (z.im, -z.re)``.

Clock ``t`` below is the clock in which a block is held in the carrier
output register. The unit works on that block in steps, each in its own
clock, and the following table lists them.

=====  ========  ===================================================================
Step   Clock     Work on the block
=====  ========  ===================================================================
P      ``t``     histories of the hunt, lane exchange, quadrant resolution, cycle
                 slip, correction, pilot flags, frame start, frame number, frame
                 alignment; result held in the pilot output register at ``t+1``
H2     ``t+1``   sync-word match of the candidates updated in P
H3     ``t+2``   tracker, frame lock, loss of lock, swap, duplicate; hunt state
                 held from ``t+3``
J1     ``t+1``   pilot phase terms
J2     ``t+2``   window sums and error count
J3     ``t+3``   products of the frame check
J4     ``t+4``   cross and dot terms
J5     ``t+5``   threshold products
J6     ``t+6``   frame check; status held from ``t+7``
=====  ========  ===================================================================

Step P in clock ``t`` uses the lock, alignment ``P7`` and swap held by the
hunt in clock ``t - 1``, so a decision of H3 in clock ``t + 2`` is first
used by the block of clock ``t + 4``. Every step works on valid blocks only,
and a clock without a valid block moves no state except where stated.

13.2 Hunt
---------

The received symbol index ``r`` counts the symbols of valid blocks that
pass step P since reset or soft reset, modulo 2048 (11 bits). A block whose
first symbol has index ``r`` holds the symbols ``r .. r + S - 1``, and
symbol ``k`` of the block is a candidate of position ``c = (r + k) mod 32``.
The block updates the candidates with ``c[4:log2 S] = r[4:log2 S]``.

For every position ``c`` and raw input lane ``l`` (the carrier output
polarization before any exchange) the hunt keeps the quadrants of the last
nine candidates, ``h[0]`` the oldest and ``h[8]`` the newest. In step P each
updated candidate shifts in the quadrant of symbol ``k = c mod S`` of lane
``l``. In H2 its word ``W = sum over i = 0..7 of ((h[i+1] - h[i]) mod 4) <<
2i`` is compared with both sync words. A lane hit ``m_w[l][c]`` is
``W == SW_w`` for word ``w`` of X or Y. Histories reset to zero.

Raw lane ``l`` is the output of butterfly row ``l`` in every state, because
the lane exchange of section 13.3 follows the hunt, so the shift of row
``l`` applies to lane ``l`` whatever the swap. Every position, index and
history of the hunt belongs to a raw lane. In step P a valid block whose
delay report (section 5.4) has ``op`` set moves the histories before it
shifts in its own quadrants:

* with ``unknown`` set, every history of both lanes becomes zero;
* otherwise, for each lane ``l`` whose shift ``k = shift_l`` is not zero,
  the history of position ``c`` moves to position ``(c + k) mod 32``, and
  when ``k > 0`` the histories that arrive at the ``k`` positions ``(r + i)
  mod 32``, ``i = 0 .. k-1``, then drop their newest entry (``h[i] =
  h[i-1]`` for ``i = 8..1`` and ``h[0] = 0``), with ``r`` the received symbol
  index of the block.

A delay of ``k > 0`` symbols delivers the last ``k`` symbols before the
block a second time, at exactly those positions, so the dropped entry is
shifted in again and each history stays one candidate per pilot period. A
shift by ``k < 0`` never delivers the ``-k`` symbols that follow the
previous block. A pilot among them is lost, and so is the match of a sync
word that holds it, in that frame only. Every other sync word that
straddles the shift is matched as if no shift had been made.

In H3 a candidate that the block updated has a pair hit when lane 0 matches
``SW_X`` and lane 1 matches ``SW_Y`` (kind normal) or lane 0 matches
``SW_Y`` and lane 1 matches ``SW_X`` (kind swapped). A pair hit marks the
candidate as pilot 7 of a frame. Both outputs must therefore carry their
pilots in the same symbol for frame lock. Outputs whose pilots lie whole
symbols apart are found by the lane trackers below and aligned by a shift
operation. The alignment ``P7`` is the received
symbol index of pilot 7 of the tracked frame, ``{r[10:5], c}`` for the hit
of a block with index ``r``. The block holds the expected sync of the
alignment when ``r[10:5] == P7[10:5]`` and it updates position
``P7[4:0]``. Below, ``m(x)`` is ``x`` for ``x >= 1`` and 1 for ``x = 0``.

The hunt state is the lock flag, ``P7``, the tracked kind, the swap flag,
the frame count ``n`` (3 bits, saturating at 7) and the bad count ``b``
(3 bits). Each valid block steps it once in H3, and the step depends on
the lock flag held before it.

Without lock:

1. If ``n > 0`` and the block holds the expected sync, ``n`` becomes
   ``min(n + 1, 7)`` when that candidate has a pair hit of the tracked
   kind, and 0 otherwise.
2. If ``n`` is then 0 and the block has any pair hit, the hit of the lowest
   position starts a new alignment: ``P7 = {r[10:5], c}``, the tracked kind
   is its kind and ``n = 1``.
3. If ``n >= m(LOCK)``, lock is gained: the lock flag is set, the swap flag
   takes the tracked kind (1 for swapped), ``b = 0`` and a ``lock`` event
   is raised.

With lock, a block that holds the expected sync is good when that candidate
has a pair hit of either kind. A good block sets ``b = 0`` and sets the swap
flag to the kind of that hit. A bad block sets ``b = b + 1``, and when ``b +
1 >= m(UNLOCK)`` lock is lost: the lock flag, the swap flag, ``n`` and ``b``
clear and an ``unlock`` event is raised. Pair hits at other candidates are
ignored while locked. ``LOCK``, ``UNLOCK`` and ``DUPLICATE`` are the PILOT
fields held in the clock of H3. Lane 0 cannot match both sync words, so a
candidate has at most one pair hit kind.

Duplicate detection runs in every state on raw lanes. Random data matches a
sync word in one lane about once in eight frames, so a lane match counts
only where it repeats. For each word ``w`` and lane ``l`` the hunt keeps the
index ``e_w[l]`` of its last match, ``{r[10:5], c}`` for the lowest
candidate ``c`` with ``m_w[l][c]`` in the last block that had one, a flag
that ``e_w[l]`` is set (clear at reset), and the age ``g_w[l]``, which
counts the valid blocks after the last block with a lane word hit and
saturates at ``NB = 2048/S``, its reset value. A block has a lane word hit
``u_w[l]`` when it has a match of ``w`` in lane ``l`` whose index equals
``e_w[l]`` as held before the block, so the same lane saw the same word at
the same received symbol index a whole number of frames before.

A block is a duplicate when, for X or for Y, ``u_w[0]`` and ``u_w[1]`` are
both set, or ``u_w[1]`` is set and ``g_w[0] < NB/2``, or ``u_w[0]`` is set
and ``g_w[1] < NB/2 - 1``, with the ages held before the block. Two outputs
that carry the same sync word at any offset therefore give one duplicate
block per frame. Each valid block then updates, for every word and lane,
``g_w[l] = 0`` where ``u_w[l]`` is set and ``g_w[l] = min(g_w[l] + 1, NB)``
elsewhere, and ``e_w[l]`` to the index of its match where it has one and the
held ``g_w[l]`` is ``NB``, so that a repeating hit keeps its index against
stray matches.

The duplicate count ``d`` (3 bits) and the age ``a`` (valid blocks after the
last duplicate block, saturating at ``NB + 2``, its reset value) step per
valid block. A duplicate block sets ``d = min(d + 1, 7)`` when ``a`` is ``NB
- 2``, ``NB - 1`` or ``NB``, so that the last duplicate block came one frame
earlier give or take a block, and ``d = 1`` otherwise. When ``d`` then
reaches ``m(DUPLICATE)`` the block raises a ``duplicate`` event and sets ``d
= 0``. A duplicate block sets ``a = 0``, and any other valid block sets ``a
= min(a + 1, NB + 2)``. A true duplicate repeats every ``NB`` blocks, while
a stray match of one lane does not chain.

Each raw lane ``l`` also has a lane tracker, which follows a sync word in
that lane alone: the index ``A[l]`` of its pilot 7, its word ``w[l]`` (0 for
X, 1 for Y), its frame count ``n[l]`` (3 bits, saturating at 7) and the seen
flag ``v[l]``, set once the tracker has seen its sync in the current epoch.
A block
holds the expected sync of lane ``l`` when ``r[10:5] == A[l][10:5]`` and it
updates position ``A[l][4:0]``. In H3 a valid block is worked in this
order.

1. Move. When the block's delay report has ``op`` set, ``v[0]`` and
   ``v[1]`` clear. With ``unknown`` set the hunt is cleared: the lock flag
   (with an ``unlock`` event when it was set), the swap flag, the tracked
   kind, ``P7``, ``n``, ``b``, every lane tracker, the lane indices ``e``
   with their flags, the ages ``g`` and ``a``, the duplicate count and the
   skew report return to their reset values. Otherwise, with ``k_l`` the
   shift of lane ``l`` read as a signed number:

   * each tracker with ``n[l] > 0`` takes ``A[l] = (A[l] + k_l) mod 2048``,
     and each set lane index takes ``e_w[l] = (e_w[l] + k_l) mod 2048``;
   * when the lock flag is set or ``n > 0``, ``P7 = (P7 + k_0) mod 2048``
     if ``k_0 == k_1``; otherwise the outputs no longer share a pilot
     symbol, and the lock flag (with an ``unlock`` event when it was set),
     the swap flag, ``n`` and ``b`` clear;
   * if the lock flag held before the block is clear, ``n[0]`` and ``n[1]``
     are both above 0, ``w[0] != w[1]``, ``A[0] == A[1]`` and either shift
     is not zero, the hunt state adopts the pair: ``P7 = A[0]``, the
     tracked kind is ``w[0]`` and ``n = min(n[0], n[1])``.

   After the move the block is worked as any other, and its duplicate
   detection uses the lane indices and ages as moved or cleared.
2. The hunt state steps as above, without lock by rules 1 to 3 and with
   lock by the good and bad blocks, unless the move of the block cleared a
   lock flag that was set. Such a block leaves the hunt state as the move
   left it, so one block never both loses and gains lock.
3. Lane trackers. For each lane, when ``n[l] > 0`` and the block holds the
   expected sync of the lane, ``n[l]`` becomes ``min(n[l] + 1, 7)`` and
   ``v[l]`` is set when ``m_w[l][A[l][4:0]]`` is set for ``w = w[l]``, and
   ``n[l]`` becomes 0 otherwise. If ``n[l]`` is then 0 and the lane has a
   match of either word, the match of the lowest position ``c`` starts a
   new track: ``A[l] = {r[10:5], c}``, ``w[l]`` is its word, ``n[l] = 1``
   and ``v[l]`` is set.
4. Skew report. With ``d = (A[1] - A[0]) mod 2048`` read as a signed
   11-bit number, SKEW_VALID is set when the lock flag is clear, ``v[0]``
   and ``v[1]`` are set, ``n[0]`` and ``n[1]`` are both at least
   ``m(LOCK)``, ``w[0] != w[1]``, ``d`` is
   not zero and ``-16 <= d <= 15``. SKEW is ``d`` while SKEW_VALID is set
   and 0 otherwise, and SKEW_EPOCH is the epoch of the block.

At the end of every clock in which the gradient engine applies an
operation, SKEW_VALID and SKEW clear, and SKEW_EPOCH keeps its value. This
takes precedence over the report of a block worked in H3 in that clock. A
report can thus be set only by blocks worked after the last operation, and
its epoch stays within the range of section 5.4 however long no block
passes.

Without lock no exchange is made, so lane ``l`` is output ``l`` and row
``l`` of the butterfly. SKEW is the number of symbols by which the pilots
of output 1 come later than those of output 0. The delay report of a
shift reaches the hunt with the first block filtered by the shifted set,
also when further operations followed it before any block passed, so the
histories, trackers and alignment follow the shift in that block and no
report from before the shift is repeated under the new epoch. The report
waits for both trackers to see their sync again under the new epoch, which
takes at most a frame, and a rotation between the shift and that block
changes none of it. A load or a re-initialization can move an output by
any number of symbols, so the hunt starts again from nothing.

13.3 Pilot step
---------------

Step P of clock ``t`` uses ``lock_p``, ``P7_p`` and ``swap_p``, the hunt's
lock, ``P7`` and swap held in clock ``t - 1``. That hunt state holds the
H3 steps of the blocks worked in P up to clock ``t - 4``, so it does not
yet hold the move of a delay change in a block worked in P in clocks
``t - 3`` to ``t``. A delay change is a delay report with ``op`` set and
either ``unknown`` set or a shift that is not zero. When a valid block
worked in P in clock ``t``, ``t - 1``, ``t - 2`` or ``t - 3`` carries a
delay change, ``lock_p`` and ``swap_p`` count as 0 in clock
``t``, and every rule below that reads them sees 0. The block is exchanged
first:
output polarization ``o`` takes raw lane ``o xor swap_p``. With lock, the
block holds a pilot when ``P7_p[4:log2 S] == r[4:log2 S]``, at symbol
``k = P7_p[log2 S - 1:0]`` of both polarizations, with pilot index
``j = (r[10:5] - P7_p[10:5] + 7) mod 64``. It holds the received frame
start when its pilot has ``j = 0``. ``q[o]`` is the quadrant of the pilot
symbol of output ``o`` after the exchange and before any correction.

The per-polarization state is the correction ``C[o]`` (2 bits), the
resolved flag ``R[o]``, the resolution run (value ``rv[o]``, length
``rl[o]``), and the common slip run (value ``sv``, length ``sl``). Lengths
are 3 bits and saturate at 7. ``SLIP`` is the PILOT field held in clock
``t``.

In every clock in which ``lock_p`` is low, ``C``, ``R``, ``rl``, ``sl``,
the number state of section 13.4 and ``NUMBER_VALID`` clear, and step P
passes the block unchanged, without pilot flags or pilot work. The swap
flag is only set with lock, so no exchange happens without it.

A valid block with lock first checks for a restart. It restarts when its
delay report has ``op`` set, or when ``lock_p`` or ``swap_p`` differs from
its value at the previous valid block (lock and swap count as 0 before the
first block). A restart clears
``R``, ``rl`` and ``sl``. When ``swap_p`` changed, it also exchanges
``C[0]`` and ``C[1]`` and clears the number state (``dec_ok``, ``D``,
``pq``, ``D_prev`` and ``prev_ok``, not ``FN`` or ``NUMBER_VALID``), so the
correction stays with the signal it was resolved on.

Then a known pilot ``j`` is worked, with the offset
``f[o] = (PQ_o[j] - q[o]) mod 4``, the correction that would put the pilot
in its own quadrant.

* Resolution, for each ``o`` with ``R[o] = 0``: when ``rl[o] > 0`` and
  ``f[o] == rv[o]``, ``rl[o]`` grows by one, otherwise ``rv[o] = f[o]`` and
  ``rl[o] = 1``. When ``rl[o]`` reaches ``m(SLIP)``, ``C[o] = f[o]``,
  ``R[o] = 1`` and ``rl[o] = 0``.
* Cycle slip, when ``R[0]`` and ``R[1]`` were both set before the pilot:
  with ``e[o] = (f[o] - C[o]) mod 4``, a pilot with ``e[0] == e[1] != 0``
  makes ``sl`` grow by one when ``sl > 0`` and ``e[0] == sv``, and otherwise
  sets ``sv = e[0]`` and ``sl = 1``. Any other pilot sets ``sl = 0``. When
  ``sl`` reaches ``m(SLIP)``, ``C[o] = f[o]`` for both polarizations,
  ``sl = 0`` and a ``slip`` event is raised.
* A pilot error is counted for each ``o`` with ``R[o]`` set before the
  pilot and ``f[o] != C[o]`` before the pilot.

Symbol ``i`` of output ``o`` leaves as ``rot(z, C_i[o])``, where ``C_i`` is
the correction before the pilot for ``i <= k`` and after it for ``i > k``,
so a resolution or a slip corrects from the symbol after the pilot. A
block without a pilot uses ``C`` for every symbol. The pilot flag of symbol
``k`` of both outputs is set for every pilot ``j`` of a locked block.

The frame start of the block in the pilot output register is the received
frame start when ``lock_p`` is set, and the frame start of the block's tag
otherwise. The tag's frame start is replaced by it, and the tag is
otherwise passed unchanged.

13.4 Frame number and alignment
-------------------------------

The number state is ``dec_ok``, the word ``D`` being decoded, the last pilot
quadrants ``pq[o]``, and the previous word ``D_prev`` with its flag
``prev_ok``. At pilot 7 of a locked block, ``pq[o] = q[o]``, ``D = 0`` and
``dec_ok = 1``. At pilot ``j = 8 + i``, while ``dec_ok`` is set, the step
``g[o] = (q[o] - pq[o]) mod 4`` clears ``dec_ok`` when either step is odd,
and otherwise sets bit ``2i + o`` of ``D`` to ``g[o] == 2``, and ``pq[o] =
q[o]``. At pilot 15 with ``dec_ok`` still set, ``FN`` becomes ``D`` and
``NUMBER_VALID`` is set, both only when ``prev_ok`` is set and ``D == D_prev
+ 1 mod 2^16``, and then ``D_prev = D`` and ``prev_ok = 1``. A decoded word
that fails the test leaves ``FN`` and ``NUMBER_VALID`` as they were. At
pilot 15 with ``dec_ok`` clear, ``prev_ok`` clears, and ``dec_ok`` clears
after pilot 15. Every block that holds a received frame start sets ``FN = FN
+ 1 mod 2^16`` before its pilot is worked, so ``FN`` is the number of the
received frame in which the last block started.

A block that holds a received frame start while ``NUMBER_VALID`` is set
(as held in clock ``t``) raises ``frame_align``, held for one clock at
``t + 1`` with the block, with
``pos_delta = (-frame_pos) mod NB`` and
``num_delta = (FN + 1 - frame_num - b) mod 2^16``, where ``b`` is 1 when
``frame_pos != 0`` and 0 otherwise, ``frame_pos`` and ``frame_num`` are the
tag's values of the block and ``FN`` is held in clock ``t``. The delta is a
two-digit number: added to the tag's number and position with a carry from
the position into the number, it gives position 0 and number ``FN + 1``.
``frame_align.lane`` is ``P7_p[log2 S - 1:0]``, the symbol of the received
frame start (pilot 0) in the block, from which the control unit starts a
committed format (section 8.4).

13.5 Frame check
----------------

Each known pilot of a locked block gives, per output ``o``, the pilot
rotated into the first quadrant, ``(x, y) = rot(z, (C[o] - PQ_o[j]) mod 4)``
with ``C[o]`` before the pilot, where ``z`` is the pilot symbol of output
``o`` after the exchange and before the correction, and the terms ``d = y -
x`` and ``s = x + y``. For a pilot of amplitude ``A`` at angle ``theta``
from its ideal point, ``d = sqrt(2)*A*sin(theta)`` and ``s =
sqrt(2)*A*cos(theta)``. The window of a received frame runs from its frame
start block up to the next one, and holds per output the sums ``DS[o]`` and
``AS[o]`` of ``d`` and ``s`` (19 bits) and the pilot error count ``E`` of
both outputs (7 bits, which hold the at most 112 errors of a window).

The window also holds its format ``F``, the format of its symbols (2 bits,
reset value 0). A window never mixes formats: it restarts at the first
symbol of a new format, and a restarted window is incomplete, so it is
never judged. With ``f(i)`` the format of symbol ``i`` of the block (section
8.4), in J2 a valid block is processed in this order.

1. A restart block, or a block processed without lock, marks the window
   incomplete and clears its sums and count.
2. A block without a received frame start marks the window incomplete when
   ``f(0) != F`` or ``f(S-1) != F``.
3. A frame start block with its pilot at symbol ``k`` evaluates the window
   when it is complete and, for ``k > 0``, ``f(0)`` and ``f(k-1)`` both
   equal ``F``. It then starts a new window with zero sums and ``F =
   f(k)``, and marks it complete only when ``R[0]`` and ``R[1]`` were both
   set before the block's pilot, after any restart of the block, and
   ``f(S-1) == f(k)``. A frame start block that restarts therefore starts an
   incomplete window.
4. The block's own pilot, if any, is added. The frame start block's pilot
   is pilot 0 of the new window.
5. ``F`` takes ``f(S-1)``.

A block holds at most two formats, ``f(0)`` below its format lane and
``f(S-1)`` from it on, so these compares see every symbol. In normal
operation a commit starts the new format at the received frame start, and
the window that ends there is judged in the old format. The sums of an
incomplete window are never read, so rules 2 and 3 clear nothing.

The check judges the differential phase between the two outputs. A DPC
false lock turns one output against the other, and the common carrier
recovery then splits the angle between them, so each output alone sees only
half of it while the difference sees all of it. The difference is also free
of the common phase error of the carrier recovery. With the sums as vectors
``(AS[o], DS[o])`` at the mean angles ``theta[o]``, the cross term ``V =
DS[0]*AS[1] - DS[1]*AS[0]`` is proportional to ``sin(theta[0] -
theta[1])`` and the dot term ``U = AS[0]*AS[1] + DS[0]*DS[1]`` to
``cos(theta[0] - theta[1])``, with the same factor, so ``V / U`` is the
tangent of the differential mean phase. An evaluated window steps through
the following stages, all in signed arithmetic.

=====  ========  ===================================================================
Step   Clock     Work on the window
=====  ========  ===================================================================
J3     ``t+3``   operands ``ds[o] = DS[o] >>> 3`` and ``as[o] = AS[o] >>> 3``
                 (16 bits), and the four products ``ds[0]*as[1]``, ``ds[1]*as[0]``,
                 ``as[0]*as[1]`` and ``ds[0]*ds[1]`` (32 bits)
J4     ``t+4``   ``v = ds[0]*as[1] - ds[1]*as[0]``, its magnitude ``|v|``, and
                 ``u = as[0]*as[1] + ds[0]*ds[1]`` (33 bits); the limit factor
                 ``L = PHASE_THRESH`` for a window of 16-QAM or 64-QAM and
                 ``L = 2 * PHASE_THRESH`` for a window of QPSK, by the format
                 ``F`` of the evaluated window; ``err_bad = E > ERR_THRESH``
J5     ``t+5``   ``excess = |v| * 128`` and ``limit = L * u``
J6     ``t+6``   ``phase_bad = excess > limit``; window result held from ``t+7``
=====  ========  ===================================================================

A whole product does not fit in one clock, so each is held as two partial
products and added in the following step: the J3 products are split at the
low byte of their second operand and added in J4, and ``limit`` is split at
the low five bits of ``L`` and added in the compare of J6. The values are
exactly those of the table.

``ERR_THRESH`` and ``PHASE_THRESH`` are the values held in clock ``t + 4``. A sum is at most ``56 * 2 * 2047`` in magnitude, so the
shift by 3 keeps every product within 16 by 16 bits. At the nominal level
(``AS`` near 10,000 for a QPSK pilot) its error in the tangent is about
2^-9, a quarter of a step of the threshold. A negative ``u``, a difference
beyond 90 degrees, fails. ``PHASE_THRESH`` is in units of 2^-7 of the tangent of the
differential phase, and the window result is held from ``t + 7``:
``WRONG_DATA`` is ``err_bad or phase_bad``, ``PHASE_OK`` is ``not
phase_bad``, and a ``wrong`` event is raised when ``WRONG_DATA`` is set. A
restart block or a block processed without lock clears ``WRONG_DATA`` and
``PHASE_OK`` from ``t + 7`` on.

The default of 22 (9.75 degrees, 18.97 degrees in QPSK) lies between the
smallest differential phase at which a DPC false lock holds and the noise
of the check at the lowest operating SNR.

The false locks follow from the mean of the DPC pair phase (section 9.3)
against a static differential phase ``phi`` between the outputs. It is
computed by ``make dpc-false-lock`` with the double-precision model over
every pair of constellation points of the format, with Gaussian noise at
the butterfly output and without the DPC weight. A zero crossing at which
the mean rises with ``phi`` is a false lock that DPC holds, and the
crossing below it, at which the mean falls, is the edge of its basin. The
crossings of each format are given in the following table against the SNR
at the butterfly output.

==========  ==========  =============  =============
Format      SNR (dB)    Basin edge     False lock
                        (degrees)      (degrees)
==========  ==========  =============  =============
16-QAM      28.5        none           none
16-QAM      34.5        27.6           30.3
16-QAM      no noise    26.7           30.4
64-QAM      23.0        none           none
64-QAM      23.5        13.5           15.2
64-QAM      25.5        12.0           16.8
64-QAM      30.5        11.1           18.3
64-QAM      40.5        10.6           19.8
64-QAM      no noise    10.2           17.9
==========  ==========  =============  =============

In 64-QAM the two crossings appear together near 14.3 degrees as the SNR
rises through 23.3 dB, so the curves have no false lock below 14.3
degrees, and no basin reaches below 10.2 degrees. The 16-QAM false lock needs an output
SNR above about 30 dB. QPSK has a single test phase and no false lock.

In the model itself the misadjustment of the blind equalizer keeps the
output SNR near 23 dB at any channel SNR, close to the 64-QAM onset.
Starts staged 14 to 20 degrees from the true lock at a DPC gain of 2^-8
hold a false lock at 14.3 degrees for 3.6*10^5 symbols at 40 dB and at
13.5 degrees for 3*10^4 symbols at 35 dB, and return within 2*10^4
symbols at 30 dB and below. No 16-QAM start between 26 and 34 degrees
holds. The slice holds the 64-QAM false lock at 30 dB and a DPC gain of
2^-8 from a start of 15 degrees but not from 14 degrees in the layout
build, where it settles at 13.8 to 14.9 degrees, and from a start of 13
degrees in the product build, where it settles near 17.7 degrees
(``dpc_false_caught``). It has held it as low as 13.0 degrees in
``dpc_false_lock`` (layout build) and has carried it down to 11.2
degrees during a hunt. The default lies 3.25 degrees below 13.0
degrees, 1.45 degrees below 11.2 degrees and below every basin edge, so a
set anywhere in a false-lock basin fails the check.

A pilot is a corner point, with an SNR above Es/N0 by the ratio
``3*(sqrt(M) - 1)^2 / (M - 1)`` of the corner power to the mean power, and
its phase error has a standard deviation of ``1 / sqrt(2 * SNR)`` radians.
Each output's mean over the 56 known pilots divides it by ``sqrt(56)``,
and the difference of two independent means multiplies it by ``sqrt(2)``.
The following table gives this deviation at the Es/N0 of a BER of 1e-3,
the distance of the threshold from it, and the rate of false alarms from
the Gaussian tail at 4.69 million frames per second.

==========  ==========  ===========  ===========  ===========  ============  ================
Format      Es/N0 (dB)  Corner (dB)  Deviation    Threshold    Threshold     False alarms
                                     (degrees)    (degrees)    (deviations)  (per second)
==========  ==========  ===========  ===========  ===========  ============  ================
QPSK        9.80        0.00         2.48         18.97        7.7           9e-8
16-QAM      16.54       2.55         0.85         9.75         11.5          below 1e-20
64-QAM      22.55       3.68         0.37         9.75         26            below 1e-20
==========  ==========  ===========  ===========  ===========  ============  ================

With 2 dB of PDL, one output 2 dB worse, every distance from the noise
shrinks by about 12 percent, to 6.7 deviations in QPSK, where a false
alarm then comes about every four hours and returns a tracking slice to
SEQ_DPC. The QPSK threshold is doubled because a single threshold of 9.75
degrees would be only 3.9 deviations from the QPSK noise and raise wrong
data in about one frame in 10^4. QPSK has no DPC false lock short of a
quarter turn, which the quadrant resolution handles, so the higher
threshold costs nothing. A lower default would bring the QPSK threshold
under 7 deviations without PDL (20 gives 7.0).

The statistic was measured by ``phase_alarm`` (``+ALARM_SYMBOLS=262144``)
in the team simulator, at each format's Es/N0 of a BER of 1e-3 on a
random unitary matrix without PDL, over the windows given in the
following table. The test fails on a wrong-data report, on a mean more
than one derived deviation from zero and on a deviation above 1.25 times
the derived one, each bound widened by three standard errors of its
estimate over the windows counted. No run raised wrong
data, and every run stayed in SEQ_TRACK except the 64-QAM run of the
product build, in which the sequencer moved four times with no wrong-data
report. ``make phase-alarm``, which runs 10 million symbols per format on
the product build, has not been run on this revision.

==========  =======  =======  ===========  ===========  ===========  ============
Format      Build    Windows  Mean         Deviation    Derived      Threshold
                              (degrees)    (degrees)    (degrees)    (deviations)
==========  =======  =======  ===========  ===========  ===========  ============
QPSK        product  128      -0.05        3.00         2.48         6.3
QPSK        layout   128      0.14         2.75         2.48         6.9
16-QAM      product  128      0.05         1.04         0.85         9.4
16-QAM      layout   128      0.03         0.93         0.85         10.5
64-QAM      product  128      0.04         0.47         0.37         20.7
64-QAM      layout   128      0.01         0.44         0.37         22.4
==========  =======  =======  ===========  ===========  ===========  ============

The measured deviation lies 9 to 26 percent above the derived one in
every format and build. In QPSK the limit is only 6.3 measured deviations
from the noise on the product build, which gives a false alarm about
every 14 minutes in a slice tracking QPSK at that SNR. The limit factor
of 2 is fixed, and a QPSK limit of 7.5 measured deviations would need a
default of 27, which leaves the 16-QAM and 64-QAM limit 1.1 degrees under
the smallest held false lock. The default keeps the margin to the false lock, and the QPSK
false-alarm rate is listed as a known weakness.

A judged window therefore holds all 56 known pilots of both polarizations
of one received frame, all resolved, from one coefficient epoch and one
swap. After lock, the first judged window is the first frame that starts
with both polarizations resolved, and its result is held from clock
``t + 7`` of the frame start block that ends it.

13.6 Outputs
------------

The outputs and the clock at which each first holds the result of the
block held in the carrier output register at clock ``t`` are given in the
following table.

==========================================  =======  =============================================
Output                                      Clock    Contents
==========================================  =======  =============================================
``zp_valid``, ``zp_sym``                    ``t+1``  exchanged and corrected ``Z``, zero without
                                                     valid
``zp_tag``                                  ``t+1``  tag with the frame start of section 13.3
``zp_pilot``                                ``t+1``  pilot flag per output and symbol
``frame_align``                             ``t+1``  one clock with the lane, section 13.4
``slip`` event                              ``t+1``  one clock
``QUAD_X``, ``QUAD_Y``                      ``t+1``  ``C[0]``, ``C[1]``
``NUMBER_VALID``, ``FN``                    ``t+1``  section 13.4
``lock``, ``unlock``, ``duplicate``         ``t+3``  one clock each
``LOCK``, ``SWAP``, ``POSITION``            ``t+3``  hunt lock flag, swap flag, ``P7[4:0]``
``SKEW_VALID``, ``SKEW``, ``SKEW_EPOCH``    ``t+3``  skew report of section 13.2
``wrong`` event                             ``t+7``  one clock
``WRONG_DATA``, ``PHASE_OK``                ``t+7``  section 13.5
==========================================  =======  =============================================

``POSITION`` is the received symbol index of the pilots modulo 32, which is
also the symbol of the pilots within a 32-symbol period counted from the
first block after reset. The sequencer treats lock, swap and quadrant as
resolved when ``LOCK`` and ``PHASE_OK`` are set and ``WRONG_DATA`` is
clear, because ``PHASE_OK`` needs a judged window, which needs both
quadrants resolved under the current swap.

13.7 Reset, soft reset and epochs
---------------------------------

Reset and soft reset return every register of the unit to its reset
value: the valid bits of its steps, ``r``, the histories, the hunt state,
``P7``, the lane trackers, the skew report, the lane indices, the ages
``g`` and ``a`` (to ``NB`` and ``NB + 2``), the duplicate count, the
pilot-step state with the delay changes of its last three clocks, the
number state, ``FN``, the window with its sums and format, the status and
the events, all zero unless stated. While the soft reset is held, no block
enters step P, so the unit starts again from an empty hunt at the first
block after it.

The first block of a new coefficient epoch is the block whose delay report
has ``op`` set. The unit then restarts quadrant resolution, the slip run
and the window from that block, so no block filtered by the old
coefficients is judged, and it follows the delay report. A rotation moves
no output, so frame lock, ``P7``, the swap, ``C`` and the number state are
kept. A shift moves the histories, the lane trackers, the lane indices and
``P7`` with the outputs (section 13.2). A load or a re-initialization
drops frame lock and clears the hunt, which then runs again.

14 Singularity check and monitors
=================================

The singularity check and the monitors are sequential and share one
multiplier each. The tap monitor of section 14.3 also gives the in-band
delay of each row, which the skew alignment of section 14.5 uses. The
logarithm and the magnitude that several of these units share are held
once in the package ``wsc_mon_arith_pkg``, and their sums come from the
adders and carry-save sums of ``wsc_arith_pkg``. ``msb(x)`` is the index of the highest set bit of
``x > 0``. The logarithm used by the monitors, in units of 1/64 of an
octave, is

``L(x) = 64*n + lt[m]`` for ``x >= 1``, with ``n = msb(x)``,

where ``m`` is the six bits below the leading one (``floor(x * 2^6 / 2^n) - 64``,
with zeros below bit 0 when ``n < 6``) and ``lt[m] = round(64*log2(1 + m/64))``.
The truncated mantissa makes ``L`` read low by at most 1.1 units. A cut of a
set of signed integers at bit ``b`` is the arithmetic right shift (floor)
of each by ``k = max(0, msb(V) - b)``, where ``V`` is the bitwise OR of
their magnitudes, and ``k = 0`` when ``V`` is 0. After a cut every value
lies in ``[-2^(b+1), 2^(b+1) - 1]``.

14.1 Singularity check
----------------------

The check tests a 2x2 matrix ``m`` taken from the active bank: the sum over
the taps ``m_pq = sum over t of M_pq[t]`` when SING.TAP_SUM is set (the
default), or the centre tap ``m_pq = M_pq[(T-1)/2]`` when it is clear. The
tap sum is the response of the butterfly at zero frequency. It is the
default because rows that converge onto the same input polarization one
or two taps apart give a well-conditioned centre tap but a singular
response, and the double-precision model of the acquisition showed such
cases, which only the tap sum detects.

The check runs while ``adapt`` is high, neither fast loss nor LOS is held
and SOFT_RESET reads 0 (``sing_en``). In a clock ``c`` in which the engine
is idle, ``sing_en`` is high and the epoch of the active bank equals the
epoch of the accumulators, it copies ``m`` from the active bank held at
``c`` (the sum is formed in that clock, with TAP_SUM held at ``c``) and the
epoch ``e``. It decides in clock ``c + 24`` and is idle again from ``c + 25``. The
evaluation is dropped, and the engine is idle from the next clock, at the end
of any clock ``c + 1`` to ``c + 24`` in which ``sing_en`` is low or the
accumulator epoch differs from ``e``. Because the accumulator epoch moves at
the operation and the bank epoch only when the new set reaches the bank, no
check starts on a set that an operation has already replaced.

The arithmetic is exact integer arithmetic in the following steps.

1. ``W`` is the bitwise OR of ``|x|`` over the eight components of the four
   copied entries, and ``d = msb(W) - 10``, or 0 when ``W`` is 0. When
   ``d <= 0`` every component is multiplied by ``2^-d``. When ``d > 0`` every
   component ``x`` becomes ``sign(x)*floor(|x|/2^d)``. The result ``n`` has
   every component within 2047, and the centre tap always takes the first
   case.
2. ``det = n00*n11 - n01*n10`` (complex), ``P0 = |n00|^2 + |n01|^2`` and
   ``P1 = |n10|^2 + |n11|^2``.
3. ``dr = rnd(det, 8)`` per component, ``p0 = rnd(P0, 9)``, ``p1 = rnd(P1, 9)``.
4. ``D = dr.re^2 + dr.im^2``, ``q = rnd(p0*p1, 15)``.
5. The matrix is low when ``D <= FRACTION * q * 512``, with SING.FRACTION
   held in clock ``c + 24``.

Step 5 stands for ``256*|det|^2 <= FRACTION*P0*P1``, so the check compares
``|det|^2`` with FRACTION/256 of the product of the row powers. A unitary
matrix gives a ratio of one. All twenty products go through one 16-by-16
multiplier with a registered input and output, and no operand exceeds 16
bits, because the roundings of step 3 bring every value into range.

The low count ``K`` (reset 0) changes at the end of each clock as follows,
in this order:

* cleared when SOFT_RESET reads 1, ``sing_en`` is low, or the accumulator
  epoch differs from the one held in the previous clock;
* at a decision of a low matrix, ``K + 1`` is compared with SING.CHECKS held
  in that clock. If ``K + 1 >= CHECKS`` a singularity is declared and ``K`` is
  cleared, otherwise ``K`` becomes ``K + 1``, so CHECKS of 0 and 1 both
  declare at the first low check;
* at a decision of a matrix that is not low, ``K`` is cleared.

A declaration is a SINGULAR event and raises a re-initialization request in
the decision clock. The request is pending from the next clock, unless an
operation is applied in the decision clock, which cancels it (interface
document, section 7.1). The sequencer runs the false-lock search again once
the re-initialization is applied (section 8.1).

**Centre-tap invariant.** In tracking the centre-tap matrix ``m`` of the
active bank, ``m_pq = M_pq[(T-1)/2]``, must satisfy

``8*|det(m)|^2 > P0*P1``, with ``det(m) = m00*m11 - m01*m10`` and
``P_p = |m_p0|^2 + |m_p1|^2``,

in exact integer arithmetic on the 12-bit coefficients, in every clock in
which the sequencer is in SEQ_TRACK. The ratio ``|det|^2/(P0*P1)`` is the
squared sine of the angle between the two rows, so the bound keeps them
more than 20.7 degrees apart. A matrix with a zero row fails it.

The bound follows from the solutions that tracking can legitimately hold
and from the one that finding the wrong solution leaves. The in-band
inverse of a channel with a PDL ratio ``r`` has a ratio of at least
``4*r/(1 + r)^2``, which is 0.89 at 3 dB, and the MMSE solution at finite
SNR only raises it. A DGD between the transmitted polarizations leaves the
rows orthogonal. A DGD on other axes gives ``4*a^2*b^2/(a^2 + b^2)^2``,
where ``a`` and ``b`` are the centre-tap gains of the two principal states,
which stays above 1/8 while ``a/b`` is below 5.4. For one symbol of DGD this
holds while the common delay lies within half a tap of the centre tap
(0.19 at half a tap). The part of the centre-tap start outside the signal
band that has not decayed, a fraction ``x`` of the identity, added to a
swapped solution whose row phases sum to zero gives
``(1 - 2x)^2/(x^2 + (1 - x)^2)^2``. This is 0.04 at ``x = 0.45``, the
value that CMA leaves without leakage, and crosses 1/8 at ``x = 0.41``.
The bound is the default SING.FRACTION of 32/256 applied to the centre tap.

**Leakage.** ADAPT.LEAK resets to 13, so that the part of the start outside
the signal band, which receives no gradient, decays by 2^-13 per update.
Leakage acts per block, so this part decays four times faster per symbol
at ``S = 4`` than at ``S = 16``. The value was chosen with the
double-precision model, which carries the same leakage, by
``make leak-sweep``: the reset acquisition of 16-QAM at its BER 10^-3 SNR
on seeded unitary channels with up to 3 dB PDL and offsets across
+-200 MHz, 100 channels at ``S = 16`` and 40 at ``S = 4``, and 30 channels at
``S = 16`` under a rotation of 500 krad/s from symbol 50,000. The rest is the
power of the response at the symbol rate over that at the carrier, which is
1 at the start. Its results are given in the following table.

=========================================  =============  =============  =============
Figure                                     LEAK 0         LEAK 13        LEAK 14
=========================================  =============  =============  =============
tracking by 50,000 symbols, S = 16         99 of 100      98 of 100      99 of 100
rest at 29,600 / 50,000 symbols, S = 16    1.02 / 0.96    0.67 / 0.53    0.82 / 0.71
tracking, S = 4, T = 7                     39 of 40       39 of 40       40 of 40
rest at 29,600 / 50,000 symbols, S = 4     1.09 / 1.06    0.095 / 0.023  0.34 / 0.13
least centre-tap ratio under rotation      0.33           0.85           0.76
=========================================  =============  =============  =============

The rests are medians. A leakage of 2^-12 acquires only 90 channels of 100
at ``S = 16`` and 2^-11 only 11, where CMA-QAM falls to the inner-ring
state, so 13 is the strongest leakage that keeps the acquisition target.
At ``S = 16`` the part outside the band falls to about half its power by
50,000 symbols and not further, which moves the worst swapped case above
from ``x = 0.45`` to about 0.33 to 0.37, a ratio above 0.2. At ``S = 4`` it
falls below a tenth by symbol 29,080 (median). The double-precision
model's sweep of the required SNR gave 17.10 dB for 16-QAM and 10.44 dB for
QPSK at LEAK 13 against 17.08 dB and 10.44 dB without leakage, and a
tracking penalty at 500 krad/s of 0.11 dB against 0.16 dB.

The leakage of an update is ``2^-l`` of the accumulator in every format,
while the 64-QAM blind gain is half that of 16-QAM, so LEAK 13 weighs
twice as much against the 64-QAM blind gradient. ``make leak-sweep-qam64``
runs the acquisition of 64-QAM without offset in the double-precision model
at MU_CMA 9, 100 channels at ``S = 16`` and 40 at ``S = 4``. Its results are
given in the following table.

==========================================  =========  ========  =========  =========
Figure                                      LEAK 0     LEAK 13   LEAK 14    LEAK 15
==========================================  =========  ========  =========  =========
tracking by 50,000 symbols, S = 16          68 of 100  0 of 100  11 of 100  43 of 100
tracking, S = 4, T = 7                      31 of 40   4 of 40   21 of 40   27 of 40
least centre-tap ratio in tracking, S = 16  0.0023     none      0.96       0.97
least centre-tap ratio in tracking, S = 4   0.96       0.97      0.93       0.94
==========================================  =========  ========  =========  =========

The reset leakage therefore stops blind acquisition of 64-QAM in the model
at both sizes, and without leakage the least centre-tap ratio in tracking
at ``S = 16`` lies far below the bound of 1/8. No value of the
sweep serves 64-QAM, and no acquisition figure is specified for it. The
case is listed as a known weakness.

14.2 SNR monitor
----------------

The SNR monitor reads the blocks that enter the demapper, which are held in
the pilot output register, with their valid bit and tag. It uses symbols
``k = 0, S/4, S/2, 3S/4`` of each polarization. Each dimension ``y`` of a
symbol is decided against the levels of the demapper (section 7) in the
format of that symbol (section 8.4):
``n = min(N, 2*floor(|y|/(2A)) + 1)``, with ``A = A_f`` and ``N`` equal to 1,
3 and 7 for QPSK, 16-QAM and 64-QAM, and ``l = n*A`` for ``y >= 0`` and
``-n*A`` otherwise. The error power of a block of polarization ``p`` is the
sum of ``(y - l)^2`` and the decision power the sum of ``l^2``, over both
dimensions of the four symbols.

The monitor adds the powers of every valid block into the sums ``E_p`` and
``P_p`` (40 bits, never saturating) and counts the blocks. A block held in
the input register at clock ``c`` is added at the end of clock ``c + 3``.
When the count with that block reaches ``2^SNR_WINDOW`` (SNR_WINDOW held at
``c + 3``), the window ends: its sums go to the result stage, and the sums
and count restart from zero. The result of that window is written to SNR at
the end of clock ``c + 7``, and VALID is set.

A window never mixes two formats. The symbols of a block that lie in
``format_prev`` (``k < format_lane``) add zero to both powers. A valid
block whose ``format`` differs from that of the last valid block before it
starts a new format, and when it is added at the end of clock ``c + 3`` the
window restarts with it: the sums become the block's powers and the count
becomes 1, exactly as if the window had been empty, so the window ends with
this block when ``2^SNR_WINDOW`` is 1. The blocks of the old format already
summed give no result. The first full window of the new format is the
``2^SNR_WINDOW`` blocks from the start block on. The format of the last
block is held from the same stage, and reset and soft reset set it to
16-QAM. A restart of an empty window changes nothing, so that value never
shows. The four clocks after the
window are the leading-one search, the table of ``L`` and the difference,
the scaling and rounding, and the clamp with the scale table. For each polarization

``SNR_p = min(255, max(0, rnd(385*(L(P_p) - L(E_p)), 11)))``,

or 255 when ``E_p`` is 0. The factor 385/2048 converts 1/64 of an octave to
0.25 dB within 0.1 %, so SNR is ``10*log10(P/E)`` in steps of 0.25 dB with
an error within 0.07 dB from ``L`` and 0.125 dB from the rounding, over 0
to 63.75 dB.

With the same write, the monitor sets the automatic LLR scales of each
polarization from its SNR code ``x``, one for each format ``f``:

``SCALE_p = min(255, round(K_f * 10^(x/40)))`` with ``K_f = 1536/(A_f*(M_f - 1))``,

which is 1536/273, 1536/600 and 1536/1260 for QPSK, 16-QAM and 64-QAM. With
this scale the LLR is the max-log LLR of a Gaussian channel of that SNR in
units of one nat, before the 5-bit saturation. The scale is a constant table
of 256 entries per format. A block held in the input register at clock
``c``, which is also the clock in which the demapper takes its scale, is
scaled with the scale of its ``format`` field (that of its last symbol) as
held at ``c``. A block of a new format is therefore scaled from the last
SNR code, measured in the old format, with the table of its own format,
until the first full window of the new format is written, and from that
window's code on. SNR keeps the last result, with VALID set, meanwhile.
Hard and soft reset clear the sums, the count, the pipeline, SNR, VALID and
the automatic scales.

14.3 PDL and DGD monitor
------------------------

The tap monitor estimates the polarization-dependent loss and the
differential group delay that the AGC and the butterfly together
compensate, from the response of the butterfly inside the signal band. The
T/2-spaced taps span twice the symbol rate, and the part of the
centre-tap start outside the signal band receives no gradient, so the tap
energies would not describe the channel. The response at the carrier and
its slope there describe it.

**Evaluation.** In a clock ``c`` in which the monitor is idle and
SOFT_RESET reads 0, it copies the whole active bank held at ``c`` with its
epoch and the AGC gains ``g0`` and ``g1`` (section 3.2) held at ``c``. It
writes PDL, DGD and the row delays of section 14.5, with that epoch, at the
end of clock ``c + T + 112`` and is idle again from the next clock, so a new
evaluation starts there. A clock in which SOFT_RESET reads 1 drops an
evaluation in progress. The monitor runs in every sequencer state.

**Sums.** With ``C = (T-1)/2`` the centre tap, the exact complex sums

``s_pq = sum over t of M_pq[t]`` and ``w_pq = sum over t of (t - C)*M_pq[t]``

are the response at the carrier and its slope, in taps, of entry ``p, q``.
They take at most 16 and 18 bits. The two matrices are cut together at bit 14 (the 16 components of ``s`` and ``w`` form one set), which changes
nothing at ``T = 7``, and each column is multiplied by its gain:

``H0_pq = s_pq*g_q``, ``H1_pq = w_pq*g_q``, so ``H0 = s*G`` and ``H1 = w*G``
with ``G = diag(g0, g1)``.

The butterfly sees the channel behind the gains, so ``H0^H*H0 = G*S*G``
with ``S = s^H*s``. ``H0`` and ``H1`` are cut together at bit 14, which
gives the 16-bit complex matrices ``h0`` and ``h1``. A common scale of
``h0`` and ``h1`` cancels in every result below.

**Products.** The following exact integer values are formed from ``h0`` and
``h1``, with rows ``p`` and columns ``q`` numbered from 0:

* the Gram sums ``a = |h0_00|^2 + |h0_10|^2``, ``b = |h0_01|^2 + |h0_11|^2``
  and ``e = conj(h0_00)*h0_01 + conj(h0_10)*h0_11``, the entries of
  ``h0^H*h0``;
* the row sums ``n_p = Re(h1_p0*conj(h0_p0) + h1_p1*conj(h0_p1))`` and
  ``r_p = |h0_p0|^2 + |h0_p1|^2`` of section 14.5;
* the determinant ``d = h0_00*h0_11 - h0_01*h0_10``;
* ``B = adj(h0)*h1``, that is ``B00 = h0_11*h1_00 - h0_01*h1_10``,
  ``B01 = h0_11*h1_01 - h0_01*h1_11``, ``B10 = h0_00*h1_10 - h0_10*h1_00``
  and ``B11 = h0_00*h1_11 - h0_10*h1_01``, and ``f = B00 - B11``.

Every product has 16-bit operands. No value exceeds 35 bits.

**DGD.** The DGD is half the difference of the eigenvalues of
``h0^-1*h1``, in symbols, because the taps lie half a symbol apart. The
difference is ``sqrt(D)/d`` with ``D = f^2 + 4*B01*B10``, which equals
``tr(B)^2 - 4*det(B)`` but has the common delay of the two rows removed
before it is squared. ``f``, ``B01`` and ``B10`` are cut together at bit 13
by ``k3`` (six components), which gives ``f'``, ``B01'`` and ``B10'``, and

``D.re = f'.re^2 - f'.im^2 + 4*(B01'.re*B10'.re - B01'.im*B10'.im)``,
``D.im = 2*f'.re*f'.im + 4*(B01'.re*B10'.im + B01'.im*B10'.re)``.

``D`` is cut at bit 14 by ``k4`` (two components) into ``D'``, and ``d`` at
bit 14 by ``k5`` into ``d'``. With ``z = D'.re^2 + D'.im^2`` and
``y = d'.re^2 + d'.im^2``:

* DGD is 4095 when ``y`` is 0, so a singular ``h0`` gives the largest code;
* otherwise DGD is 0 when ``z`` is 0;
* otherwise ``u = (1792 + L(z) - 2*L(y) + 256*(k3 - k5) + 128*k4) >>> 1``,
  and DGD is 0 for ``u < 0`` and
  ``min(4095, floor(et[u mod 128] * 2^(floor(u/128)) / 1024))`` otherwise,
  with ``et[i] = round(1024*2^(i/128))``.

This is ``128*sqrt(|D|)/|d|``, the DGD in units of 1/256 symbol, over 0 to
16 symbols. ``G`` cancels in it. The logarithms and the halving make ``u``
read between 1.6 units low and 1.1 units high, so the code is within 1 %
of the value and the table floor takes at most one more code.

**PDL.** The Gram sums ``a``, ``b`` and ``e`` are cut at bit 13 (four
components, ``e`` as ``e.re`` and ``e.im``) into ``as``, ``bs``, ``cr`` and
``ci``, and

``S2 = as + bs``, ``R2 = (as - bs)^2 + (2*cr)^2 + (2*ci)^2``.

``S2`` and ``sqrt(R2)`` are the sum and the difference of the two
eigenvalues of ``H0^H*H0``, scaled by a power of two. PDL is 0 when ``R2``
is 0. Otherwise ``v = 2*L(S2) - L(R2)`` and ``PDL = pt[min(v, 1023)]``, or
255 when ``v < 0``, with
``pt[v] = min(255, round(100*log10((1 + g)/(1 - g))))``,
``g = 2^(-v/128)``, and ``pt[0] = 255``. This is ``10*log10`` of the
eigenvalue ratio in steps of 0.1 dB, over 0 to 25.5 dB. The AGC removes the
part of the channel PDL that lies along the X and Y axes before the
butterfly, and the gains in ``H0`` bring that part back into the estimate.

**Results.** Both estimates are written with VALID clear, a value of 0 and
the copied epoch when ``S2`` is 0. Otherwise both are written with VALID
set. Hard reset and soft reset clear PDL and DGD.

**Engine.** One 17-by-16 signed multiplier with a registered input and a
registered output forms every product of an evaluation in turn (the
17-bit operand carries the sign of a product that is subtracted): the 16
gain products, the 64 products of the Gram sums, the row sums, ``d`` and
``B`` (the eight squares of the components of ``h0`` serve both ``a``, ``b``
and ``r_p``), the 7 products of ``D`` and the 2 of ``y``, the 3 of ``R2`` and the 2
of ``z``. The sums ``s`` and ``w`` take one tap per clock from running
sums, so no product by ``t - C`` is needed, and the cuts, the logarithms,
the differences and the tables each take a clock of their own. The
evaluation takes ``T + 113`` clocks, and the path is outside the
adaptation loops and the data path, so its length changes no latency.

14.4 Monitor accuracy against a channel
---------------------------------------

The accuracy of the three monitors on the channel emulator of the
verification bench follows from their arithmetic, the tap span and the
equalizer that the adaptation reaches, under these assumptions:

* the estimates are read in tracking, after the skew alignment, at the SNR
  that gives BER 10^-3 in the format of the test (9.80, 16.54 and 22.55 dB
  Es/N0 for QPSK, 16-QAM and 64-QAM);
* the taps converge from the centre-tap start to the MMSE solution of the
  decisions, taken in the eigenvectors of the tap-input correlation above a
  fraction of the largest eigenvalue, and keep the start in the rest. The
  fraction is taken from 10^-3 to 10^-2, and the start kept from none of it
  (leakage has let it decay) to all of it. The emulated signal passes a
  raised-cosine pulse of roll-off 0.1 and the noise is white noise through
  a root-raised-cosine filter, so neither has power outside ``|f| <= 0.55``
  of the symbol rate;
* the taps have settled around that solution with the gradient noise of
  MDDA tracking at the reset gain (GAINS.MU_DD of 8). An LMS update with a
  step ``mu`` per gradient, on inputs of unit power and coefficients of
  unit gain, leaves a coefficient error of variance ``mu*J/2`` per complex
  coefficient in steady state, whatever the input correlation, where ``J``
  is the MSE of the solution. With ``mu = 2^-8`` this is about 1.5 % of unity
  in amplitude at QPSK's SNR. The error adds to the sums ``H0`` and ``H1``
  over the taps, and ``H1`` weights it by ``t - C``, so it reads as PDL and
  DGD of its own. The bounds take the 0.5 % and 99.5 % quantiles of 400
  draws of this error around each solution, for a single evaluation. The
  loop delay and the decision errors are neglected, and so is the 12-bit
  rounding of the coefficients;
* the AGC gains are exact to 1/256, and the AGC power includes the noise,
  which together move a PDL reading on the X and Y axes by up to 0.1 dB;
* the SNR is read with the taps held at the identity, on an identity
  channel without pilots, so the AGC sets the power of signal and noise
  together to TARGET (1024), the power gain from R to Z is 16, and the
  input is quantized in steps of 1.

At finite SNR the equalizer is MMSE rather than zero-forcing. On a channel
with PDL it gives the weaker polarization less gain than its inverse, so
the PDL reads low, by about 0.6 dB for 3 dB at QPSK's BER 10^-3 point and
by less in the denser formats. A channel with DGD alone is unitary at every
frequency, where the MMSE solution is a scaled inverse, so without noise
the DGD reading does not depend on the format and reads the same along the
axes and at 45 degrees. The gradient noise dominates the readings of a
small PDL or DGD at QPSK's SNR, and falls with the MSE in the denser
formats. The sums over the taps are the response at the carrier, where the
part of the start outside the signal band contributes little, so the
readings at 45 degrees no longer fall to half. What remains is the reach
of the tap span: at ``T = 7`` the taps span three symbols, which truncates
the delayed responses, and the small eigenvalues of the correlation, which
the adaptation reaches last, carry part of the slope of the response. The
PDL bounds add the error of ``L`` and the table, and the DGD bounds 1 % and
one code.

The expected readings and their bounds are given in the following table.
The first column is the format and the channel (PDL with its lossy axis
along X or Y or at 45 degrees, and DGD between the transmitted
polarizations, along the receiver axes or rotated by 45 degrees, whose
rows hold for every format and both orientations, with the noise of QPSK),
and the others are the readings of the two builds. They are printed by
``make monitor-accuracy``. The gradient-noise term was added after the
first runs of the monitors tests read 0.8 dB and 0.1 symbol at QPSK's SNR
on channels without PDL or DGD, which the bounds without it did not
allow. Everything else was computed before any measurement against the
channel.

==============================  ======================  ======================
Channel                         T = 7                   T = 11
==============================  ======================  ======================
QPSK, PDL 0 dB, X/Y             0.00 to 1.40 dB         0.00 to 1.82 dB
QPSK, PDL 1 dB, X/Y             0.00 to 1.98 dB         0.00 to 2.50 dB
QPSK, PDL 2 dB, X/Y             0.54 to 2.87 dB         0.38 to 3.32 dB
QPSK, PDL 3 dB, X/Y             1.18 to 3.76 dB         1.03 to 4.18 dB
QPSK, PDL 0 dB, 45 deg.         0.00 to 1.30 dB         0.00 to 1.72 dB
QPSK, PDL 1 dB, 45 deg.         0.12 to 1.91 dB         0.13 to 2.16 dB
QPSK, PDL 2 dB, 45 deg.         0.67 to 2.73 dB         0.64 to 3.04 dB
QPSK, PDL 3 dB, 45 deg.         1.38 to 3.56 dB         1.34 to 3.87 dB
16-QAM, PDL 0 dB, X/Y           0.00 to 0.72 dB         0.00 to 0.93 dB
16-QAM, PDL 1 dB, X/Y           0.37 to 1.60 dB         0.30 to 1.76 dB
16-QAM, PDL 2 dB, X/Y           1.23 to 2.62 dB         1.17 to 2.80 dB
16-QAM, PDL 3 dB, X/Y           2.11 to 3.64 dB         2.04 to 3.83 dB
16-QAM, PDL 0 dB, 45 deg.       0.00 to 0.62 dB         0.00 to 0.83 dB
16-QAM, PDL 1 dB, 45 deg.       0.49 to 1.51 dB         0.45 to 1.60 dB
16-QAM, PDL 2 dB, 45 deg.       1.39 to 2.50 dB         1.34 to 2.62 dB
16-QAM, PDL 3 dB, 45 deg.       2.29 to 3.49 dB         2.22 to 3.65 dB
64-QAM, PDL 0 dB, X/Y           0.00 to 0.44 dB         0.00 to 0.54 dB
64-QAM, PDL 1 dB, X/Y           0.58 to 1.40 dB         0.55 to 1.49 dB
64-QAM, PDL 2 dB, X/Y           1.52 to 2.44 dB         1.49 to 2.53 dB
64-QAM, PDL 3 dB, X/Y           2.45 to 3.49 dB         2.41 to 3.59 dB
64-QAM, PDL 0 dB, 45 deg.       0.00 to 0.34 dB         0.00 to 0.44 dB
64-QAM, PDL 1 dB, 45 deg.       0.71 to 1.31 dB         0.68 to 1.35 dB
64-QAM, PDL 2 dB, 45 deg.       1.65 to 2.33 dB         1.60 to 2.39 dB
64-QAM, PDL 3 dB, 45 deg.       2.59 to 3.37 dB         2.53 to 3.44 dB
DGD 0.00 symbol                 0.000 to 0.154 symbol   0.000 to 0.309 symbol
DGD 0.25 symbol                 0.064 to 0.384 symbol   0.060 to 0.537 symbol
DGD 0.50 symbol                 0.251 to 0.629 symbol   0.271 to 0.880 symbol
DGD 0.75 symbol                 0.459 to 0.881 symbol   0.516 to 0.958 symbol
DGD 1.00 symbol                 0.713 to 1.149 symbol   0.755 to 1.214 symbol
QPSK, Es/N0 9.80 dB              10.16 +- 0.40 dB        10.16 +- 0.40 dB
16-QAM, Es/N0 16.54 dB           16.53 +- 0.40 dB        16.53 +- 0.40 dB
64-QAM, Es/N0 22.55 dB           22.43 +- 0.40 dB        22.43 +- 0.40 dB
==============================  ======================  ======================

ADAPT.LEAK lets the part of the start outside the signal band decay, which
moves the readings within these bounds and keeps the centre-tap matrix
away from singular (section 14.1).

14.5 Skew alignment
-------------------

Output ``p`` of the butterfly is delayed by about ``(c_p - (T-1)/2)/2``
symbols when the main tap of row ``p`` lies at ``c_p``, so two rows that
adapt to different taps give outputs whose pilots lie whole symbols apart.
The control unit aligns them with a shift operation (section 5.4), and it
centres row 0 before every re-initialization. Both take the in-band delay
of each row from an evaluation of the tap monitor (section 14.3), which
serves the skew alignment as well. A tap-energy centroid is not used,
because the part of the centre-tap start outside the signal band stays in
the taps and pulls it toward the centre tap: at ``T = 7`` a row whose
in-band main tap lies at tap 5 has its centroid near 3.9. ``C = (T-1)/2`` is
the centre tap and ``R = floor((T-1)/4)`` the largest shift in symbols (1 at
``T = 7``, 2 at ``T = 11``).

**Delays.** The in-band delay of row ``p`` in taps from the centre tap is
``Re(h1_p*h0_p^H)/|h0_p|^2 = n_p/r_p``, with the row sums ``n_p`` and ``r_p``
of section 14.3. A row that is a pure delay of ``x`` taps gives ``x``. The
monitor gives it in quarter taps, without a divider, as

``delta_p = -4C + (the number of x in -4C+1 .. 4C with x*r_p <= 4*n_p)``,

which is ``floor(4*n_p/r_p)`` limited to ``[-4C, 4C]``, and
``delta_p = 0`` when ``r_p`` is 0. A row shifted by ``s`` symbols has its
delay at ``delta_p + 8s``.

**Choice.** The split for a skew ``k`` with ``|k| <= R`` is the pair
``(s_0, s_1)`` with ``s_0 - s_1 = k``, both in ``[-R, R]``, that gives the
smallest ``|delta_0 + 8*s_0| + |delta_1 + 8*s_1|``. The candidates are
taken in ascending ``s_1`` and the first with the smallest sum wins, so a
tie goes to the split with the earlier outputs. The pilots of output ``p``
then come ``s_p`` symbols later, which puts both in the same symbol. The
centring shift ``s_c`` is the ``s`` in ``[-R, R]`` with the smallest
``|delta_0 + 8s|``, again the first in ascending order.

**Jobs.** The skew engine is idle after reset and soft reset. In a clock
``c`` in which it is idle, SOFT_RESET reads 0, no operation is applied and
the epoch of the active bank equals the accumulator epoch, it starts a
job:

1. a centring job when a re-initialization is pending whose centring
   shift is not known;
2. otherwise a split job for the skew ``k = SKEW`` held at ``c`` when a
   skew act is due.

The job takes the delays of the first evaluation of the tap monitor that
starts (copies the bank) in clock ``c`` or later, and it decides in the
clock ``e`` in which that evaluation writes its results, which is at most
``c + 2T + 224``. The engine is idle again from ``e + 1``. A job is
dropped, and the engine is idle from the next clock, at the end of any
clock ``c + 1`` to ``e - 1`` in which an operation is applied, and at the
end of any clock ``c + 1`` to ``e`` in which SOFT_RESET reads 1 or, for a
split job, a re-initialization is pending or fast loss or LOS is held. The
result of a centring job makes the centring shift known from ``e + 1``. A
split job raises the shift request with ``(s_0, s_1)`` in clock ``e``,
which is pending from the next clock unless an operation is applied in
that clock, which cancels it. Because no operation is applied between
``c`` and the copy, the copied bank has the epoch of the job.

**Requests.** The control unit hands a pending re-initialization to the
gradient engine only once its centring shift is known, and a pending shift
or rotation only while no re-initialization is pending. The centring shift
is forgotten when the re-initialization request is cleared. The shifted
flag is set at the end of a clock in which a shift is applied and cleared
at the end of a clock in which any other operation is applied, and by
reset and soft reset.

**Skew act and restart.** A skew report is current when SKEW_VALID is set
and SKEW_EPOCH equals the accumulator epoch. In SEQ_HUNT a current report
gives

* a skew act when ``|SKEW| <= R``, the shifted flag is clear, neither a
  shift nor a re-initialization is pending, and neither fast loss nor LOS
  is held;
* a skew restart (rule 13 of section 8.1) when ``|SKEW| > R`` or the
  shifted flag is set.

The act starts the engine as above. No shift is computed across a loss of
signal, because the pilots that would confirm it are not there, and the
report is acted on again once the signal is back and the trackers have
seen both syncs. A report that the pilot unit made on
blocks filtered before the last operation carries an older epoch and is
never acted on. After a shift, the pilot unit moves its trackers with the
first block of the new epoch, so the current report is clear unless the
outputs are still apart, which is a restart because the shift did not
align them. In every other state the reports are ignored.

A skew shift changes no latency of the slice. STATUS.SHIFT_PEND reads the
pending shift, SKEW.SHIFT_X and SKEW.SHIFT_Y the row shifts of the last
applied shift (kept by soft reset), and CNT_SHIFT counts the applied
shifts.

15 Cell budget
==============

The cell budget of each unit is its cell count from synthesis at the ASAP7
slow corner with a clock of 1667 ps and a setup margin of 150 ps, with the
units kept apart. The figures of the following table were measured on the
RTL of this revision by ``make synth-layout`` (``S = 4``, ``T = 7``) and
``make synth`` (``S = 16``, ``T = 11``).

=================  ==============  ================
Unit               S = 4, T = 7    S = 16, T = 11
=================  ==============  ================
Control unit               52,472            59,714
Ingress                    77,099           303,086
Butterfly                 219,464         1,328,396
Blind error unit           58,236            80,360
DD error unit              13,591            12,535
Gradient engine           298,942           501,850
False-lock search          62,197            62,513
Carrier recovery          302,271         1,075,432
Frequency estimator        25,018           108,946
Pilot unit                 15,580            21,603
Demapper                   23,240            93,330
Top level                     312             1,822
Total                   1,148,422         3,649,587
=================  ==============  ================

The layout build holds 141,234 registers in 153,961 um2 of cells and the
product build 419,266 registers in 486,701 um2. Both totals are far above
the estimates of the slice architecture (300,000 and 1.2 million cells).
Much of the excess is in the copies that keep fan-out off the
multipliers. The butterfly holds one copy of the coefficient bank per
output symbol and four copies of the ingress output, and the ingress,
carrier and gradient engine hold their products as partial products over
two clocks. A unit that grows by more
than a tenth past its figure updates this section with the new measurement
and its reason.

The synthesis gives two timing figures, and both include the setup
margin. Its estimate of the layout, with wires, clock tree and port
buffers, meets the clock with no slack to spare in the layout build, on
the path from the gradient products into the gradient register, and
misses it by 29 ps in the product build, in the angle iteration of the
frequency estimator. Its timing report, which takes longer wires and less
repair, gives a worst slack of -251.5 ps in the layout build (gain shift
to the net sum of the gradient increment) and -282.0 ps in the product
build (class of a DPC slot into the slot select of the blind error unit).
While the estimate misses the clock, synthesis aims at what is in reach
for the whole design, so every unit of the product report is later than
when built alone. The worst endpoint of each unit in that report is given
in the following table, in picoseconds; a unit with no endpoint among the
5,000 worst is given as above the slack of the last one listed.

=================  ==============  ================
Unit               S = 4, T = 7    S = 16, T = 11
=================  ==============  ================
Control unit               -218.5            -177.1
Ingress                     -34.7             -32.0
Butterfly                   -65.5             -20.7
Blind error unit           -199.9            -282.0
DD error unit              -151.1               6.7
Gradient engine            -251.5            -130.5
False-lock search     above  21.7              -8.0
Carrier recovery              3.1             -10.3
Frequency estimator        -197.1            -157.1
Pilot unit                 -147.6             -69.6
Demapper                    -24.3             -75.1
=================  ==============  ================

The layout of each unit of the layout build, with the repair that the
layout flow adds, meets the clock at both corners after routing (section
4 of the layout document).

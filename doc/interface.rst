.. ============================================================================
.. interface.rst: ports, registers, resets and access rules of the slice
.. ============================================================================

=========================
Wainscot-PDM Interface
=========================

1 Ports
=======

The slice has one clock, one asynchronous active-low reset, an APB4 slave
for control, one input block port, one output block port and an interrupt.
Every port is synchronous to ``clk_i``. ``S`` is the number of symbols per
clock and per polarization (16 in the product build, 4 in the layout build)
and ``T`` is the number of butterfly taps (11 and 7). Types are those of
``wsc_pkg``.

The ports are listed in the following table.

=====================  =====  ============================  ==========================================
Port                   Dir    Type                          Meaning
=====================  =====  ============================  ==========================================
``clk_i``              in     logic                         clock, 600 MHz
``rst_ni``             in     logic                         reset, asserted low asynchronously,
                                                            released synchronously to ``clk_i``
``psel_i``             in     logic                         APB select
``penable_i``          in     logic                         APB enable
``pwrite_i``           in     logic                         APB write
``paddr_i``            in     logic [11:0]                  APB byte address
``pwdata_i``           in     logic [31:0]                  APB write data
``pstrb_i``            in     logic [3:0]                   APB write byte strobes
``pprot_i``            in     logic [2:0]                   APB protection, ignored
``pready_o``           out    logic                         APB ready
``prdata_o``           out    logic [31:0]                  APB read data
``pslverr_o``          out    logic                         APB error response
``in_valid_i``         in     logic                         input block present
``in_sample_i``        in     sample_t [1:0][2S-1:0]        T/2 samples, [polarization][sample]
``out_valid_o``        out    logic                         output block present
``out_hard_o``         out    logic [1:0][S-1:0][5:0]       hard-decision bits per symbol
``out_llr_o``          out    logic [1:0][S-1:0][5:0][4:0]  signed LLR per bit lane
``out_pilot_o``        out    logic [1:0][S-1:0]            pilot symbol flag
``out_frame_start_o``  out    logic                         block holds the first symbol of a frame
``out_format_o``       out    format_e [S-1:0]              format of each symbol
``irq_o``              out    logic                         interrupt, active high
=====================  =====  ============================  ==========================================

Polarization 0 is X (output 1 of the butterfly) and polarization 1 is Y.
Sample and symbol 0 are the earliest in time. A ``sample_t`` holds 8-bit
two's-complement I (``re``) and Q (``im``).

2 Data ports
============

2.1 Input
---------

A block is accepted in every clock in which ``in_valid_i`` is high and the
slice is out of hard and soft reset. The input has no ready, so the rate
adapter upstream is free to insert gaps of any length and pattern. A gap
moves no internal state that spans blocks: FIR history, oscillator phase,
carrier-recovery history, frame position and adaptation all advance only
on accepted blocks. Samples of a clock without ``in_valid_i`` are ignored.

2.2 Output
----------

The output cannot be stalled. ``out_valid_o`` equals ``in_valid_i`` of
exactly ``L`` clocks earlier, for every format, mode and gap pattern, where
``L`` is given in the following table (section 1.3 of the
microarchitecture gives the breakdown).

======================  ===  ========
Build                   S    L
======================  ===  ========
product                 16   34
layout                  4    37
======================  ===  ========

The output of a block carries, per polarization and symbol, six bit lanes.
Lane ``j`` of ``out_llr_o`` is the 5-bit two's-complement LLR of bit ``j``
of the symbol's label, and bit ``j`` of ``out_hard_o`` is its hard
decision. An LLR is positive when bit value 0 is the more likely. The lane
order is given in the following table, where ``I`` bits come from the
in-phase and ``Q`` bits from the quadrature dimension, and bit 0 of a
dimension is its sign bit. Unused lanes are zero.

========  ======  ======  ======  ======  ======  ======
Format    lane 0  lane 1  lane 2  lane 3  lane 4  lane 5
========  ======  ======  ======  ======  ======  ======
QPSK      I0      Q0      0       0       0       0
16-QAM    I0      I1      Q0      Q1      0       0
64-QAM    I0      I1      I2      Q0      Q1      Q2
========  ======  ======  ======  ======  ======  ======

``out_frame_start_o`` marks the block that holds the first symbol of a frame
of 2048 symbols. While the pilot unit holds frame lock, the frame is the
received one, and the flag marks the block that holds pilot 0 of both
polarizations. Without frame lock it is the frame of the control unit's
frame counter (section 6). ``out_format_o[k]`` is the format in which
symbol ``k`` of both polarizations was demapped. Within a block it changes
at most once, at the symbol where a committed format starts (section 6.2).
Bit ``k`` of ``out_pilot_o[p]`` is set when symbol ``k`` of
polarization ``p`` is a pilot of the received frame. It is set only while
the pilot unit holds frame lock, and then for the same symbol of both
polarizations. All output data is zero in clocks without ``out_valid_o``.

3 APB4 slave
============

The slave has zero wait states. ``pready_o`` is high in every clock outside
hard reset and low during it, so no transfer is accepted while the
registers are in reset. Read data and ``pslverr_o`` are valid in the access
phase. ``pprot_i`` is ignored.

``pslverr_o`` is raised, and the access has no effect, for:

* an address that is not mapped,
* an address that is not a multiple of 4,
* a write to a read-only register,
* a write that would put a value outside the legal range into a field
  (a format of 3, any adaptation gain shift MU_CMA, MU_DD or MU_DPC outside
  2 to 12, a half window above 4, a CONFIRM of 0, an SNR_WINDOW above 12).

A read that fails returns zero. A write applies only the bytes whose strobe
is high. Command bits act only when their byte is strobed. Reads of
reserved bits and write-only bits return zero.

The legal range of a field is checked on the value that the write would
leave in it after the byte strobes are applied, so a field whose bytes are
not strobed is not checked. A write to a CLR register clears it whatever its
data and strobes. ``prdata_o`` is zero outside the access phase and in the
access phase of a write, and ``pslverr_o`` is zero outside the access phase.
Both are zero while ``rst_ni`` is low, from its fall on, also before the
first clock edge after power-up and in an access phase that the reset
interrupts or that the master holds through it.

4 Register map
==============

Every register is 32 bits wide. The map is given in the following table.
Access types are RO (read-only), RW (read and write), W1C (write 1 to
clear), CMD (write 1 to start, reads status) and CLR (any write clears).
Registers marked shadowed are written by software into a shadow copy, which
a commit (section 6) moves into the active copy that the data path uses.
The active copy of a shadowed register at offset ``A`` is readable at
``A + 0x100``.

==========  ==============  ======  ========  =========================================
Offset      Name            Access  Shadowed  Contents
==========  ==============  ======  ========  =========================================
0x000       ID              RO      no        block identifier
0x004       BUILD           RO      no        build parameters
0x008       CTRL            RW      no        resets and enables
0x00C       STATUS          RO      no        live state
0x010       COMMIT          CMD     no        commit request
0x014       FRAME           RO      no        frame counter
0x018       COEF_CMD        CMD     no        coefficient load and snapshot
0x01C       EVENT           W1C     no        event flags
0x020       EVENT_MASK      RW      no        interrupt mask
0x024       AGC_GAIN        RO      no        AGC gains
0x028       FLS_CMD         CMD     no        false-lock search command and result
0x02C       PILOT_STATUS    RO      no        pilot unit state
0x030       FREQ_EST        RO      no        frequency word in use
0x034       SNR             RO      no        SNR estimate per polarization
0x038       PDL             RO      no        PDL estimate from the taps
0x03C       DGD             RO      no        DGD estimate from the taps
0x040       FORMAT          RW      yes       modulation format
0x044       ADAPT           RW      yes       adaptation gain and leakage
0x048       PATTERN         RW      yes       symbol selection for the gradient
0x04C       BPS             RW      yes       carrier-recovery window
0x050       LLR_SCALE       RW      yes       LLR scale per polarization
0x054       RING_QPSK       RW      yes       QPSK ring power
0x058       RING16_A        RW      yes       16-QAM ring powers 0 and 1
0x05C       RING16_B        RW      yes       16-QAM ring power 2
0x060       RING64_A        RW      yes       64-QAM ring powers 0 and 1
0x064       RING64_B        RW      yes       64-QAM ring powers 2 and 3
0x068       RING64_C        RW      yes       64-QAM ring powers 4 and 5
0x06C       AGC             RW      yes       AGC loop
0x070       LOS             RW      yes       loss-of-signal threshold
0x074       GAP_LIMIT       RW      yes       gap length that raises fast loss
0x078       LOS_TIME        RW      yes       loss-of-signal debounce and resume
0x07C       FREQ_WORD       RW      yes       oscillator frequency word
0x080       CNT_RSAT        CLR     no        blocks with saturated R
0x084       CNT_XSAT        CLR     no        blocks with saturated X
0x088       CNT_COMMIT      CLR     no        commits applied
0x08C       CNT_LOAD        CLR     no        coefficient loads applied
0x090       CNT_CANCEL      CLR     no        coefficient operations cancelled
0x094       CNT_FLOSS       CLR     no        fast-loss rises
0x098       CNT_LOS         CLR     no        loss-of-signal declarations
0x09C       CNT_SEQ         CLR     no        sequencer transitions
0x0A0       CNT_ACCSAT      CLR     no        updates with a saturated accumulator
0x0A4       CNT_ROTATE      CLR     no        false-lock rotations applied
0x0A8       CNT_REINIT      CLR     no        re-initializations applied
0x0AC       CNT_SING        CLR     no        singularities detected
0x0B0       CNT_SLIP        CLR     no        cycle slips corrected
0x0B4       CNT_UNLOCK      CLR     no        losses of frame lock
0x0B8       CNT_WRONG       CLR     no        wrong-data reports
0x0BC       CNT_ZSAT        CLR     no        blocks with saturated Z
0x0C0       GAINS           RW      yes       MDDA and DPC gains
0x0C4       ACQ_CMA         RW      yes       durations of CMA and CMA-QAM
0x0C8       ACQ_DPC         RW      yes       durations of DPC and settling
0x0CC       ACQ_HUNT        RW      yes       pilot hunt timeout, retries, resume timeout
0x0D0       FLS             RW      yes       false-lock search length and margin
0x0D4       FREQ            RW      yes       frequency loop
0x0D8       PILOT           RW      yes       pilot unit thresholds
0x0DC       SING            RW      yes       singularity check
0x0E0       MON             RW      yes       monitors and LLR scale source
0x0E4       CMA_MOD_A       RW      yes       plain-CMA modulus of QPSK and 16-QAM
0x0E8       CMA_MOD_B       RW      yes       plain-CMA modulus of 64-QAM
0x0F0       SKEW            RO      no        output skew and the last shift
0x0F4       CNT_SHIFT       CLR     no        shift operations applied
0x140-17C   ACTIVE_*        RO      no        active copies of 0x040 to 0x07C
0x1C0-1E8   ACTIVE_*        RO      no        active copies of 0x0C0 to 0x0E8
0x400-      COEF_STAGE      RW      no        staging coefficients, 4T words
0x600-      COEF_SNAP       RO      no        snapshot coefficients, 4T words
==========  ==============  ======  ========  =========================================

5 Register fields
=================

The fields of every register are listed in the following table with their
reset values. ``S`` and ``T`` are the build parameters.

==============  =======  ============  ========================  ==================================================
Register        Bits     Field         Reset                     Meaning
==============  =======  ============  ========================  ==================================================
ID              31:0     ID            0x5753_4350               constant
BUILD           7:0      SYMBOLS       S                         symbols per clock
BUILD           15:8     TAPS          T                         butterfly taps
BUILD           23:16    LATENCY       L                         input to output latency in clocks
BUILD           31:24    VERSION       0x03                      register map version
CTRL            0        SOFT_RESET    0                         holds data path and sequencer in reset
CTRL            1        ADAPT_EN      1                         coefficient adaptation enabled
CTRL            2        AGC_EN        1                         AGC loop enabled
CTRL            3        INIT_STAGED   0                         acquisition starts from the staged coefficients
STATUS          0        FAST_LOSS     0                         fast-loss flag
STATUS          1        LOS           0                         loss of signal declared
STATUS          2        COMMIT_PEND   0                         a commit is pending
STATUS          3        LOAD_PEND     0                         a coefficient load is pending
STATUS          4        GAIN_RANGE    0                         an active gain outside its stable range
STATUS          5        FRAME_LOCK    0                         the pilot unit holds frame lock
STATUS          6        FRAME_STALE   0                         received frame number lost, target commits wait
STATUS          7        REINIT_PEND   0                         a re-initialization is pending
STATUS          11:8     EPOCH         0                         low four bits of the epoch of the active bank
STATUS          15:12    SEQ_STATE     0                         sequencer state (``seq_state_e``)
STATUS          17:16    FORMAT        1                         active format
STATUS          19:18    ERR_MODE      0                         error that drives adaptation (``err_mode_e``)
STATUS          20       DPC_EN        0                         DPC row term enabled
STATUS          21       ROTATE_PEND   0                         a false-lock rotation is pending
STATUS          22       FREQ_FINE     0                         frequency loop in fine tracking
STATUS          23       SHIFT_PEND    0                         a skew shift is pending
STATUS          24       FRAME_HOLD    0                         commits wait for the pilots to confirm the frame
COMMIT          0        REQUEST       0                         write 1: request a commit; read: pending
COMMIT          1        AT_FRAME      0                         0: next frame boundary, 1: target frame
COMMIT          2        CANCEL        0                         write 1: cancel the pending commit; reads 0
COMMIT          31:16    TARGET        0                         target frame number
FRAME           15:0     NUMBER        0                         frame number of the next block
FRAME           24:16    POSITION      0                         block position of the next block in its frame
COEF_CMD        0        LOAD          0                         write 1: request a load; read: pending
COEF_CMD        1        SNAPSHOT      0                         write 1: take a snapshot; reads 0
COEF_CMD        11:8     SNAP_EPOCH    0                         low four bits of the epoch of the snapshot
EVENT           20:0     FLAGS         0                         event flags (section 9)
EVENT_MASK      20:0     MASK          0                         1 enables the flag onto ``irq_o``
AGC_GAIN        11:0     GAIN_X        256                       AGC gain of X, unity 256
AGC_GAIN        27:16    GAIN_Y        256                       AGC gain of Y, unity 256
FLS_CMD         0        START         0                         write 1: start a search; read: search running
FLS_CMD         21:16    BEST          0                         offset index f of the last completed search
FLS_CMD         24       ROTATED       0                         the last search requested a rotation
FLS_CMD         25       CANCELLED     0                         that rotation was cancelled
PILOT_STATUS    0        LOCK          0                         frame lock
PILOT_STATUS    1        NUMBER_VALID  0                         received frame number accepted
PILOT_STATUS    2        SWAP          0                         outputs exchanged by the pilot unit
PILOT_STATUS    5:4      QUAD_X        0                         quadrant correction of X, the output is Z * j^QUAD_X
PILOT_STATUS    7:6      QUAD_Y        0                         quadrant correction of Y
PILOT_STATUS    12:8     POSITION      0                         received symbol index of the pilots modulo 32
PILOT_STATUS    13       WRONG_DATA    0                         the last judged frame failed the error, amplitude or phase check
PILOT_STATUS    14       PHASE_OK      0                         the last judged frame passed the phase check
PILOT_STATUS    31:16    FRAME_NUMBER  0                         number of the received frame of the last block
FREQ_EST        23:0     WORD          0                         frequency word in use, signed
FREQ_EST        31       SATURATED     0                         estimate held at the range limit
SNR             7:0      SNR_X         0                         SNR of X in steps of 0.25 dB
SNR             15:8     SNR_Y         0                         SNR of Y in steps of 0.25 dB
SNR             31       VALID         0                         a full window has been measured
PDL             7:0      PDL           0                         PDL in steps of 0.1 dB
PDL             11:8     EPOCH         0                         low four bits of the epoch of the estimate
PDL             31       VALID         0                         estimate present
DGD             11:0     DGD           0                         DGD in steps of 1/256 symbol
DGD             19:16    EPOCH         0                         low four bits of the epoch of the estimate
DGD             31       VALID         0                         estimate present
FORMAT          1:0      FORMAT        1                         0 QPSK, 1 16-QAM, 2 64-QAM
ADAPT           3:0      MU_CMA        9                         CMA and CMA-QAM gain 2^-MU_CMA, 2 to 12 (64-QAM: 2^-(MU_CMA+1))
ADAPT           12:8     LEAK          10                        out-of-band leakage 2^-LEAK, 0 is none
PATTERN         15:0     SLOT          0xC840 (S=4: 0x3210)      four 4-bit slot indices, slot 0 in 3:0
PATTERN         19:16    STEP          1 (S=4: 0)                slot advance per block
BPS             2:0      HALF          2                         window of 2*HALF+1 groups, 0 to 4
LLR_SCALE       7:0      SCALE_X       32                        LLR scale of X
LLR_SCALE       15:8     SCALE_Y       32                        LLR scale of Y
RING_QPSK       15:0     P0            16384                     ring power, unity 16384
RING16_A        15:0     P0            3277
RING16_A        31:16    P1            16384
RING16_B        15:0     P2            29491
RING64_A        15:0     P0            780
RING64_A        31:16    P1            4941
RING64_B        15:0     P2            11703
RING64_B        31:16    P3            20753
RING64_C        15:0     P4            28867
RING64_C        31:16    P5            38229
AGC             15:0     TARGET        1024                      mean power of R per sample
AGC             19:16    SHIFT         0                         loop gain 2^-SHIFT
AGC             22:20    WINDOW        3                         window of 2^WINDOW blocks
LOS             15:0     THRESH        64                        mean raw power per sample below which a block is low
LOS             16       FAST_TWO      1                         fast loss after two low blocks instead of one
GAP_LIMIT       15:0     CLOCKS        4096                      idle clocks that raise fast loss, 0 disables
LOS_TIME        15:0     DEBOUNCE      256                       clocks of fast loss that declare LOS
LOS_TIME        31:16    RESUME        64                        good blocks that end LOS
FREQ_WORD       23:0     WORD          0                         signed phase step per sample, 2^24 per turn
GAINS           3:0      MU_DD         8                         MDDA gain 2^-MU_DD, 2 to 12
GAINS           11:8     MU_DPC        6                         DPC gain 2^-MU_DPC, 2 to 12
GAINS           16       DPC_WEIGHT    0                         weight the phase difference by the ring powers
ACQ_CMA         15:0     CMA           16384/S                   blocks of plain CMA, 0 skips it
ACQ_CMA         31:16    QAM           4096/S                    blocks of CMA-QAM before DPC
ACQ_DPC         15:0     DPC           4096/S                    blocks of DPC-CMA-QAM before the search
ACQ_DPC         31:16    SETTLE        1024/S                    blocks of settling after the search
ACQ_HUNT        15:0     HUNT          8192/S                    blocks of pilot hunt before a retry
ACQ_HUNT        19:16    RETRIES       2                         retries before a restart
ACQ_HUNT        23:20    CONFIRM       4                         frames for the pilots to confirm lock after LOS
FLS             15:0     PAIRS         128                       pairs K summed by the false-lock search
FLS             31:16    MARGIN        256                       win over offset 0, in 1024 squared binary angles
FREQ            0        AUTO          1                         1: estimator drives the oscillator, 0: FREQ_WORD
FREQ            7:4      ACQ_SHIFT     4                         acquisition loop gain 2^-ACQ_SHIFT
FREQ            11:8     TRACK_SHIFT   6                         tracking loop gain 2^-TRACK_SHIFT
FREQ            15:12    WINDOW        4                         estimate over 2^WINDOW blocks
PILOT           2:0      LOCK          3                         consecutive frames with the sync pair that give lock
PILOT           6:4      UNLOCK        3                         consecutive bad sync pairs that drop lock
PILOT           10:8     SLIP          2                         pilots that resolve a quadrant or confirm a slip
PILOT           14:12    DUPLICATE     2                         duplicate frames that raise a singularity
PILOT           23:16    ERR_THRESH    16                        pilot errors in a frame above which wrong data is raised
PILOT           31:24    PHASE_THRESH  22                        tangent of the differential pilot phase, in 2^-7, above which wrong data is raised (twice the value in QPSK)
SING            7:0      FRACTION      32                        threshold of the determinant test, in 1/256
SING            11:8     CHECKS        4                         consecutive low checks that declare a singularity
SING            12       TAP_SUM       1                         1: test the sum over the taps, 0: the centre tap
MON             3:0      SNR_WINDOW    8                         SNR over 2^SNR_WINDOW blocks
MON             4        LLR_AUTO      0                         1: the SNR monitor sets the LLR scale
CMA_MOD_A       15:0     QPSK          16384                     plain-CMA modulus of QPSK, unity 16384, 0 to 65535
CMA_MOD_A       31:16    QAM16         21627                     plain-CMA modulus of 16-QAM
CMA_MOD_B       15:0     QAM64         22626                     plain-CMA modulus of 64-QAM
SKEW            5:0      SKEW          0                         pilot position of output Y minus that of X, signed
SKEW            6        VALID         0                         a skew is reported
SKEW            11:8     EPOCH         0                         low four bits of the epoch of the report
SKEW            18:16    SHIFT_X       0                         row X shift of the last shift applied, signed symbols
SKEW            22:20    SHIFT_Y       0                         row Y shift of the last shift applied, signed symbols
CNT_*           31:0     COUNT         0                         saturating count
COEF_STAGE      11:0     RE            identity                  real part of a staging coefficient
COEF_STAGE      27:16    IM            identity                  imaginary part
COEF_SNAP       11:0     RE            0                         real part of a snapshot coefficient
COEF_SNAP       27:16    IM            0                         imaginary part
==============  =======  ============  ========================  ==================================================

Coefficient word ``i`` of a window, at byte offset ``4i``, holds
``M_pq[t]`` with ``i = (2p + q)T + t``, where ``p`` is the output
polarization (row), ``q`` the input polarization (column) and ``t`` the
tap. Coefficient fields are 12-bit two's complement with unity at 1024 and
read back without sign extension. The identity has 1024 in the real part of
the centre tap ``t = (T-1)/2`` of ``M_00`` and ``M_11`` and zero elsewhere.
Word indices from ``4T`` up to the end of a window are unmapped. A staging
value of -2048 is loaded as -2047.

6 Frames and commits
====================

6.1 Frame counter
-----------------

A frame is 2048 symbols, ``2048/S`` blocks. The frame counter counts
accepted blocks from the first block after reset, so that block starts
frame 0. Every block whose position is 0 is a frame boundary, and the frame
number advances by one, modulo 2^16, at every boundary after the first.
FRAME reads the number and position that the next accepted block will
have. Block 0 after a reset or a soft reset is a boundary, so a commit that
is pending when it arrives applies there.

Once the pilot unit knows the received frame, it moves the counter onto
it, so frame numbers, boundaries and target-frame commits follow the frame
numbering of the far end. In a clock in which the pilot unit signals a
realignment (``frame_align`` valid), the counter first takes its ordinary
step for the block of that clock, if any, and then adds the delta as a
two-digit number: ``P = position + POS_DELTA``, and if ``P >= 2048/S`` the
position becomes ``P - 2048/S`` and a carry of one is added to the number,
which becomes ``number + NUM_DELTA + carry`` modulo 2^16. A block on the
input port in that clock still carries the counter as it stood before the
realignment. A realignment during soft reset is ignored.

The counter is said to be aligned once a realignment has happened since the
last reset or soft reset. When frame lock is lost (an UNLOCK event) or loss
of signal is declared while the counter is aligned, the received frame
number is stale (STATUS.FRAME_STALE) until the next realignment. Reset and
soft reset clear both conditions.

From frame lock on, a commit lands only on a boundary that the pilots have
confirmed, never on one of the free-running counter while the pilots give
another. The frame is held (STATUS.FRAME_HOLD) from frame lock (a LOCK
event) until the next realignment, and from a declaration of loss of signal
while frame lock is held until the sequencer next enters SEQ_TRACK, which
after a loss is the confirmation of lock by the pilots (section 8.1 of the
microarchitecture). The hold after a loss also ends at a realignment after
the loss while the sequencer is not working towards lock (section 8.3 of
the microarchitecture gives the exact rule). When frame lock is lost during
the hold after a loss, the pilots give no boundary at all, and the frame
stays held as from frame lock, until the realignment after the next lock.
When a declaration or a LOCK event falls in the same clock as the end of a
hold, the hold is kept. Reset and soft reset clear it. A loss of signal
without frame lock holds nothing.

6.2 Commit
----------

Writing COMMIT with REQUEST set makes a commit pending. With AT_FRAME clear
it applies at the next frame boundary. With AT_FRAME set it applies at the
first boundary whose frame number ``F`` satisfies
``(F - TARGET) mod 2^16 < 2^15``, so a target that has already passed
applies at the next boundary. While the frame is held, no commit of either
kind applies, and a commit waits for the first boundary after the clock in
which the hold ends, so a next-boundary commit requested during a loss of
signal applies at the first boundary after the sequencer has confirmed
lock or the pilots have locked to the frame again, and one requested
between frame lock and the realignment applies at the first received frame
start. A next-boundary commit that is pending when loss of signal is
declared therefore never lands on a boundary during the loss, also when
the far end changes format at one of them. The symbols from the change of
the far end up to the first confirmed boundary after the loss are then
demapped in the old format, and the commit brings the slice to the new
format there. A commit copies every shadowed register into
its active copy at the end of the clock in which the boundary block is on
the input port. A commit is never applied by a gap or by loss of signal
alone: it waits for its boundary, however long the input is idle.

The new format starts at exactly the first symbol of the frame that the
boundary block opens, the start symbol, in every unit that reads the format: the carrier recovery and its
short estimate, the blind and decision-directed error units, the false-lock
search, the frequency estimator, the demapper and the SNR monitor. The
start symbol is symbol ``LANE`` of the boundary block, where ``LANE`` is
given in the following table. Symbols ``0`` to ``LANE - 1`` of the boundary
block are the last symbols of the frame before and keep the old format, and
the symbols from ``LANE`` on and every later block carry the new format
through the whole pipeline.

==========================================  =================================================
Counter                                     ``LANE``
==========================================  =================================================
not aligned since reset or soft reset       0, the boundary of the free-running counter
aligned                                     the lane of the received frame start reported by
                                            the last realignment (0 to ``S - 1``)
aligned and stale                           the lane of the last realignment
==========================================  =================================================

Every realignment reports the lane, and the lane it reports applies to the
boundary blocks that enter from the next clock on. A realignment that moves
the received frame start to another lane, after a loss of lock or of signal,
therefore moves the start symbol of later commits with it. While the frame
number is stale after a loss of frame lock without a loss of signal, the
counter keeps the number, position and lane of the last alignment, so a
commit with AT_FRAME clear applies at a boundary of the old received frame
until the next realignment or the next frame lock, which holds the frame. The other active fields change
for every unit at the end of the commit clock, so blocks already in flight
see them in the units they have still to pass, and only the format is
carried with each symbol.

While the received frame number is stale, a commit with AT_FRAME set is not
due at any boundary. It stays pending and readable, and once the counter is
realigned it applies at the first boundary that meets the target rule, so a
target that passed during a loss applies at the first boundary after the
frame number is known again. A commit with AT_FRAME clear is not affected.

A write to COMMIT acts only when byte 0 is strobed. A write with REQUEST set
takes AT_FRAME and TARGET, also when CANCEL is set, and a TARGET byte whose
strobe is low keeps the value of the previous request. A write with neither
REQUEST nor CANCEL set has no effect. AT_FRAME and TARGET read the values
of the last request.

7 Coefficient access
====================

Software writes coefficients into the staging window and sets
COEF_CMD.LOAD. The load is pending from the next clock, and in that clock
the adaptation accumulators take the whole staging set at once, the
coefficient epoch advances, and gradients still in flight from blocks
filtered with the old set are discarded. The new set filters the blocks
that reach the butterfly from three clocks later, and STATUS.EPOCH, which
shows the epoch of the active bank, changes with it. A load never waits for
input data, so it completes during gaps and loss of signal as well.

Setting COEF_CMD.SNAPSHOT copies the active coefficient bank of the
butterfly, with its epoch, into the snapshot window at the end of the clock
of the write. The snapshot always holds one coefficient set from one epoch.
COEF_CMD.SNAP_EPOCH ignores writes without an error, as BEST, ROTATED and
CANCELLED of FLS_CMD do.

7.1 Coefficient operations
--------------------------

The control unit keeps at most one pending request of each kind and hands
them to the gradient engine, which applies one per clock in the priority
load, re-initialization, shift, rotation (section 5.4 of the
microarchitecture). The sources are listed in the following table.

==================  ==========================================================
Operation           Sources
==================  ==========================================================
load                COEF_CMD.LOAD, the sequencer in SEQ_INIT and SEQ_RESTART
re-initialization   the singularity check, a duplicate report of the pilot unit
shift               the skew alignment of the control unit, with a shift per row
rotation            the false-lock search (``rot_req``, with its angle)
==================  ==========================================================

A request is pending from the clock after its source raises it, and a
second request of the same kind merges with a pending one (a rotation takes
the newer angle). A pending request is cleared in the clock after the
gradient engine applies it. When the engine applies one operation, every
other pending re-initialization, shift or rotation is cancelled, and so is
one whose source raises it in that same clock, because it was derived from
the old coefficients. A rotation request that carries an epoch other than
the accumulator epoch of the gradient engine in the clock it is raised is
dropped in the same way. Each clock with a cancellation is one CANCEL
event. A load is never cancelled.

The coefficient epoch has 6 bits and the registers show its low four, so
software that compares epochs across more than 15 operations must count
them itself. Each operation tells the pilot unit what it did to the delay of
the outputs (section 5.4 of the microarchitecture). A rotation keeps frame
lock, and a shift keeps it with the pilot positions moved. A load or a
re-initialization can move an output by any number of symbols, so it drops
frame lock, with a pilot ``unlock`` event when lock was held, and the pilot
unit hunts again. In SEQ_TRACK the sequencer answers that event as any
other loss of lock.

A re-initialization first centres row X on the centre tap and needs the
in-band delay of that row, which the control unit takes from the tap
monitor after the request becomes pending (section 14.5 of the
microarchitecture). The
request is handed to the gradient engine only when the centring shift is
known, and while it waits no shift or rotation is handed over, so that the
re-initialization keeps its priority. A load is applied while it waits and
cancels it.

A shift is requested by the control unit itself in SEQ_HUNT, when the
pilot unit reports that the two outputs carry different polarizations
whose pilots lie whole symbols apart (section 13.2 of the
microarchitecture). It moves the taps of each row by its own even number
of T/2 positions, so that both outputs carry their pilots in the same
symbol, and it changes no latency of the slice. SKEW shows the report and
the shift last applied, and CNT_SHIFT counts the applied shifts.

The load of the sequencer in SEQ_INIT takes the staging window. The load of
SEQ_RESTART takes the staging window when CTRL.INIT_STAGED is set and the
identity otherwise. A COEF_CMD.LOAD write while the identity load is
pending turns it into a load of the staging window.

7.2 False-lock search command
-----------------------------

Writing FLS_CMD with START set (byte 0 strobed) starts a search in the next
clock, and a start while a search runs restarts it. The sequencer starts a
search in the same way (section 8.1 of the microarchitecture). START reads
1 while the false-lock unit reports a search running. When a search
completes, BEST takes its best offset index, ROTATED records whether it
requested a rotation and CANCELLED is cleared. CANCELLED is set if that
rotation request is then cancelled, before it is applied. The three fields
take their new values at the end of the clock in which the search completes
or the rotation is cancelled, so a read shows them from the next clock, as
it shows the FLS_DONE flag. The other fields of FLS_CMD ignore writes
without an error.

7.3 Status registers
--------------------

PILOT_STATUS shows ``pilot_status`` of the pilot unit and FREQ_EST the
frequency word in use and the saturation level of the frequency estimator,
as held in the clock of the read. SNR, PDL and DGD hold the results of the
monitors, whose arithmetic and timing are given in section 14 of the
microarchitecture. Each has a VALID bit, which is clear from reset and soft
reset until the first result. PDL and DGD give the epoch of the
coefficient set they were computed from. With MON.LLR_AUTO set and SNR
valid, the demapper takes its LLR scale from the SNR monitor instead of
LLR_SCALE, for the format of each block from the last SNR result. The SNR
window restarts at the first symbol of a new format, so until the first
full window of the new format ends, the blocks of the new format are scaled
with the table of their own format at the last SNR, and SNR keeps its value
with VALID set. The active copy of LLR_SCALE still reads the register value.

8 Resets
========

8.1 Hard reset
--------------

``rst_ni`` low puts every register, counter, flag, shadow and active copy,
the staging window and the snapshot window to its reset value, empties the
pipeline and holds ``pready_o`` and ``out_valid_o`` low. The accumulators
and the active coefficient bank hold the identity. In the first clock after
``rst_ni`` rises, an APB access completes normally and an input block is
accepted as block 0 of frame 0. The access of that clock may have its setup
phase in the last clock of the reset, or be an access phase that the master
held through the reset while ``pready_o`` was low. Either way it completes
with the response and the effect of an access phase that follows its setup
phase.

8.2 Soft reset
--------------

While CTRL.SOFT_RESET is set, the data path and the sequencer are held in
reset and input blocks are ignored. The output block held in the first clock
in which SOFT_RESET reads 1 is still delivered, and ``out_valid_o`` is low
from the second clock. The soft reset clears the pipeline valid bits, the
FIR and carrier histories, the oscillator phase, the AGC gain (to unity),
the loss-of-signal state, the frame counter, the accumulators and the active
bank (to the identity) and the epoch. It keeps every register, shadow and
active copy, the event flags, counters, staging and snapshot windows,
FLS_CMD, and any pending commit or load, which take effect after the soft
reset ends. It clears the pending re-initialization and rotation, the
singularity check, the monitors (SNR, PDL and DGD read zero and not valid)
and the frame alignment state. The APB slave works normally throughout. The
write that clears SOFT_RESET takes effect at the end of its access phase, so
an input block in the next clock is accepted as block 0 of frame 0 and an
APB access in that clock completes normally. A pending load is applied in
that first clock.

The frame counter and the sequencer are reset at the end of every clock in
which SOFT_RESET reads 1. FRAME and STATUS.SEQ_STATE therefore keep their
values in the first such clock and read zero and SEQ_IDLE from the second.
An input block in the clock of the write that sets SOFT_RESET is still
accepted, and a commit due at it is applied. An event pulse that a unit
holds in the first clock of the soft reset is still raised.

9 Events and interrupt
======================

Each event sets its flag in EVENT and advances its counter. The flags and
counters are listed in the following table.

====  ==============  =================  ==============================================
Bit   Flag            Counter            Event
====  ==============  =================  ==============================================
0     RSAT            CNT_RSAT           an accepted block saturated a component of R
1     XSAT            CNT_XSAT           a block saturated a component of X
2     COMMIT          CNT_COMMIT         a commit was applied
3     LOAD            CNT_LOAD           a coefficient load was applied
4     CANCEL          CNT_CANCEL         a pending coefficient operation was cancelled
5     FAST_LOSS       CNT_FLOSS          the fast-loss flag rose
6     LOS_SET         CNT_LOS            loss of signal was declared
7     LOS_CLEAR       (none)             loss of signal ended
8     GAIN_RANGE      (none)             a commit moved an active gain out of its stable range
9     SEQ             CNT_SEQ            the sequencer changed state
10    ACC_SAT         CNT_ACCSAT         an update saturated an accumulator
11    ZSAT            CNT_ZSAT           a block saturated a component of Z
12    ROTATE          CNT_ROTATE         a false-lock rotation was applied
13    REINIT          CNT_REINIT         a re-initialization was applied
14    SINGULAR        CNT_SING           a singularity was detected
15    SLIP            CNT_SLIP           a cycle slip was corrected
16    LOCK            (none)             frame lock was gained
17    UNLOCK          CNT_UNLOCK         frame lock was lost
18    WRONG           CNT_WRONG          the pilot unit reported wrong data
19    FREQ_SAT        (none)             the frequency estimate reached its range limit
20    FLS_DONE        (none)             a false-lock search completed
====  ==============  =================  ==============================================

``irq_o`` is high while any flag is set whose mask bit is set. It is driven
from registers, so it rises in the clock after the event.

The active gains are outside their stable range when MU_CMA is below 9,
MU_DPC below 5 or MU_DD below 8, which STATUS.GAIN_RANGE shows. A commit
raises the GAIN_RANGE event when it moves the active gains from inside
their stable ranges to outside. A commit that leaves them outside, or
moves them back inside, raises none. The
move of the sequencer to SEQ_IDLE at a soft reset is a SEQ event like any
other change of state.

ROTATE and REINIT are raised in the clock in which the gradient engine
applies the operation. SINGULAR is raised when the singularity check
declares a singularity and when the pilot unit reports the same sync word
on both outputs, and both raise a re-initialization request. SLIP, LOCK,
UNLOCK and WRONG are the events of the pilot unit, FREQ_SAT that of the
frequency estimator and FLS_DONE the completion of a false-lock search.
ZSAT is raised for a block in which the carrier recovery saturated a
component of Z. The data rotation turns X by a unit phasor, which can take
a component up to a factor of sqrt(2) past the range of Z, and such a
component is held at +-2047. The event is raised in the clock in which the
block is in the carrier output register.

10 Accesses that meet
=====================

The outcome of every access that meets another on one register or resource
is given in the following table. The clock of an APB write is its access
phase.

==================================================  ===========================================================
Case                                                Outcome
==================================================  ===========================================================
shadow write while a commit is pending              the shadow takes the write, and the commit copies the
                                                    shadow as it stands in the clock of the boundary
shadow write in the clock of the commit             the commit copies the old shadow value, and the new value
                                                    waits in the shadow for the next commit
COMMIT request while a commit is pending            the new request replaces AT_FRAME and TARGET; one commit
                                                    stays pending
COMMIT with CANCEL set                              the pending commit is dropped, even with REQUEST set in the
                                                    same write
COMMIT request or cancel in a boundary clock        the write takes effect from the next clock, so a commit that
                                                    applies in that clock is applied, and a new request waits
                                                    for the next boundary
commit pending during a gap or loss of signal       stays pending until its boundary
COEF_CMD.LOAD while a load is pending               one load stays pending
COEF_CMD.LOAD in the clock a load is applied        the applied load takes the staging window as held in that
                                                    clock, and a new load is pending from the next clock
COEF_CMD.LOAD while the sequencer is in SEQ_INIT    one load stays pending, and its application ends SEQ_INIT
staging write in the clock the load is applied      the load takes the old word, and the new word stays in the
                                                    staging window
load and another coefficient operation pending      the load is applied first, and every other pending
                                                    operation derived from the old coefficients is cancelled
snapshot during adaptation                          the snapshot is one set from one epoch
SNAPSHOT and LOAD in the same write                 the snapshot takes the bank as it stands before the load
write to a counter in the clock of its event        the counter reads 1 afterwards
W1C of a flag in the clock of its event             the flag stays set
read of a counter or flag in the clock of an event  returns the value before the event
SOFT_RESET set while a load or commit is pending    the request stays pending and applies after the soft reset
rotation and re-initialization raised together      both are pending, the re-initialization is applied first
                                                    and the rotation is cancelled
shift and rotation pending together                 the shift is applied and the rotation is cancelled
re-initialization raised while a shift is pending   the shift is held back, the re-initialization is applied
                                                    once its centring is known, and the shift is cancelled
load while a shift is pending or being computed     the load is applied and the shift is cancelled or never
                                                    requested
loss of signal while a shift is computed            the computation is dropped and no shift is requested until
                                                    the signal is back; a shift already pending is applied
load while a rotation is being written              the load is applied and the rotation is abandoned
                                                    (section 5.4 of the microarchitecture)
request raised in the clock another is applied      the request is cancelled (CANCEL event)
singularity while a re-initialization is pending    one re-initialization stays pending, and SINGULAR and
                                                    CNT_SING count the new detection
FLS_CMD.START while a search runs                   the search restarts
realignment in the clock of a boundary block        the block is a boundary of the old counter, and the
                                                    realigned counter applies to the next block
commit due in the clock of a realignment            the commit is due by the counter of the boundary block,
                                                    and its format starts at the lane held before the
                                                    realignment
commit pending across a loss of lock or signal      a target commit waits for the realignment, and its
                                                    format starts at the lane that the realignment reports
commit pending at frame lock, or requested between  the commit waits for the realignment and applies at the
lock and the realignment                            first boundary of the realigned counter
realignment in the clock of a boundary block while  the commit is not due at that block, and it applies at
the frame is held after lock                        the first boundary of the realigned counter
commit pending at a loss of signal, or requested    the commit waits until the sequencer enters SEQ_TRACK
during it                                           or the hold ends at a realignment, and applies at the
                                                    first boundary after that clock
frame lock lost during the hold after a loss        the hold stays until the realignment after the next lock
COMMIT with CANCEL set while the frame is held      the pending commit is dropped, and the hold stays
LOCK or LOS_SET in the clock a hold ends            the hold stays set
format commit during a false-lock search            the W_f sums restart at the first pair of the new format
                                                    and the search goes on in that format (section 10.2 of
                                                    the microarchitecture)
format commit within an SNR window                  the window restarts at the first block of the new format
                                                    and its old-format symbols are left out
==================================================  ===========================================================

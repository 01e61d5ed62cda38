.. ============================================================================
.. layout.rst: place and route of the layout build
.. ============================================================================

===================
Wainscot-PDM Layout
===================

The layout build (``S = 4``, ``T = 7``) is laid out on ASAP7 at 600 MHz
unit by unit, because a run of the whole block did not finish within an
hour on eight cores (it stopped in clock tree synthesis after 109
minutes). Each of the eleven units is synthesized alone as the top at the
slow corner, and the stock OpenROAD flow scripts place and route that
netlist with one configuration and one set of constraints for every unit.
Timing is signed off at the slow (WC) and fast (BC) corners of the
platform after the final extraction, at the clock period of 1667 ps with
a setup clock uncertainty of 50 ps for jitter. The built clock tree and
the extracted wires take the place of the 150 ps setup margin of
synthesis. The tools of each step are named in the team tools document.

Because the units are laid out apart, each unit is made to meet a budget
at its ports that holds when the units are put together. Every unit
output comes straight from a register, every unit's clock tree is built
to one insertion-delay target, and the port delays carry the
clock-to-output of the unit beyond the port, the wire between the units
and an allowance for the skew between their trees (section 2). The
assembled slice is not timed as a whole (section 1.3).

1 Flow
======

1.1 Targets
-----------

The steps of the layout are given in the following table. ``make pnr``
is the whole check of the layout. It lays out every unit in the order of
section 1.2 and reads the reports of all of them, checks that the slice
top is wiring and that every unit output comes from a register, proves
every routed unit equal to its RTL and runs the netlist simulation. It
fails unless every unit is clean and every step passes. A unit whose flow
stops, or a step that fails, does not stop the units and steps after it,
and a unit's missing reports fail the report.

=======================  =====================================================
Target                   Step
=======================  =====================================================
``make pnr``             ``pnr-flow-U`` for every unit, then ``pnr-report``,
                         ``pnr-top``, ``pnr-equiv`` and ``gate-smoke``
``make pnr-flow-U``      synthesis of the unit ``U`` alone at the slow corner
                         into ``build/pnr/unit/U/syn``, then the stock flow
                         from that netlist (floorplan, placement, clock
                         tree, global and detailed routing, fill, final
                         extraction and GDS) in ``build/pnr/unit/U/flow``,
                         every stage anew
``make pnr-unit-U``      ``pnr-flow-U`` and the report of that unit alone
``make pnr-report``      ``pnr/layout_report.py`` over every unit, with the
                         figures of section 4
``make pnr-equiv``       equivalence of each routed unit with its RTL
                         (``make pnr-equiv-U`` for one unit), the carrier
                         recovery module by module (section 1.2)
``make pnr-synth``       synthesis of the whole layout build with the units
                         kept as modules, into ``build/pnr/syn``
``make pnr-top``         synthesis of the slice with every unit a black
                         box, into ``build/pnr/top``, ``pnr/top_check.py``
                         on that netlist (section 1.3), then
                         ``pnr-outputs``
``make pnr-outputs``     ``pnr/output_check.py`` on the netlist of every
                         unit synthesized alone (section 1.4)
``make gate-smoke``      top-level test ``smoke`` on the netlist of
                         ``pnr-synth``
=======================  =====================================================

The flow and the equivalence check take a lock of the layout
(``PNR_LOCK``), so that no two of them run at once, and each runs on
``PNR_CORES`` threads (4 by default). Synthesis of the whole slice takes
the lock that heavy runs share (``HEAVY_LOCK``). A unit synthesized alone
is light and takes no lock. An empty ``PNR_LOCK`` lets two runs of
``make pnr`` with different units share the machine. ``PNR_UNITS``
selects the units of ``make pnr``, ``make pnr-report`` and
``make pnr-equiv``.

1.2 Units
---------

The units are laid out in the order of the following table. Each is
synthesized with the parameters that it has.

=====================  =====  =====
Unit                   S      T
=====================  =====  =====
``wsc_dd_error``       4      --
``wsc_pilot``          4      --
``wsc_demap``          4      --
``wsc_freq_est``       4      --
``wsc_ingress``        4      --
``wsc_ctrl``           4      7
``wsc_blind_error``    4      --
``wsc_false_lock``     --     --
``wsc_butterfly``      4      7
``wsc_carrier``        4      --
``wsc_gradient``       4      7
=====================  =====  =====

The carrier recovery (``wsc_carrier``, about 342,000 cells) is too large
for one equivalence proof, which ran out of memory. Its modules
(``wsc_bps_rotate``, ``wsc_bps_distance``, ``wsc_bps_group_sum``,
``wsc_bps_short``, ``wsc_bps_window``, ``wsc_bps_argmin``,
``wsc_bps_unwrap`` and ``wsc_carrier_rotate``, ``PNR_KEEP_wsc_carrier``
in the Makefile) are therefore kept apart through synthesis, each with the
ports of its text and no logic passing its borders, and the flow lays the
unit out in its hierarchical mode (``OPENROAD_HIERARCHICAL = 1``), which
keeps those modules in the routed netlist. Layout adds ports to the kept
modules where it buffers across them, but it keeps every register of
synthesis. ``make pnr-equiv-wsc_carrier`` therefore proves the routed
netlist equal to the synthesized netlist of the unit register by register
(``layout``), and then the synthesized netlist, whose kept modules have
the ports of their text, equal to the RTL in nine proofs: the unit with
all eight modules as black boxes (``top``), the unit with one module in
place and the other seven as black boxes, once for each module but
``wsc_bps_rotate``, and ``wsc_bps_rotate`` alone
(``PNR_ALONE_wsc_carrier``), each variant that synthesis wrote of it
against its RTL as the top. With the eight rotations in place, the proof
from reset found no relation within its budget for the register bits that
synthesis merged in them, while each variant alone is proved in seconds. A
black box is compared at its pins, so the nine proofs together cover every
cell of the synthesized unit.

The control unit (``wsc_ctrl``) keeps no module apart but is proved in the
same two steps (``PNR_EQUIV_SPLIT_wsc_ctrl``): its routed netlist against
its synthesized netlist register by register, and the synthesized netlist
against the RTL. The proof of its routed netlist against the RTL from an
arbitrary power-up found no relation between their registers within 14
minutes, while each of the two steps passes within a minute.

The blind error unit (``wsc_blind_error``) keeps its four CORDICs
(``wsc_dpc_cordic``) and its four test-phase selects (``wsc_dpc_select``)
apart in the same way (``PNR_KEEP_wsc_blind_error``) and is laid out in
the hierarchical mode, because its RTL as a whole is over the size limit
of the equivalence check (section 4.3).

1.3 Slice top
-------------

The slice top is meant to hold no logic of its own. It connects the
eleven units to each other and to the ports, and wires ``rst_ni`` to
``pready_o``, which the interface defines as the hard reset. Its only other
statements are assertions, which are not synthesized, and two nets that
nothing reads (the reduction of the APB protection bits and the rotation
flag of the false-lock search), which synthesis removes. Laying out the
units then covers every cell of the layout build but the port buffer that
synthesis puts on ``pready_o`` (section 4.2). ``make pnr-top`` checks
this on the synthesized slice: it fails if the top module holds any cell
other than exactly one instance of each unit, then runs
``make pnr-outputs`` (section 1.4).

The assembled slice is not timed as a whole. The nets between units are
not laid out, and no path that crosses a unit boundary is timed from its
first register to its last. What is timed is each unit on its own: every
path inside it, and every path between a port and a register against the
port budget of section 2, at both corners and on its own built tree. The
budget is met across a boundary only as far as its parts hold, which are
not checked on an assembled slice: the wire between two units within its
allowance, and two trees built to the same target within the skew
allowance of each other.

1.4 Unit outputs
----------------

``pnr/output_check.py`` reads the netlist of every unit synthesized alone
and follows each bit of each output port back to its driver. A bit passes
when its driver is a flip-flop, straight or through single-input buffers
and inverters. ASAP7 flip-flops have only an inverted output (QN), so the
true value passes one inverter, and synthesis puts a buffer on a port.
A constant bit (a tie cell) has no path and passes. The check follows a
bit through the ports of kept modules. It names every other bit with its
file, port and driving cell, and it fails on such a bit, on a missing
netlist or library, and on any statement that it cannot read.

2 Constraints
=============

``pnr/wsc_slice.sdc`` holds the clocks, the clock tree target and the
port delays, in picoseconds, each with its reason. Synthesis and layout
read the same file. The clock ``clk`` on ``clk_i`` has a period of
1667 ps and a setup uncertainty of 50 ps for jitter, as has the virtual
clock ``clk_ports`` of the ports (section 2.2). Hold has no uncertainty,
because jitter does not move the single edge of a hold check.

2.1 Clock tree target
---------------------

The clock tree step of the flow takes no insertion-delay target: no
variable of the flow and no option of ``clock_tree_synthesis`` sets one.
``pnr/tree_latency.tcl`` therefore pads the built tree at its root. It
measures the mean late arrival of the clock at the register clock pins,
and puts clock buffers (``BUFx4``, about 32 ps each at the slow corner)
one at a time between ``clk_i`` and the root of the tree until that mean
reaches the target. It takes the last buffer out again if the mean was
closer to the target without it. The first buffer takes over the wire
from the port, which the port drove ideally, so it can add more than the
others. The script fails if the tree is already later than the target,
or if 64 buffers do not reach it.

The target is 400 ps at the slow corner for every unit. It lies above the
deepest tree that a unit had built without padding in the layout of the
revision before (337 ps), because a tree can be delayed but not
shortened. Two units then see the same clock edge within the skew
allowance.

2.2 Port budget
---------------

The port delays are made from the parts given in the following table.

=========================  ========  ========  ================================
Part                       Maximum   Minimum   Reason
=========================  ========  ========  ================================
clock-to-output            220       30        a register, the inverter of its
                                               QN and a port buffer; between
                                               them the hold repair pads an
                                               output path
wire between units         200       0         a buffered route of about
                                               350 um at the slow corner;
                                               abutting units at the minimum
skew allowance             60        60        step of the padding, unlike
                                               scaling of two trees between
                                               the corners, and the route of
                                               the slice clock to each unit
setup uncertainty          50        --        jitter
=========================  ========  ========  ================================

The delays of the ports follow from these parts as given in the following
table. An input arrives after the clock-to-output, the wire and the skew
of the unit beyond it. An output must leave within the clock-to-output.
The uncertainty is given back to the output, because the unit that
captures the path takes it already.

==================  ==========  ==========  =================================
Ports               Maximum     Minimum     Made of
==================  ==========  ==========  =================================
data inputs         480         -30         clock-to-output, wire and skew
``rst_ni``          480         -30         as the data inputs, from the
                                            clock tree on
outputs             1397        -30         period less uncertainty and
                                            clock-to-output; minus the
                                            minimum clock-to-output
==================  ==========  ==========  =================================

Until the clock tree is built, the port delays count from the virtual
clock ``clk_ports`` of the same period, which stands for the clock at the
registers, because synthesis counts a delay on the real clock from the
clock port, ahead of the tree that it foresees. Once the tree is padded,
``pnr/tree_latency.tcl`` moves every port delay to ``clk`` and counts it
from the clock pin of one register of the unit (``-reference_pin``), the
one whose late arrival is closest to the mean of the padded tree. Its
arrival at each corner stands for the target at that corner, so every
port check sees the tree of its own corner. The clock tree step writes
these delays into its SDC, which every later step reads.

The reset is left out of the SDC because its tree is unbuffered until
placement has run, and timing it before would send the repair after one
net with a fanout of every register. ``pnr/reset_delays.tcl`` adds its
delays as the first step of the clock tree stage. The constraints hold no
timing exception.

3 Settings
==========

``pnr/config.mk`` holds the settings of the flow, listed in the following
table. The design name is that of the unit, given by make. Other variables
keep the defaults of the flow and of the ASAP7 platform.

===========================  =======================  =========================
Variable                     Value                    Use
===========================  =======================  =========================
``CORNER``, ``CORNERS``      ``WC``, ``WC BC``        timing corners
``WC_LIB_FILES``             WC NLDM libraries        slow corner, RVT
``BC_LIB_FILES``             BC NLDM libraries        fast corner, RVT
``CORE_UTILIZATION``         60                       cell area in the core, %
``PLACE_DENSITY``            0.70                     target of placement
``TNS_END_PERCENT``          100                      every failing endpoint
                                                      is repaired
``SETUP_SLACK_MARGIN``       20                       setup margin of repair, ps
``HOLD_SLACK_MARGIN``        50                       hold margin of repair, ps
``SKIP_CTS_REPAIR_TIMING``   1                        repair of the clock tree
                                                      stage by the hook
``PRE_CTS_TCL``              ``reset_delays.tcl``     reset delays
``POST_CTS_TCL``             ``tree_latency.tcl``     padding to the target,
                                                      port delays, then the
                                                      repair
``POST_FINAL_REPORT_TCL``    ``corner_report.tcl``    figures per corner
``OPENROAD_HIERARCHICAL``    1, ``wsc_carrier`` and   kept modules, from the
                             ``wsc_blind_error``      Makefile
                             only (Makefile)
===========================  =======================  =========================

Setup is repaired to 20 ps because detailed routing took up to 1.6 ps
from the setup slack that the repair had left on the output paths of
``wsc_demap``. The repair of the clock tree stage has to see the ports
timed against the padded tree, so the flow's own repair of that stage is
skipped and ``pnr/tree_latency.tcl`` runs the same repair and detailed
placement after the padding and the port delays. ``pnr/port_slack.tcl``
writes the worst setup and hold slack of the paths from the inputs and to
the outputs at each corner into the log of the clock tree stage, on lines
that begin with ``ports``: after placement on ideal clocks (``placed``),
on the built tree before the padding (``tree``), with the port delays
counted from the reference register (``reference``) and after the repair
(``repaired``). The lines that begin with ``clock`` give the tree before
and after the padding and the reference register.

``pnr/corner_report.tcl`` runs after the final extraction. It writes the
cell count and area without fillers and taps, the worst and total
negative slack of setup and hold at each corner, the port slacks of each
corner, and the count of signal nets with two or more pins and no wire
into ``6_corners.rpt``, and the 20 worst endpoints and the worst path of
each corner and check into ``6_corners_paths.rpt``.

``pnr/layout_report.py`` reads, for every unit, that report, the router's
DRC report (``5_route_drc.rpt``, checked against the last violation count
of the router's log), the run time and peak memory that each stage log
of the flow ends with, and the clock lines of the clock tree stage. It
prints one line for each unit, then a table of the clock trees. It fails
on a missing report, log or section and on any line that it cannot read,
and it fails a unit on an unrouted net, a DRC violation or negative slack
at either corner.

4 Results
=========

4.1 Layout
----------

The figures of the units laid out with the constraints of section 2 are
given in the following table. ``wsc_ctrl`` and ``wsc_carrier`` were laid
out from the RTL of this revision by ``make pnr-unit-U``, beside other work
on the machine. The other nine units were laid out from the RTL of the
revision before, which is the same for them, as printed by
``make pnr-report`` after ``make pnr`` for eight units and
``make pnr-unit-wsc_gradient`` for ``wsc_gradient``, one at a time under
the layout lock.
Slacks are the worst of every endpoint after the final extraction, in
picoseconds, with the setup uncertainty of 50 ps, and ``Ports`` is the
worst setup or hold slack of the port paths at either corner. The run time
is the sum over the stages of the flow on 4 threads (3 for ``wsc_ctrl``
and ``wsc_gradient``), without the synthesis of the unit, and the memory is
the peak of any stage.

==================== ======= ======== ======== ======= ======== ======= ====== ==== ======== ======= =======
Unit                 Cells   Area um2 WC setup WC hold BC setup BC hold Ports  DRC  Unrouted Minutes Peak GB
==================== ======= ======== ======== ======= ======== ======= ====== ==== ======== ======= =======
``wsc_dd_error``     16,907  2,095.9  20.1     56.0    124.8    14.2    14.2   0    0        0.4     0.36
``wsc_pilot``        36,643  4,496.1  21.9     100.8   128.2    35.0    21.9   0    0        1.5     0.71
``wsc_demap``        27,497  3,772.7  19.1     97.2    124.2    37.3    19.1   0    0        0.8     0.50
``wsc_freq_est``     33,998  4,450.0  22.0     102.2   123.6    38.7    22.0   0    0        0.7     0.55
``wsc_ingress``      87,105  11,287.5 14.6     76.7    120.0    29.5    14.6   0    0        1.6     1.07
``wsc_ctrl``         86,356  11,992.6 -427.3   -27.5   -350.0   -42.4   -427.3 0    0        1.2     1.22
``wsc_blind_error``  83,489  11,039.9 23.1     93.6    125.9    32.9    23.1   0    0        1.9     1.09
``wsc_false_lock``   71,757  8,889.9  26.5     97.5    125.0    33.4    26.5   0    0        3.3     1.15
``wsc_butterfly``    261,910 33,510.1 15.6     93.1    125.1    24.3    15.6   0    0        8.4     2.90
``wsc_carrier``      348,531 41,948.1 10.1     81.3    117.7    24.2    10.1   0    0        10.3    4.02
``wsc_gradient``     419,640 54,263.3 13.8     70.4    122.9    20.2    13.8   0    0        14.7    5.09
==================== ======= ======== ======== ======= ======== ======= ====== ==== ======== ======= =======

Ten units meet both corners in setup and hold. Every unit is routed with
no DRC violation and no unrouted net. ``wsc_ctrl`` misses on its APB read
data ``prdata_o``: by up to 427.3 ps in setup at the slow corner and
350.0 ps at the fast corner, and by up to 27.5 ps and 42.4 ps in hold. The
20 worst endpoints that the report lists for each corner and check are all
bits of ``prdata_o``, and the total negative setup slack at the slow
corner is 13,792.2 ps. The worst setup at the slow corner starts at
``freq_word_i``, and the others at ``rst_ni``, which gates ``prdata_o``
and ``pslverr_o`` in hard reset (section 4.2). The same flow on the RTL of
the revision before, without that gate, gave 424.8, 345.3, 18.5 and
41.3 ps. The read
data of the fields of the other units passes from an input of the unit to
``prdata_o`` (section 4.2), and the port budget leaves no time for such a
path, since an input arrives 480 ps after the clock and an output must
leave within 220 ps of it.

The worst setup of the other units is that of their output paths at the
slow corner, which the repair holds near its setup margin of 20 ps while
the hold repair pads the same paths at the fast corner. ``wsc_carrier`` and
``wsc_blind_error`` were laid out with their modules kept (section 1.2).

The clock trees of the same runs are given in the following table: the
mean late arrival at the registers of the tree that the flow built, the
buffers added at its root, the mean after the padding, the range of the
late arrival over the registers, and the arrival of the reference
register at each corner, all in picoseconds.

==================== ====== ======= ====== =============== ====== ======
Unit                 Built  Buffers Padded WC range        Ref WC Ref BC
==================== ====== ======= ====== =============== ====== ======
``wsc_dd_error``     131.7  7       399.1  397.7 to 400.5  399.1  194.4
``wsc_pilot``        155.7  7       411.7  409.5 to 413.4  411.7  208.9
``wsc_demap``        167.1  6       401.8  400.4 to 403.0  401.8  199.1
``wsc_freq_est``     153.7  6       386.9  384.6 to 388.8  386.9  191.3
``wsc_ingress``      231.3  4       397.3  394.2 to 399.6  397.3  203.3
``wsc_ctrl``         229.2  4       392.8  388.6 to 396.3  392.8  203.9
``wsc_blind_error``  211.6  5       408.5  406.0 to 410.6  408.5  208.6
``wsc_false_lock``   193.4  5       393.5  389.8 to 395.6  393.5  198.8
``wsc_butterfly``    295.8  2       398.6  394.0 to 403.6  398.6  213.3
``wsc_carrier``      312.4  1       388.6  381.1 to 397.3  388.6  204.0
``wsc_gradient``     352.9  1       420.6  416.7 to 427.1  420.6  223.3
==================== ====== ======= ====== =============== ====== ======

Ten trees are padded to within 14 ps of the target, the step of one
buffer being 32 to 39 ps. ``wsc_gradient`` lies 20.6 ps above it, because
the tree that the flow built (352.9 ps) and the one buffer that takes over
the wire from the port already pass the target. The reference registers of
the eleven units lie within 33.7 ps of each other at the slow corner and
within 32.0 ps at the fast corner, inside the skew allowance of 60 ps. The
deepest tree built without padding is that of ``wsc_gradient``
(352.9 ps), above the 337 ps on which the target was set. The fast corner
is not padded to a target of its own.

4.2 Unit outputs
----------------

``make pnr-outputs`` on the netlists of the eleven units synthesized alone
from the RTL of this revision (``build/pnr/unit/U/syn/netlist.v``) finds
every output bit straight from a register or constant, but for the 32
bits of ``prdata_o`` and for ``pslverr_o`` of ``wsc_ctrl``, which it names
with their driving cells, and so fails. Of the 7,332 output bits of the
units, 7,287 come from a register and 12 are constant (two of
``wsc_pilot``, two of ``wsc_false_lock`` and eight of ``wsc_gradient``).

The APB slave decodes its response in the setup phase (section 8.3 of
the microarchitecture). ``pslverr_o`` and the fields that only a write of
the slave or a commit changes then come from registers. The status of
the other units (pilot status, frequency word, AGC gains, loss of signal,
false-lock busy flag and epoch) must be read as held in the access clock,
and it reaches the control unit as inputs in that clock, so these fields,
and the counters and flags that other blocks of the unit change at any
clock edge, pass through an AND-OR into ``prdata_o`` behind registered
selects. Both outputs are zero from the fall of ``rst_ni``, and an access
whose setup phase lies in the last clock of a reset completes in the first
clock after it. A register cleared by the reset cannot take that response,
so ``rst_ni`` gates both outputs at the last level. A read data and error
that come straight from a register would need the read timing, the reset
response or the wait states of the interface to change.

``pready_o`` is ``rst_ni`` by the definition of the interface. It is wired
at the slice top and is an output of no unit. Synthesis puts a port buffer
(BUFx2) on it, which is the one cell that ``make pnr-top`` finds in the top
(section 4.4).

4.3 Equivalence
---------------

``make pnr-equiv-U`` proves the routed netlist of a unit equal to the RTL
of that unit. The check compares every output bit over time in its
replace mode, in which the registers of the two designs need not pair one
to one and every power-up state of the netlist must act as some power-up
state of the RTL, and an unknown value in the RTL may take any value. A
black box is compared at its pins. The proofs of ``wsc_carrier`` against
its RTL start after both designs are held in reset, because from an
arbitrary power-up the check found no relation between their registers.
Every proof of ``wsc_carrier`` is held to 12 GB of memory and every proof
of ``wsc_blind_error`` to 13 GB. The proofs of ``wsc_ctrl`` and
``wsc_carrier`` ran on the RTL of this revision on 3 threads without the
layout lock, beside other work on the machine, and those of the other
units on the RTL of the revision before, which is the same for them, on
2 threads. The results are given in the following table.

=========================================  =================================
Proof                                      Result
=========================================  =================================
``wsc_dd_error``                           equivalent
``wsc_pilot``                              equivalent
``wsc_demap``                              equivalent
``wsc_freq_est``                           equivalent
``wsc_ingress``                            equivalent
``wsc_ctrl``, layout                       equivalent
``wsc_ctrl``, top                          equivalent
``wsc_false_lock``                         equivalent
``wsc_butterfly``                          equivalent
``wsc_gradient``                           equivalent
``wsc_carrier``, layout                    equivalent
``wsc_carrier``, top                       equivalent
``wsc_carrier``, ``wsc_bps_group_sum``     equivalent
``wsc_carrier``, ``wsc_bps_window``        equivalent
``wsc_carrier``, ``wsc_bps_argmin``        equivalent
``wsc_carrier``, ``wsc_bps_unwrap``        equivalent
``wsc_carrier``, ``wsc_carrier_rotate``    equivalent
``wsc_carrier``, ``wsc_bps_short``         equivalent
``wsc_carrier``, ``wsc_bps_distance``      equivalent
``wsc_carrier``, ``wsc_bps_rotate`` alone  equivalent, 8 variants
``wsc_blind_error``                        not run since its outputs changed
=========================================  =================================

The ten proofs of ``wsc_carrier`` took 163 s in all, the longest
``wsc_bps_distance`` (60.9 s, 9.2 GB), and each variant of
``wsc_bps_rotate`` alone 3.7 to 3.8 s on one thread. The two proofs of
``wsc_ctrl`` took 28 s. The proofs of ``wsc_blind_error`` were not run
since its outputs ``dpc_valid_o`` and ``pair_format_o`` began to leave
from registers. On the revision before that, its proofs below all gave
equivalent.

The RTL of ``wsc_blind_error`` as a whole elaborates to a design of
513,758,844 for the check, over its size limit of 268,435,456. Nearly all
of it comes from the test-phase table. Each of the four selects
(``wsc_dpc_select``) reads that table at its 20 copies of the table
address. Each read elaborates as two shifts, of 42,240 and of 5,280
bits, that take out a whole entry of 660 bits, although the select uses
33 of them. One select alone elaborates to 127,020,534, and the unit with
its selects as black boxes to 5,676,648. The unit is therefore proved in
parts. Its routed netlist is proved equal to its synthesized netlist
register by register (``layout``), and the synthesized netlist equal to the RTL with
both modules as black boxes (``top``) and with the four CORDICs in place.
The four selects in place would be over the limit again, so the select is
proved alone (``PNR_ALONE_wsc_blind_error`` in the Makefile): each
variant that synthesis wrote of it, one on this revision, is proved equal
to the RTL of ``wsc_dpc_select`` as the top. Its pins are compared in the
proof of the top, so these proofs cover every cell of the unit. On the
revision before, the proof of the select took 32.4 minutes with a peak of
11.9 GB.

4.4 Slice top and netlist simulation
------------------------------------

The slice top of this revision, synthesized with every unit a black box,
holds the eleven unit instances and one cell, the port buffer of
``pready_o`` (section 4.2), as ``pnr/top_check.py`` finds it in
``make pnr-top``, which therefore fails. ``op_applied`` comes from a
register of the control unit.

The top-level test ``smoke`` passed on the synthesized netlist of the
whole layout build of this revision, started in the team simulator from
unknown register values (``make gate-smoke``, beside other work). The model
compared 700 blocks in 805 clocks, and the assertion that the control
outputs (``out_valid_o``, the APB outputs and ``irq_o``) are known held
in every clock from the release of the reset on, and the APB response was
zero at every clock edge in reset and just after the fall of ``rst_ni``. The netlist runs with
zero delays and no timing checks.

.. ============================================================================
.. layout.rst: place and route of the layout build
.. ============================================================================

===================
Wainscot-PDM Layout
===================

The layout build (``S = 4``, ``T = 7``) is laid out on ASAP7 at 600 MHz
unit by unit. Each of the eleven units is synthesized alone as the top at
the slow corner, and the stock OpenROAD flow scripts place and route that
netlist with one configuration and one set of constraints for every unit.
Timing is signed off at the slow (WC) and fast (BC) corners of the
platform after the final extraction. ``tools/README.rst`` names the tool
that runs each step.

1 Flow
======

1.1 Targets
-----------

The steps of the layout are given in the following table. ``make pnr``
lays out every unit in the order of section 1.2, then reads the reports
of all of them, and fails unless every unit is clean. A unit whose flow
stops does not stop the units after it, and its missing reports fail the
report.

=======================  =====================================================
Target                   Step
=======================  =====================================================
``make pnr``             ``pnr-flow-U`` for every unit, then ``pnr-report``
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
                         (``make pnr-equiv-U`` for one unit)
``make pnr-synth``       synthesis of the whole layout build with the units
                         kept as modules, into ``build/pnr/syn``
``make pnr-top``         ``pnr/top_check.py`` on that netlist (section 1.3)
``make gate-smoke``      top-level test ``smoke`` on that netlist
=======================  =====================================================

The flow and the equivalence check take the lock ``/tmp/wsc_pnr.lock``,
so that no two of them run at once, and each runs on ``PNR_CORES`` threads
(4 by default). Synthesis of the whole slice takes ``/tmp/wsc_heavy.lock``,
which heavy runs share. A unit synthesized alone is light and takes no
lock. ``PNR_UNITS`` selects the units of ``make pnr``, ``make pnr-report``
and ``make pnr-equiv``.

1.2 Units
---------

The units are laid out in the order of the following table, smallest
first. Each is synthesized with the parameters that it has.

=====================  =====  =====
Unit                   S      T
=====================  =====  =====
``wsc_demap``          4      --
``wsc_blind_error``    4      --
``wsc_dd_error``       4      --
``wsc_false_lock``     --     --
``wsc_pilot``          4      --
``wsc_freq_est``       4      --
``wsc_ingress``        4      --
``wsc_ctrl``           4      7
``wsc_carrier``        4      --
``wsc_gradient``       4      7
``wsc_butterfly``      4      7
=====================  =====  =====

1.3 Slice top
-------------

The slice top holds no logic of its own. It connects the eleven units to
each other and to the ports. Its only other statements are assertions,
which are not synthesized, and two nets that nothing reads (the reduction
of the APB protection bits and the rotation flag of the false-lock
search), which synthesis removes. Laying out the units
therefore covers every cell of the layout build. ``make pnr-top`` checks
this on the synthesized slice: it fails if the top module holds any cell
other than exactly one instance of each unit.

The nets between units are not laid out, and no path across two units is
timed as a whole. Each unit meets the port delays of section 2 on its own
side of the boundary.

2 Constraints
=============

``pnr/wsc_slice.sdc`` holds the clocks and the port delays, in picoseconds.
Synthesis and layout read the same file. The delays are given in the
following table.

==================  ==========  ==========  ===================================
Ports               Maximum     Minimum     Note
==================  ==========  ==========  ===================================
``clk_i``           --          --          clock ``clk``, period 1667 ps
data inputs         400         50          every input but clock and reset
outputs             400         50          every output
``rst_ni``          400         50          from the clock tree on
==================  ==========  ==========  ===================================

Every port delay counts from the virtual clock ``clk_ports`` of the same
period, which stands for the clock at the registers beyond the port. While
the clocks are ideal its latency is zero, as is that of ``clk``. Once the
clock tree is built, ``pnr/tree_latency.tcl`` gives ``clk_ports`` a source
latency equal to the mean arrival of the tree at the register clock pins,
the late arrival (slow corner) as its maximum and the early arrival (fast
corner) as its minimum. A network latency would be dropped once the clocks
are propagated, so the latency is a source latency. The clock tree stage
writes it into its SDC, which every later step reads.

One latency serves both corners, so each check takes the pessimistic one
of the two. The port paths are thus pessimistic by the difference of the
tree latency between the corners in the hold of the inputs and the setup
of the outputs at the slow corner, and in the hold of the outputs at the
fast corner. The other port checks see the tree of their own corner.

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
``HOLD_SLACK_MARGIN``        5                        hold margin of repair, ps
``SKIP_CTS_REPAIR_TIMING``   1                        repair of the clock tree
                                                      stage by the hook
``PRE_CTS_TCL``              ``reset_delays.tcl``     reset delays
``POST_CTS_TCL``             ``tree_latency.tcl``     port clock latency, then
                                                      the repair
``POST_FINAL_REPORT_TCL``    ``corner_report.tcl``    figures per corner
===========================  =======================  =========================

The repair of the clock tree stage has to see the ports timed against the
built tree, so the flow's own repair of that stage is skipped and
``pnr/tree_latency.tcl`` runs the same repair and detailed placement after
setting the latency. ``pnr/port_slack.tcl`` writes the worst setup and hold
slack of the paths from the inputs and to the outputs at each corner into
the log of the clock tree stage, on lines that begin with ``ports``: after
placement on ideal clocks (``placed``), on the built tree before the port
latency is set (``tree``), after it is set (``latency``) and after the
repair (``repaired``).

``pnr/corner_report.tcl`` runs after the final extraction. It writes the
cell count and area without fillers and taps, the worst and total
negative slack of setup and hold at each corner, the port slacks of each
corner, and the count of signal nets with two or more pins and no wire
into ``6_corners.rpt``, and the 20 worst endpoints and the worst path of
each corner and check into ``6_corners_paths.rpt``.

``pnr/layout_report.py`` reads, for every unit, that report, the router's
DRC report (``5_route_drc.rpt``, checked against the last violation count
of the router's log) and the run time and peak memory that each stage log
of the flow ends with. It prints one line for each unit. It fails on a
missing report, log or section and on any line that it cannot read, and it
fails a unit on an unrouted net, a DRC violation or negative slack at
either corner.

4 Results
=========

The figures of each unit laid out by ``make pnr`` on this revision of the
RTL are given in the following table. Slacks are the worst of every
endpoint after the final extraction, in picoseconds, and ``ports`` is the
worst setup or hold slack of the port paths at either corner. The run time
is the sum over the stages of the flow on 4 threads, without the synthesis
of the unit, and the memory is the peak of any stage.

=================== ======= ======== ======== ======= ======== ======= ====== ==== ======== ======= =======
Unit                Cells   Area um2 WC setup WC hold BC setup BC hold Ports  DRC  Unrouted Minutes Peak GB
=================== ======= ======== ======== ======= ======== ======= ====== ==== ======== ======= =======
``wsc_dd_error``    10,663  1,430.7  479.3    46.6    831.7    18.0    41.8   0    0        1.0     0.34
``wsc_pilot``       15,564  2,247.9  132.3    30.0    654.8    25.4    29.8   0    0        1.3     0.40
``wsc_demap``       19,473  2,654.6  214.7    47.8    895.8    27.5    35.0   0    0        2.5     0.44
``wsc_freq_est``    25,957  3,621.1  162.2    48.9    666.2    20.1    31.6   0    0        2.1     0.49
``wsc_ingress``     52,605  7,209.3  123.9    49.5    641.8    8.2     8.2    0    0        4.1     0.85
``wsc_ctrl``        54,490  7,634.7  62.2     38.3    435.3    2.3     2.3    0    0        3.3     0.92
``wsc_blind_error`` 56,573  7,621.7  70.0     44.9    608.9    3.8     3.8    0    0        6.1     0.87
``wsc_false_lock``  61,390  7,692.0  141.3    66.1    707.7    19.0    19.0   0    0        7.5     1.07
``wsc_butterfly``   128,517 17,680.5 43.6     52.5     568.3    -3.7    -3.7   0    0        6.6     1.88
=================== ======= ======== ======== ======= ======== ======= ====== ==== ======== ======= =======

Each of the eight smaller units is routed with no DRC violation, no
unrouted net and no negative setup or hold slack at either corner, and the
routed netlist of each was proved equal to its RTL by ``make pnr-equiv``.
``wsc_butterfly`` is routed with no DRC violation and no unrouted net, and
its routed netlist was proved equal to its RTL, but it misses hold at the fast corner by 3.7 ps on a path to an output. That
check is one of those that the single port latency makes pessimistic
(section 2), here by 108 ps, the difference of its tree latency between
the corners (246 and 138 ps). The repair of the clock tree stage had left
it at 10.3 ps, and routing took the rest. ``wsc_carrier`` and
``wsc_gradient`` (269,025 and 292,141 cells in the synthesis of the whole
layout build) have not been laid out on this revision.

The proofs of ``make pnr-equiv`` are given in the following table, with
the run time of each on 4 threads and the peak memory of its largest
process.

===================  ===========  ==========  ========
Unit                 Result       Minutes     Peak GB
===================  ===========  ==========  ========
``wsc_dd_error``     equivalent   0.3         0.45
``wsc_pilot``        equivalent   0.7         0.59
``wsc_demap``        equivalent   0.9         0.79
``wsc_freq_est``     equivalent   1.0         1.20
``wsc_ingress``      equivalent   1.8         1.88
``wsc_ctrl``         equivalent   1.1         1.90
``wsc_blind_error``  equivalent   6.8         3.25
``wsc_false_lock``   equivalent   11.8        3.24
``wsc_butterfly``    equivalent   1.5         2.64
===================  ===========  ==========  ========

The port lines in the log of the clock tree stage show the effect of the
port clock, and their ranges over these eight units are given in the
following table (worst hold slack of the paths from the inputs, in ps).

==============================  ================  ================
Step                            WC                BC
==============================  ================  ================
placed, ideal clocks            52 to 153         55 to 90
built tree, no port latency     -150 to -55       -78 to -16
port latency set                -43 to 50         29 to 77
after the repair                17 to 59          56 to 96
routed                          47 to 122         73 to 115
==============================  ================  ================

On the built tree without the port latency, the registers see the clock
later by the latency of the tree (120 to 210 ps at the slow corner and 65
to 112 ps at the fast corner) while the inputs still count from the clock
at the port. With the port latency set, the fast corner is back near its
placed figures, and the slow corner is lower by the difference of the
corners (section 2). The same difference took the setup of the outputs of
``wsc_ctrl`` at the slow corner to -35.5 ps before the repair, which
brought it to 73.2 ps.

The slice top, synthesized with every unit a black box, holds exactly one
instance of each unit and no other cell (``make pnr-top``). The top-level
test ``smoke`` passes on the synthesized netlist of the whole layout build
started from unknown register values: 700 blocks were compared with the
model, and every control output was known from the release of the reset
on (``make gate-smoke``).

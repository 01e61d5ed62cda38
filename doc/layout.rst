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
no further margin, because the built clock tree and the extracted wires
take the place of the 150 ps setup margin of synthesis. The tools of each
step are named in the team tools document.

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
``make pnr-top``         synthesis of the slice with every unit a black
                         box, into ``build/pnr/top``, and
                         ``pnr/top_check.py`` on that netlist (section 1.3)
``make gate-smoke``      top-level test ``smoke`` on that netlist
=======================  =====================================================

The flow and the equivalence check take a lock of the layout
(``PNR_LOCK``), so that no two of them run at once, and each runs on
``PNR_CORES`` threads (4 by default). Synthesis of the whole slice takes
the lock that heavy runs share (``HEAVY_LOCK``). A unit synthesized alone
is light and takes no lock. An empty ``PNR_LOCK`` lets two runs of
``make pnr`` with different units share the machine. ``PNR_UNITS`` selects the units of ``make pnr``, ``make pnr-report``
and ``make pnr-equiv``.

1.2 Units
---------

The units are laid out in the order of the following table. Each is
synthesized with the parameters that it has.

=====================  =====  =====
Unit                   S      T
=====================  =====  =====
``wsc_dd_error``    17,175  2,042.1  338.4    67.7    880.3    41.1    41.1   0    0        0.4     0.39
``wsc_pilot``       16,710  2,382.0  117.5    67.3    659.6    41.9    41.9   0    0        0.4     0.41
``wsc_demap``       25,424  3,619.0  538.9    67.2    852.9    38.1    38.1   0    0        0.4     0.49
``wsc_freq_est``    27,992  3,777.1  162.2    77.3    671.9    42.4    42.4   0    0        1.0     0.49
``wsc_ingress``     87,054  11,277.6 169.7    78.7    635.2    27.6    27.6   0    0        1.8     1.08
``wsc_ctrl``        58,423  8,005.0  99.3     62.5    460.7    39.1    39.1   0    0        2.2     0.95
``wsc_blind_error`` 60,725  8,174.6  132.9    72.8    818.5    38.0    38.0   0    0        2.0     0.89
``wsc_false_lock``     --     --
``wsc_butterfly``   262,049 33,489.7 73.9     86.5    561.6    10.5    10.5   0    0        4.4     2.89
``wsc_carrier``     342,327 41,548.0 342.5    92.2    674.0    13.4    13.4   0    0        11.2    3.96
``wsc_gradient``    315,439 41,696.5 5.2      93.3    429.9    20.9    20.9   0    0        12.6    4.01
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
``HOLD_SLACK_MARGIN``        50                       hold margin of repair, ps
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
of the unit, and the memory is the peak of any stage. The units were laid
out by two runs of ``make pnr`` side by side, each with half of the units
and an empty ``PNR_LOCK``, beside other work on the machine, and the table
is the output of ``make pnr-report`` over all of them. The row of
``wsc_freq_est`` was measured again after the timing work on that unit, by
``make pnr-unit-wsc_freq_est PNR_CORES=2``, alone under the lock, so its
run time is on 2 threads.

=================== ======= ======== ======== ======= ======== ======= ====== ==== ======== ======= =======
Unit                Cells   Area um2 WC setup WC hold BC setup BC hold Ports  DRC  Unrouted Minutes Peak GB
=================== ======= ======== ======== ======= ======== ======= ====== ==== ======== ======= =======
``wsc_dd_error``    17,175  2,042.1  338.4    67.7    880.3    41.1    41.1   0    0        0.4     0.39
``wsc_pilot``       16,710  2,382.0  117.5    67.3    659.6    41.9    41.9   0    0        0.4     0.41
``wsc_demap``       25,424  3,619.0  538.9    67.2    852.9    38.1    38.1   0    0        0.4     0.49
``wsc_freq_est``    33,067  4,379.5  347.5    71.5    765.4    46.4    46.4   0    0        3.9     0.53
``wsc_ingress``     87,054  11,277.6 169.7    78.7    635.2    27.6    27.6   0    0        1.8     1.08
``wsc_ctrl``        58,423  8,005.0  99.3     62.5    460.7    39.1    39.1   0    0        2.2     0.95
``wsc_blind_error`` 60,725  8,174.6  132.9    72.8    818.5    38.0    38.0   0    0        2.0     0.89
``wsc_false_lock``  65,305  8,094.5  338.9    76.2    795.4    43.4    43.4   0    0        2.7     1.08
``wsc_butterfly``   262,049 33,489.7 73.9     86.5    561.6    10.5    10.5   0    0        4.4     2.89
``wsc_carrier``     342,327 41,548.0 342.5    92.2    674.0    13.4    13.4   0    0        11.2    3.96
``wsc_gradient``    315,439 41,696.5 5.2      93.3    429.9    20.9    20.9   0    0        12.6    4.01
=================== ======= ======== ======== ======= ======== ======= ====== ==== ======== ======= =======

Every unit is routed with no DRC violation, no unrouted net and no
negative setup or hold slack at either corner. The thinnest figures are
the setup of ``wsc_gradient`` at the slow corner (5.2 ps) and the hold of
the outputs of ``wsc_butterfly`` and ``wsc_carrier`` at the fast corner,
which the single port latency makes pessimistic by the difference of
their tree latency between the corners (about 140 ps, section 2). With a
hold margin of 20 ps in the repair, detailed routing had taken the output
hold of ``wsc_carrier`` at the fast corner from the 20 ps that the repair
left to -21.8 ps, so the margin is 50 ps.

``make pnr-equiv`` proves the routed netlist of each unit equal to the
RTL of that unit, with the stages of its synthesis as hints. The check
compares every output bit over time in its replace mode, in which the
registers of the two designs need not pair one to one and every power-up
state of the netlist must act as some power-up state of the RTL, and an
unknown value in the RTL may take any value. The proof of
``wsc_carrier`` starts after both designs are held in reset, because from
an arbitrary power-up the check found no relation between their
registers, and it is given 14 GB of memory where the others take 8. The
results are given in the following table, with the number of output bits
compared, the run time on 4 threads and the peak memory. Two proofs ran
at a time, beside other work on the machine. The proof of ``wsc_freq_est``
was run again on its new layout, by ``make pnr-equiv-wsc_freq_est
PNR_CORES=2``, so its run time is on 2 threads.

===================  ===========  ========  =======  =======
Unit                 Result       Outputs   Minutes  Peak GB
===================  ===========  ========  =======  =======
``wsc_dd_error``     equivalent   197       0.1      0.67
``wsc_pilot``        equivalent   321       0.3      0.77
``wsc_demap``        equivalent   306       0.3      1.08
``wsc_freq_est``     equivalent   26        0.6      1.39
``wsc_ingress``      equivalent   1,345     0.8      3.58
``wsc_ctrl``         equivalent   1,333     0.7      2.09
``wsc_blind_error``  equivalent   241       2.2      4.51
``wsc_false_lock``   equivalent   24        3.5      3.72
``wsc_butterfly``    equivalent   914       1.5      4.21
``wsc_gradient``     equivalent   708       3.0      4.93
``wsc_carrier``      no answer    --        86.1     13.10
===================  ===========  ========  =======  =======

The routed netlists of ten units are proved equal to their RTL. The proof
of ``wsc_carrier`` (342,327 cells) ended without an answer both times. From
an arbitrary power-up the check found no relation between the registers
after 46 minutes, and from its reset it ran out of its 14 GB of memory
after 86 minutes, so its routed netlist is not proved (a known issue).

The port lines in the log of the clock tree stage show the effect of the
port clock, and their ranges over the eleven units are given in the
following table (worst hold slack of the paths from the inputs, in ps).

==============================  ================  ================
Step                            WC                BC
==============================  ================  ================
placed, ideal clocks            55 to 179         55 to 116
built tree, no port latency     -187 to -44       -103 to -13
port latency set                -34 to 58         32 to 97
after the repair                53 to 156         74 to 165
routed                          86 to 213         85 to 192
==============================  ================  ================

On the built tree without the port latency, the registers see the clock
later by the latency of the tree (124 to 337 ps at the slow corner and 67
to 187 ps at the fast corner) while the inputs still count from the clock
at the port. With the port latency set, the fast corner is back near its
placed figures, and the slow corner is lower by the difference of the
corners (section 2), which the repair then covers.

The slice top, synthesized with every unit a black box, holds exactly one
instance of each unit and no other cell (``make pnr-top``).
The top-level test ``smoke`` passes on the synthesized netlist of the whole
layout build, started in the team simulator from unknown register values
(``make gate-smoke``). The model compared 700 blocks, and the assertion
that the control outputs (``out_valid_o``, the APB outputs and ``irq_o``)
are known held in every clock from the release of the reset on. The
netlist runs with zero delays and no timing checks.

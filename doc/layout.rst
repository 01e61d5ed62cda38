.. ============================================================================
.. layout.rst: place and route of the layout build
.. ============================================================================

===================
Wainscot-PDM Layout
===================

The layout build (``S = 4``, ``T = 7``) is laid out on ASAP7 as one block
at 600 MHz. Synthesis maps the RTL at the slow corner with the units kept
as modules, and the stock OpenROAD flow scripts place and route that
netlist. Timing is signed off at the slow (WC) and fast (BC) corners of
the platform after the final extraction. ``tools/README.rst`` names the
tool that runs each step.

1 Flow
======

The steps of the layout are given in the following table. ``make pnr``
runs the first three and fails unless the layout is clean. The other
targets run on their own.

=====================  =======================================================
Target                 Step
=====================  =======================================================
``make pnr-synth``     synthesis of the layout build at the slow corner, with
                       the constraints of section 2 and the units kept as
                       modules, into ``build/pnr/syn``
``make pnr-flow``      the stock flow from that netlist (floorplan,
                       placement, clock tree, global and detailed routing,
                       fill, final extraction and GDS) in ``build/pnr/flow``,
                       every stage anew
``make pnr-report``    ``pnr/layout_report.py`` reads the flow's reports and
                       prints the figures of section 4
``make pnr-equiv``     equivalence of the routed netlist with the RTL
``make gate-smoke``    top-level test ``smoke`` on the synthesized netlist
``make pnr-unit-U``    synthesis and layout of the unit ``U`` alone
=====================  =======================================================

Synthesis takes the lock ``/tmp/wsc_heavy.lock``, which heavy runs share,
and the flow takes ``/tmp/wsc_pnr.lock``, so that two layouts never run at
once. The flow runs on ``PNR_CORES`` threads (4 by default).

The block is laid out whole, not unit by unit, because placement at this
size (section 4) puts the whole flow near an hour on eight cores.
``make pnr-unit-U`` lays out the unit ``U`` alone from the same settings
and constraints, synthesized as the top at the same sizes, for the case
that the block has to be taken unit by unit.

2 Constraints
=============

``pnr/wsc_slice.sdc`` holds the clock and the port delays, in picoseconds.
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

The reset is left out of the SDC because its tree is unbuffered until
placement has run, and timing it before would send the repair after one
net with a fanout of 15,160 registers. ``pnr/reset_delays.tcl`` adds its
delays as the first step of the clock tree stage, whose SDC carries them
to routing and to the final report. The constraints hold no timing
exception.

3 Settings
==========

``pnr/config.mk`` holds the settings of the flow, listed in the following
table. Other variables keep the defaults of the flow and of the ASAP7
platform.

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
``PRE_CTS_TCL``              ``reset_delays.tcl``     reset delays
``POST_FINAL_REPORT_TCL``    ``corner_report.tcl``    figures per corner
===========================  =======================  =========================

``pnr/corner_report.tcl`` runs after the final extraction. It writes the
cell count and area without fillers and taps, the worst and total
negative slack of setup and hold at each corner, and the count of signal
nets with two or more pins and no wire into ``6_corners.rpt``, and the 20
worst endpoints and the worst path of each corner and check into
``6_corners_paths.rpt``. ``pnr/layout_report.py`` reads that report and the
router's DRC report (``5_route_drc.rpt``, checked against the last
violation count of the router's log). It fails on a missing report or
section and on any line that it cannot read, and it fails the layout on
an unrouted net, a DRC violation or negative slack at either corner.

4 Results
=========

The figures measured so far are given in the following table, with the
make target that measured each. Setup is timed at the slow corner (WC),
with ideal clocks before the clock tree and with the tree after it, on
the parasitics of placement.

=================================  ==========================================  ====================
Figure                             Measured                                    Make target
=================================  ==========================================  ====================
cells after synthesis              899,683, of them 105,069 registers          ``make pnr-synth``
cell area after synthesis          120,965 um2                                 ``make pnr-synth``
synthesis estimate of the layout   clock missed by 274 ps                      ``make pnr-synth``
synthesis timing report            worst slack -596 ps (gradient increment)    ``make pnr-synth``
floorplan, after repair            WNS -50 ps, TNS -80 ps                      ``make pnr-flow``
placement, after repair            WNS -436 ps, TNS -948 ns, 980,258           ``make pnr-flow``
                                   instances
global placement run time          20 minutes, peak 6.8 GB, 4 threads          ``make pnr-flow``
netlist simulation from unknown    ``smoke`` passes: 700 blocks compared,      ``make gate-smoke``
register values                    every control output known out of reset
clock tree stage, after setup      WNS -116 ps, TNS -30.7 ns, 1,410            ``make pnr-flow``
repair                             endpoints
clock tree stage, hold before      7,093 endpoints, worst -413 ps (inputs)     ``make pnr-flow``
repair
routed timing, DRC, unrouted nets  not measured, the run ended in the clock     ``make pnr``
                                   tree stage
equivalence of the routed netlist  not run                                     ``make pnr-equiv``
=================================  ==========================================  ====================

The first run of ``make pnr-flow`` on the present RTL did not reach
routing, so the layout is not signed off and the figures of the routed
block, the report of ``make pnr-report`` and the equivalence check are
still to come. The run shared the machine with other work and used 4
threads. It was ended from outside (signal 15) after 109 minutes, while
the memory of the machine was used up, in the hold repair of the clock
tree stage, which had taken 66 minutes and up to 10.4 GB. Its clock tree
has 104,963 sinks, 8 levels, a latency of 450 to 459 ps and a skew of
9 ps.

Before the repair of the clock tree stage, 8,243 endpoints missed the
clock at the slow corner, the worst by 457 ps at the products of the
gradient engine (``u_gradient/u_product``), behind the select of its
source (``u_gradient/source_dd_q``). The repair left 1,410 endpoints and
a worst slack of -116 ps, at the tap monitor of the control unit
(``u_ctrl/u_mon_taps``). These paths are for the RTL to mend, and the
clock stays at 1667 ps.

The hold repair of the same stage started from 7,093 failing endpoints,
the worst by 413 ps at the input registers of the ingress
(``u_ingress/sample_q``). The port delays count from the clock at the
port, while the registers see it 450 ps later behind the tree, so every
path from an input with a short minimum delay fails hold by about the
latency of the tree. The port delays have to count from the clock at the
registers (a virtual clock with the latency of the tree) before the
layout can close hold at the inputs.

The whole slice is over the equivalence checker's default limit on the
size of a flat design (175 million against 2^27), so ``make pnr-equiv``
allows 2^28. A trial of the same job on the synthesized netlist was
stopped before it ended, to leave memory to the layout, and gave no
answer.

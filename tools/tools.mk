# =============================================================================
# tools.mk: commands of the team simulator, synthesis and layout tools
# =============================================================================

# Simulator. It reports in Verilator's words, which the test runners read,
# and an $error or a failed assertion, after which it runs on, must still
# make its exit code 1.
TEAM_SIM_REPORTS = --messages verilator --error-exit 1
TEAM_SIM        ?= poppy sim $(TEAM_SIM_REPORTS)
TEAM_SIM_ELAB   ?= poppy elab
TEAM_SIM_SEED    = --seed
TEAM_SIM_TOP     = --top
TEAM_SIM_RANDOM  = --two-state=random:{seed} --two-state-module {dut}

# The C models as a shared library, named without its suffix. Given as C
# sources, they are compiled again in every run (about 6 s of CPU time),
# and the batch mode compiles every row apart once foreign code is called.
TEAM_SIM_LIB     = -sv_lib

# Elaboration check: no latch, loop, undriven or multiply driven net
TEAM_ELAB       ?= gatesyn lint --rules chip --no-latches

# Synthesis, layout and equivalence
TEAM_SYNTH      ?= gatesyn
TEAM_PNR        ?= laypnr
TEAM_EQUIV      ?= eqcheck

# A missing team tool fails the run
.PHONY: check-team-tools
check-team-tools:
	@for tool in poppy gatesyn; do \
	  command -v $$tool >/dev/null 2>&1 || { echo "missing tool: $$tool" >&2; exit 1; }; \
	done

# Synthesis at the ASAP7 slow corner, by tools/synth.tcl with the words
# output folder, top, S, T, constraints, file list and threads
ASAP7_LIB_DIR   ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_SLOW_LIBS := AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
                   OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
                   SIMPLE_RVT_SS_nldm_211120.lib.gz
TEAM_SYNTH_LIBS  = $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_,$(ASAP7_SLOW_LIBS))
TEAM_SYNTH_RUN   = $(TEAM_SYNTH) tools/synth.tcl

# Timing, worst path and cells per unit of a synthesis log
TEAM_SYNTH_SUMMARY = python3 tools/synth_report.py

# -----------------------------------------------------------------------------
# Layout build
# -----------------------------------------------------------------------------

# Synthesis of the layout netlist by tools/layout_synth.tcl, with the words
# output folder, top, S, T, constraints, file list, threads and platform
# folder; the stages it writes guide the equivalence check
TEAM_LAYOUT_SYNTH  = $(TEAM_SYNTH) tools/layout_synth.tcl

# The modules that a unit keeps apart for its proof, each with the ports of
# its text, as a prefix of that command
TEAM_LAYOUT_KEEP   = env LAYOUT_KEEP_MODULES="$(1)"

# The same for the slice alone, with the units of PNR_ALL_UNITS as black
# boxes
TEAM_LAYOUT_TOP_SYNTH = env LAYOUT_BLACKBOXES="$(PNR_ALL_UNITS)" $(TEAM_LAYOUT_SYNTH)
ASAP7_PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7

# The stock flow runs the router as its OpenROAD
TEAM_FLOW_VARS     = OPENROAD_EXE=$(shell command -v $(TEAM_PNR))

# Equivalence of the routed netlist against the reference of the RTL, by
# tools/equiv.sh with the words work folder, netlist, stages folder, S, T,
# file list and threads; the liberty files follow. EQUIV_BOXES names the
# kept modules that both sides take as black boxes.
TEAM_EQUIV_RUN     = sh tools/equiv.sh

# The routed netlist against the synthesized one, register by register, by
# tools/equiv_netlists.sh with the words work folder, routed netlist,
# synthesized netlist, top and threads; the liberty files follow
TEAM_EQUIV_NETLISTS = sh tools/equiv_netlists.sh

# Each variant of a kept module proved alone against the RTL of the module,
# by tools/equiv_alone.sh with the words work folder, netlist, module, file
# list and threads; the liberty files follow
TEAM_EQUIV_ALONE   = sh tools/equiv_alone.sh

# Netlist simulation with the ASAP7 cell models, timing checks off
ASAP7_CELL_MODELS  = $(wildcard $(ASAP7_PLATFORM_DIR)/verilog/stdcell/*RVT*.v) \
                     $(ASAP7_PLATFORM_DIR)/verilog/stdcell/empty.v
TEAM_GATE_SIM      = $(TEAM_SIM) -nospecify

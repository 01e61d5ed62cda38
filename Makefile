# =============================================================================
# Makefile: lint, test, elaboration, proofs and mutants of the slice
# =============================================================================

include tools/tools.mk

BUILD        ?= build
JOBS         ?= $(shell nproc)
PYTHON       ?= python3
CC           ?= gcc
VERILATOR    ?= verilator
VERILATOR_COV ?= verilator_coverage
SLANG        ?= slang

# Product and layout builds
BUILDS         := product layout
S_product      := 16
T_product      := 11
S_layout       := 4
T_layout       := 7

RTL_F          := rtl/wsc_slice.f
RTL_SRC        := $(shell grep -v '^+' $(RTL_F))
WAIVERS        := rtl/lint/waivers.vlt

# =============================================================================
# C models
# =============================================================================

CFLAGS       := -std=c99 -O2 -fPIC -Wall -Wextra -Werror
MODEL_SRC    := $(filter-out dv/model/test_model.c,$(wildcard dv/model/*.c))
CHAN_SRC     := $(filter-out dv/chan/test_chan.c,$(wildcard dv/chan/*.c))
ALGO_SRC     := $(filter-out dv/algo/run_algo.c,$(wildcard dv/algo/*.c))
DPI_SRC      := $(MODEL_SRC) $(CHAN_SRC) $(ALGO_SRC)
DPI_OBJ      := $(patsubst dv/%.c,$(BUILD)/obj/%.o,$(DPI_SRC))
DPI_INC      := -Idv/model -Idv/chan -Idv/algo -I$(dir $(shell command -v $(VERILATOR)))../share/verilator/include/vltstd

$(BUILD)/obj/%.o: dv/%.c $(wildcard dv/*/*.h)
	@mkdir -p $(dir $@)
	$(CC) $(CFLAGS) $(DPI_INC) -c $< -o $@

# The same objects, linked once into the library that the team simulator
# loads, so that it does not compile the models again for every test
DPI_LIB      := $(BUILD)/lib/libwsc_models.so
TEAM_MODELS  := $(TEAM_SIM_LIB) $(abspath $(basename $(DPI_LIB)))

$(DPI_LIB): $(DPI_OBJ)
	@mkdir -p $(dir $@)
	$(CC) -shared $^ -o $@ -lm

$(BUILD)/bin/test_model: dv/model/test_model.c $(patsubst dv/%.c,$(BUILD)/obj/%.o,$(MODEL_SRC))
	@mkdir -p $(dir $@)
	$(CC) $(CFLAGS) $(DPI_INC) $^ -o $@ -lm

$(BUILD)/bin/test_chan: dv/chan/test_chan.c $(patsubst dv/%.c,$(BUILD)/obj/%.o,$(CHAN_SRC))
	@mkdir -p $(dir $@)
	$(CC) $(CFLAGS) $(DPI_INC) $^ -o $@ -lm

$(BUILD)/bin/test_freq: dv/unit/freq/test_freq.c $(patsubst dv/%.c,$(BUILD)/obj/%.o,$(MODEL_SRC))
	@mkdir -p $(dir $@)
	$(CC) $(CFLAGS) $(DPI_INC) $^ -o $@ -lm

$(BUILD)/bin/run_algo: dv/algo/run_algo.c $(patsubst dv/%.c,$(BUILD)/obj/%.o,$(CHAN_SRC) $(ALGO_SRC))
	@mkdir -p $(dir $@)
	$(CC) $(CFLAGS) $(DPI_INC) $^ -o $@ -lm

# =============================================================================
# Lint and elaboration
# =============================================================================

.PHONY: ci lint elab test sim-build test-verilator test-team regress coverage formal mutants \
        mutant-proofs clean gain-sweep algo-acquire algo-acquire-qam64 acquire acquire-qam64 \
        accuracy tracking monitor-accuracy monitors-long leak-sweep leak-sweep-qam64 leak-rules-qam64 dpc-false-lock phase-alarm \
        durations

# The targets of make ci run one after another, each with all the jobs, and
# each prints a line with its wall and CPU time. Every target runs, and the
# run fails if any of them failed.
CI_TARGETS   := lint elab test-models sim-build test-verilator test-team coverage formal \
                mutants mutant-proofs
TIMED        := $(PYTHON) dv/bin/timed.py

ci:
	@status=0; for target in $(CI_TARGETS); do \
	  $(TIMED) $$target $(MAKE) --no-print-directory $$target || status=1; \
	done; exit $$status

lint: $(addprefix lint-,$(BUILDS))

lint-%:
	$(VERILATOR) --lint-only -Wall $(WAIVERS) -f $(RTL_F) --top-module wsc_slice -GS=$(S_$*) -GT=$(T_$*)
	$(SLANG) -f $(RTL_F) --top wsc_slice -G S=$(S_$*) -G T=$(T_$*) -Werror --quiet

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	$(TEAM_ELAB) --top wsc_slice -f $(RTL_F) -G S=$(S_$*) -G T=$(T_$*)

# =============================================================================
# Simulation builds
# =============================================================================

# The slow files hold the constructors and the settling at time 0, which run
# once, so they are compiled without optimization, as is the bench's initial
# process (dv/common/verilator_root.mk). The number of output groups is
# fixed: by default it follows the job count, and on two cores the two
# groups of the product build need several GB of memory each. Verilator's
# run-time library is compiled once for every bench, by the same file.
VL_FLAGS     := --binary --assert --timing -Wno-fatal -Wno-lint -Wno-style \
                --x-assign unique --x-initial unique --coverage-line --coverage-user \
                dv/coverage/coverage.vlt \
                --build-jobs $(JOBS) --output-split 4000 --output-split-cfuncs 400 \
                --output-groups 16 -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_GLOBAL=-O1 \
                -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS '-f $(abspath dv/common/verilator_root.mk)' \
                -MAKEFLAGS VL_RUNTIME_DIR=$(abspath $(BUILD))/vl/runtime \
                -LDFLAGS -lm
TB_F         := dv/tb/tb.f
COMMON_TB    := $(wildcard dv/common/*) dv/coverage/coverage.vlt
ADAPT_F      := dv/unit/adapt/tb_adapt.f
CARRIER_F    := dv/unit/carrier/tb_carrier.f
PILOT_F      := dv/unit/pilot/tb_pilot.f
FREQ_F       := dv/unit/freq/tb_freq.f
EVENTS_F     := dv/unit/events/tb_events.f
MON_F        := dv/unit/mon/tb_mon.f
TRACK_F      := rtl/track/wsc_track.f
CHECKERS     := $(wildcard dv/formal/*_checker.sv dv/formal/*_bind.sv)

# Top-level testbench, one binary per build
$(BUILD)/vl/top-%/Vtb_top: $(RTL_SRC) $(wildcard dv/tb/*) $(COMMON_TB) $(CHECKERS) $(DPI_OBJ)
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VL_FLAGS) -f $(RTL_F) -f $(TB_F) $(abspath $(DPI_OBJ)) \
	  --top-module tb_top -GS=$(S_$*) -GT=$(T_$*) -Mdir $(dir $@) -o Vtb_top

# Unit testbenches
$(BUILD)/vl/adapt-%/Vtb_adapt: $(RTL_SRC) $(wildcard dv/unit/adapt/*) $(COMMON_TB) $(CHECKERS) $(DPI_OBJ)
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VL_FLAGS) -f $(RTL_F) -f $(ADAPT_F) $(abspath $(DPI_OBJ)) \
	  --top-module tb_adapt -GS=$(S_$*) -GT=$(T_$*) -Mdir $(dir $@) -o Vtb_adapt

$(BUILD)/vl/carrier-%/Vtb_carrier: $(RTL_SRC) $(wildcard dv/unit/carrier/*) $(COMMON_TB) $(DPI_OBJ)
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VL_FLAGS) -f $(RTL_F) -f $(CARRIER_F) $(abspath $(DPI_OBJ)) \
	  --top-module tb_carrier -GS=$(S_$*) -Mdir $(dir $@) -o Vtb_carrier

$(BUILD)/vl/pilot-%/Vtb_pilot: $(RTL_SRC) $(wildcard dv/unit/pilot/*) $(COMMON_TB) $(DPI_OBJ)
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VL_FLAGS) -f $(RTL_F) -f $(PILOT_F) $(abspath $(DPI_OBJ)) \
	  --top-module tb_pilot -GS=$(S_$*) -GT=$(T_$*) -Mdir $(dir $@) -o Vtb_pilot

$(BUILD)/vl/freq-%/Vtb_freq: $(RTL_SRC) $(wildcard dv/unit/freq/*) $(COMMON_TB) $(DPI_OBJ)
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VL_FLAGS) -f $(TRACK_F) -f $(FREQ_F) $(abspath $(DPI_OBJ)) \
	  --top-module tb_freq -GS=$(S_$*) -GT=$(T_$*) -Mdir $(dir $@) -o Vtb_freq

# The events bench uses neither S nor T, so Verilator writes the same model
# for both builds. It is compiled once, and each build names it by a link.
$(BUILD)/vl/events/Vtb_events: $(RTL_SRC) $(wildcard dv/unit/events/*) $(COMMON_TB)
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VL_FLAGS) -f $(RTL_F) -f $(EVENTS_F) \
	  --top-module tb_events -Mdir $(dir $@) -o Vtb_events

$(BUILD)/vl/events-%/Vtb_events: $(BUILD)/vl/events/Vtb_events
	@mkdir -p $(dir $@)
	ln -sf ../events/Vtb_events $@

$(BUILD)/vl/mon-%/Vtb_mon: $(RTL_SRC) $(wildcard dv/unit/mon/*) $(COMMON_TB) $(DPI_OBJ)
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VL_FLAGS) -f $(RTL_F) -f $(MON_F) $(abspath $(DPI_OBJ)) \
	  --top-module tb_mon -GS=$(S_$*) -GT=$(T_$*) -Mdir $(dir $@) -o Vtb_mon

# The top-level binaries, the longest builds, come first
VL_BINS := $(foreach b,$(BUILDS),$(BUILD)/vl/top-$(b)/Vtb_top) \
           $(foreach b,$(BUILDS),$(BUILD)/vl/adapt-$(b)/Vtb_adapt \
             $(BUILD)/vl/carrier-$(b)/Vtb_carrier $(BUILD)/vl/pilot-$(b)/Vtb_pilot \
             $(BUILD)/vl/freq-$(b)/Vtb_freq $(BUILD)/vl/events-$(b)/Vtb_events \
             $(BUILD)/vl/mon-$(b)/Vtb_mon)

# =============================================================================
# Tests
# =============================================================================

TEST_LISTS   := dv/tests/top.list dv/tests/unit.list
LONG_LIST    := dv/tests/long.list
TEAM_SUBSET  := dv/tests/team_product.list
DURATIONS    := dv/tests/durations.list
RUN_TESTS    := $(PYTHON) dv/bin/run_tests.py --build $(BUILD) --jobs $(JOBS) \
                --known dv/tests/known_issues.list --durations $(DURATIONS)
COV_DIR      := $(BUILD)/coverage
VL_DONE      := $(COV_DIR)/tests.done
TEAM_RUN     := $(RUN_TESTS) --sim team --team-cmd='$(TEAM_SIM)' \
                --team-top='$(TEAM_SIM_TOP)' --team-seed='$(TEAM_SIM_SEED)' \
                --team-random='$(TEAM_SIM_RANDOM)' --team-models='$(TEAM_MODELS)'

sim-build: $(VL_BINS) $(DPI_LIB)

# The Verilator runs write the coverage data that make coverage merges. They
# run again only when a binary, a test list or the known-issues list changed.
$(VL_DONE): $(VL_BINS) $(TEST_LISTS) dv/tests/known_issues.list
	@rm -f $@
	$(RUN_TESTS) --sim verilator --list $(TEST_LISTS) --coverage $(COV_DIR)/data
	@touch $@

test-verilator: $(VL_DONE)

# Every test of the layout build, and the tests of the product build that
# the subset names, in the team simulator
test-team: $(DPI_LIB)
	$(TEAM_RUN) --list $(TEST_LISTS) --subset $(TEAM_SUBSET)

test: test-models test-verilator test-team

# Every test of the lists in both simulators, with the product-build tests
# that the subset of CI leaves out and the long tests
regress: test-models $(VL_DONE) $(DPI_LIB)
	$(RUN_TESTS) --sim verilator --list $(LONG_LIST)
	$(TEAM_RUN) --list $(TEST_LISTS) $(LONG_LIST)

# Run times of the last runs in each simulator, which order the next ones
# longest first
DURATION_LOGS = $(wildcard $(BUILD)/logs/verilator/durations.txt $(BUILD)/logs/team/durations.txt)

durations:
	@test -n "$(DURATION_LOGS)" || { echo "no run times in $(BUILD)/logs" >&2; exit 1; }
	@{ echo "# Generated by make durations from the run times of the last test runs"; \
	  echo "# ($(notdir $(patsubst %/durations.txt,%,$(DURATION_LOGS)))); it only orders the runs, longest first"; \
	  cat $(DURATION_LOGS); } > $(DURATIONS)

# =============================================================================
# Coverage
# =============================================================================

COV_LINE_MIN   := 90
COV_BRANCH_MIN := 90

.PHONY: $(addprefix coverage-,$(BUILDS))

coverage: $(addprefix coverage-,$(BUILDS))

# Only the data of the runs that passed is merged, as the runner's manifest
# lists them, and the check holds the merged file to that list
$(addprefix coverage-,$(BUILDS)): coverage-%: $(VL_DONE)
	@rm -rf $(COV_DIR)/$* $(COV_DIR)/$*.dat $(COV_DIR)/$*.inputs
	$(PYTHON) dv/bin/coverage_check.py --build $* --manifest $(COV_DIR)/data/manifest.txt \
	  --lists $(TEST_LISTS) --passing > $(COV_DIR)/$*.inputs
	$(VERILATOR_COV) --write $(COV_DIR)/$*.dat $$(cat $(COV_DIR)/$*.inputs)
	$(VERILATOR_COV) --annotate $(COV_DIR)/$* --annotate-min 1 $(COV_DIR)/$*.dat > /dev/null
	$(PYTHON) dv/bin/coverage_check.py --build $* --manifest $(COV_DIR)/data/manifest.txt \
	  --lists $(TEST_LISTS) --inputs $(COV_DIR)/$*.inputs --data $(COV_DIR)/$*.dat \
	  --exclusions dv/coverage/exclusions.list --plan doc/verification.rst \
	  --known dv/tests/known_issues.list --line-min $(COV_LINE_MIN) --branch-min $(COV_BRANCH_MIN)

# Stable gain per mode and acquisition from the centre tap in the
# double-precision model, outside CI (about 15 minutes at JOBS=3)
gain-sweep: $(BUILD)/bin/run_algo
	sh dv/algo/gain_sweep.sh $(BUILD)/bin/run_algo $(JOBS)

# Expected readings of the monitors on the emulated channel
monitor-accuracy:
	$(PYTHON) dv/algo/monitor_accuracy.py

# Acquisition, out-of-band rest of the taps and centre-tap ratio of the
# double-precision model for each ADAPT.LEAK, both sizes, and with the
# endless rotation from symbol 50,000 on, outside CI
LEAK_VALUES  := 0 9 10 11

leak-sweep: $(BUILD)/bin/run_algo
	for leak in $(LEAK_VALUES); do \
	  $(PYTHON) dv/algo/acquire_algo.py --binary $(BUILD)/bin/run_algo --jobs $(JOBS) --mu-cma 9 \
	    --leak $$leak | tail -n 4; \
	  $(PYTHON) dv/algo/acquire_algo.py --binary $(BUILD)/bin/run_algo --jobs $(JOBS) --mu-cma 9 \
	    --leak $$leak --channels 40 --symbols-per-clock 4 --taps 7 | tail -n 4; \
	  $(PYTHON) dv/algo/acquire_algo.py --binary $(BUILD)/bin/run_algo --jobs $(JOBS) --mu-cma 9 \
	    --leak $$leak --channels 30 --rotation 5e5 --symbols 250000 | tail -n 4; \
	done

# The same acquisition of 64-QAM without offset, both sizes, outside CI
# (about 5 minutes at JOBS=2)
LEAK_VALUES_QAM64 := 0 9 10 11

leak-sweep-qam64: $(BUILD)/bin/run_algo
	for leak in $(LEAK_VALUES_QAM64); do \
	  $(ACQ64) --mu-cma 9 --leak $$leak | tail -n 4; \
	  $(ACQ64) --mu-cma 9 --leak $$leak --channels 40 --symbols-per-clock 4 --taps 7 | tail -n 4; \
	done

# The other leakage rules of the double-precision model on the same 64-QAM
# channels at S = 16: every tap, the second and the fourth difference, the
# leakage in MDDA alone and the leakage that follows the gain shift of the
# mode, outside CI (about 5 minutes at JOBS=2)
leak-rules-qam64: $(BUILD)/bin/run_algo
	$(ACQ64) --mu-cma 9 --leak 13 --set leak_rule=1 | tail -n 4
	$(ACQ64) --mu-cma 9 --leak 13 --set leak_rule=2 | tail -n 4
	$(ACQ64) --mu-cma 9 --leak 11 --set leak_rule=3 | tail -n 4
	$(ACQ64) --mu-cma 9 --leak 13 --set leak_rule=3 | tail -n 4
	$(ACQ64) --mu-cma 9 --leak 13 --set leak_rule=1 --set leak_blind=0 | tail -n 4
	$(ACQ64) --mu-cma 9 --leak 13 --set leak_rule=1 --set leak_follow=1 | tail -n 4

# Static DPC false locks of the double-precision model: mean DPC error
# against the differential phase, its zero crossings and staged starts,
# outside CI (about 20 minutes at JOBS=3)
dpc-false-lock: $(BUILD)/bin/run_algo
	$(PYTHON) dv/algo/dpc_false_lock.py --binary $(BUILD)/bin/run_algo --jobs $(JOBS)

algo-acquire: $(BUILD)/bin/run_algo
	$(PYTHON) dv/algo/acquire_algo.py --binary $(BUILD)/bin/run_algo --jobs $(JOBS) --mu-cma 10
	$(PYTHON) dv/algo/acquire_algo.py --binary $(BUILD)/bin/run_algo --jobs $(JOBS) --mu-cma 9

# 64-QAM at its own SNR without offset. MU_CMA 9 is the reset value, which
# 64-QAM takes as 10; MU_CMA 8 gives its blind loops the gain of 9, once with
# the frequency loop and once without it
ACQ64 := $(PYTHON) dv/algo/acquire_algo.py --binary $(BUILD)/bin/run_algo --jobs $(JOBS) \
         --format 64qam --offset-mhz 0

algo-acquire-qam64: $(BUILD)/bin/run_algo
	$(ACQ64) --mu-cma 9
	$(ACQ64) --mu-cma 8
	$(ACQ64) --mu-cma 8 --freq-loop off

# Target runs of the requirements on the product build, outside CI. Each
# writes its log to $(BUILD)/targets and fails when its target is missed.
TARGET_BIN   := $(BUILD)/vl/top-product/Vtb_top
TARGET_CYCLES := +MAX_CYCLES=200000000

# The log is named after the test, or after the fourth argument when given
define target_run
	@mkdir -p $(BUILD)/targets
	$(TARGET_BIN) +TEST=$(1) +SEED=1 $(TARGET_CYCLES) $(2) \
	  +verilator+coverage+file+$(BUILD)/targets/$(or $(4),$(1)).dat \
	  > $(BUILD)/targets/$(or $(4),$(1)).log 2>&1; \
	  status=$$?; grep -E "$(3)|TEST (PASSED|FAILED)" $(BUILD)/targets/$(or $(4),$(1)).log; exit $$status
endef

acquire: $(TARGET_BIN)
	$(call target_run,acq_target,+CHANNELS=100 +MAX_MISSES=2,^ACQUISITION)

# 64-QAM has no acquisition figure, so every miss fails the run; no offset
acquire-qam64: $(TARGET_BIN)
	$(call target_run,acq_target,+FORMAT=2 +CHANNELS=100 +FOFFSET_MHZ=0,^ACQUISITION,acq_target_qam64)

accuracy: $(TARGET_BIN)
	$(call target_run,target_accuracy,,^REQUIRED|^ACCURACY)

tracking: $(TARGET_BIN)
	$(call target_run,target_tracking,,^REQUIRED|^TRACKING)

# False alarms of the pilot phase check, 10 million symbols of tracking per
# format at its SNR of BER 1e-3
phase-alarm: $(TARGET_BIN)
	$(call target_run,phase_alarm,+ALARM_SYMBOLS=10000000,^PHASE ALARM)

# Every channel point of the monitors test, both builds, outside CI
monitors-long: $(BUILD)/vl/top-layout/Vtb_top $(BUILD)/vl/top-product/Vtb_top
	@mkdir -p $(BUILD)/targets
	status=0; for build in layout product; do for test in monitors monitors_dgd; do \
	  $(BUILD)/vl/top-$$build/Vtb_top +TEST=$$test +SEED=1 +MON_FULL=1 $(TARGET_CYCLES) \
	    +verilator+coverage+file+$(BUILD)/targets/$${test}_long_$$build.dat \
	    > $(BUILD)/targets/$${test}_long_$$build.log 2>&1 || status=1; \
	  grep -E "reads|SNR of|TEST (PASSED|FAILED)" $(BUILD)/targets/$${test}_long_$$build.log; \
	done; done; exit $$status

test-models: $(BUILD)/bin/test_model $(BUILD)/bin/test_chan $(BUILD)/bin/test_freq
	$(BUILD)/bin/test_model
	$(BUILD)/bin/test_freq
	$(BUILD)/bin/test_chan

# =============================================================================
# Synthesis
# =============================================================================

.PHONY: synth synth-layout synth-unit

# Each prints the summary and fails when the timing report or the estimate
# of the layout shows negative slack, read again from the log at every call
synth: $(BUILD)/syn/product/netlist.v
	$(TEAM_SYNTH_SUMMARY) --check $(BUILD)/syn/product/synth.log

synth-layout: $(BUILD)/syn/layout/netlist.v
	$(TEAM_SYNTH_SUMMARY) --check $(BUILD)/syn/layout/synth.log

# One unit alone, with the port delays of a neighbouring register, for the
# timing work of that unit: make synth-unit UNIT=wsc_freq_est SIZE=product
UNIT ?= wsc_ctrl
SIZE ?= product
UNIT_S_wsc_false_lock := -
UNIT_T_wsc_ctrl       := T
UNIT_T_wsc_butterfly  := T
UNIT_T_wsc_gradient   := T
unit_symbols = $(or $(UNIT_S_$(UNIT)),$(S_$(SIZE)))
unit_taps    = $(if $(UNIT_T_$(UNIT)),$(T_$(SIZE)),-)

synth-unit: $(RTL_SRC) syn/wsc_unit.sdc tools/synth.tcl
	@mkdir -p $(BUILD)/syn/unit/$(UNIT)-$(SIZE)
	$(TEAM_SYNTH_RUN) $(BUILD)/syn/unit/$(UNIT)-$(SIZE) $(UNIT) $(unit_symbols) $(unit_taps) \
	  syn/wsc_unit.sdc $(RTL_F) $(JOBS) $(TEAM_SYNTH_LIBS) > $(BUILD)/syn/unit/$(UNIT)-$(SIZE)/synth.log 2>&1
	$(TEAM_SYNTH_SUMMARY) $(BUILD)/syn/unit/$(UNIT)-$(SIZE)/synth.log \
	  > $(BUILD)/syn/unit/$(UNIT)-$(SIZE)/summary.txt
	cat $(BUILD)/syn/unit/$(UNIT)-$(SIZE)/summary.txt

$(BUILD)/syn/%/netlist.v: $(RTL_SRC) syn/wsc_slice.sdc tools/synth.tcl
	@mkdir -p $(dir $@)
	$(TEAM_SYNTH_RUN) $(dir $@) wsc_slice $(S_$*) $(T_$*) syn/wsc_slice.sdc $(RTL_F) $(JOBS) \
	  $(TEAM_SYNTH_LIBS) > $(dir $@)synth.log 2>&1
	$(TEAM_SYNTH_SUMMARY) $(dir $@)synth.log > $(dir $@)summary.txt

# =============================================================================
# Layout
# =============================================================================

# The layout build is laid out unit by unit, from one configuration and one
# set of constraints. Each unit is synthesized alone as the top, with the
# stages that guide its equivalence check, and placed and routed by the stock
# flow from that netlist. The slice around the units is wiring only, which
# pnr-top checks on the slice synthesized with the units as black boxes.
# Synthesis of the whole slice
# shares the lock of heavy runs on the machine, and layout runs one at a time
# under a lock of their own. The flow gets none of this make's command line,
# whose variables would override its own.

.PHONY: pnr pnr-synth pnr-units pnr-report pnr-top pnr-outputs pnr-equiv gate-smoke

HEAVY_LOCK    ?= flock /tmp/wsc_heavy.lock
PNR_LOCK      ?= flock /tmp/wsc_pnr.lock
PNR_CORES     ?= 4
PNR_DIR       := $(abspath $(BUILD))/pnr
PNR_NETLIST   := $(PNR_DIR)/syn/netlist.v

# Units, in the order of layout
PNR_ALL_UNITS := wsc_dd_error wsc_pilot wsc_demap wsc_freq_est wsc_ingress wsc_ctrl \
                 wsc_blind_error wsc_false_lock wsc_butterfly wsc_carrier wsc_gradient
PNR_UNITS     ?= $(PNR_ALL_UNITS)

# Sizes of a unit ("-" where the unit has no such parameter)
PNR_S_wsc_false_lock := -
PNR_T_wsc_ctrl       := $(T_layout)
PNR_T_wsc_butterfly  := $(T_layout)
PNR_T_wsc_gradient   := $(T_layout)
pnr_symbols    = $(or $(PNR_S_$(1)),$(S_layout))
pnr_taps       = $(or $(PNR_T_$(1)),-)

# The carrier recovery is too large for one proof, so it keeps its modules
# apart through synthesis and layout and is proved module by module, the
# quick proofs first
PNR_KEEP_wsc_carrier := wsc_bps_group_sum wsc_bps_window wsc_bps_argmin wsc_bps_unwrap \
                        wsc_carrier_rotate wsc_bps_short wsc_bps_distance wsc_bps_rotate

# With the eight test-phase rotations in place, the proof from reset found
# no relation within its budget for the register bits that synthesis merged
# in them, while each variant alone is proved in seconds. The rotation is
# therefore proved alone, as the select of the blind error unit is.
PNR_ALONE_wsc_carrier := wsc_bps_rotate

# The blind error unit keeps its CORDICs and test-phase selects apart in
# the same way. Each select reads the test-phase table at 20 addresses,
# which elaborate to a design of about 127,000,000 for the proof, so the
# four selects in place would pass its size limit. The select is therefore
# proved alone, each variant of its netlist against its RTL as the top.
PNR_KEEP_wsc_blind_error  := wsc_dpc_cordic wsc_dpc_select
PNR_ALONE_wsc_blind_error := wsc_dpc_select
pnr_hierarchy  = $(if $(PNR_KEEP_$(1)),OPENROAD_HIERARCHICAL=1)

# The flow in a work folder ($(1)) from a netlist ($(2)) of a design ($(3))
pnr_flow       = env -u MAKEFLAGS -u MFLAGS $(MAKE) -C $(1) -f $(FLOW_HOME)/Makefile \
                 DESIGN_CONFIG=$(abspath pnr/config.mk) WORK_HOME=$(1) \
                 SYNTH_NETLIST_FILES=$(2) DESIGN_NAME=$(3) DESIGN_NICKNAME=$(3) \
                 NUM_CORES=$(PNR_CORES) $(call pnr_hierarchy,$(3)) $(TEAM_FLOW_VARS)

# The whole check of the layout: every unit laid out, then the report over
# all of them, the check that the top is wiring and every unit output a
# register, the equivalence of every routed unit, and the netlist
# simulation. A unit whose flow stops leaves its reports missing, which
# fails the report, and a failed step does not stop the steps after it.
pnr:
	status=0; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory BUILD=$(BUILD) pnr-flow-$$unit || status=1; \
	done; \
	for step in pnr-report pnr-top pnr-equiv gate-smoke; do \
	  $(MAKE) --no-print-directory BUILD=$(BUILD) $$step || { status=1; echo "pnr: $$step failed"; }; \
	done; \
	exit $$status

pnr-report:
	$(PYTHON) pnr/layout_report.py $(foreach unit,$(PNR_UNITS),$(unit)=$(PNR_DIR)/unit/$(unit)/flow)

# One unit synthesized alone, kept after its layout
.PRECIOUS: $(PNR_DIR)/unit/%/syn/netlist.v

$(PNR_DIR)/unit/%/syn/netlist.v: $(RTL_SRC) pnr/wsc_slice.sdc tools/layout_synth.tcl
	@mkdir -p $(dir $@)
	$(call TEAM_LAYOUT_KEEP,$(PNR_KEEP_$*)) $(TEAM_LAYOUT_SYNTH) $(dir $@) $* \
	  $(call pnr_symbols,$*) $(call pnr_taps,$*) \
	  pnr/wsc_slice.sdc $(RTL_F) $(PNR_CORES) $(ASAP7_PLATFORM_DIR) $(TEAM_SYNTH_LIBS) \
	  > $(dir $@)synth.log 2>&1

# The flow of one unit, every stage anew
pnr-flow-%: $(PNR_DIR)/unit/%/syn/netlist.v
	rm -rf $(PNR_DIR)/unit/$*/flow
	@mkdir -p $(PNR_DIR)/unit/$*/flow
	$(PNR_LOCK) $(call pnr_flow,$(PNR_DIR)/unit/$*/flow,$<,$*) > $(PNR_DIR)/unit/$*/flow.log 2>&1

# One unit laid out and reported (make pnr-unit-wsc_ctrl)
pnr-unit-%: pnr-flow-%
	$(PYTHON) pnr/layout_report.py $*=$(PNR_DIR)/unit/$*/flow

# Equivalence of each routed unit with its RTL, under the layout lock, so
# that a proof and a layout never share the machine
pnr-equiv:
	status=0; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory BUILD=$(BUILD) pnr-equiv-$$unit || status=1; \
	done; \
	exit $$status

# The carrier recovery's proof starts from its reset, because from an
# arbitrary power-up no relation between its registers was found, and it
# is held to 12 GB of memory
PNR_EQUIV_RESET_wsc_carrier := rst_ni
PNR_EQUIV_GB_wsc_carrier    := 12

# The control unit is proved in the two steps of a unit with kept modules,
# without any. The proof of its routed netlist against the RTL from an
# arbitrary power-up found no relation between their registers, while the
# routed netlist against the synthesized one and the synthesized netlist
# against the RTL each pass within minutes.
PNR_EQUIV_SPLIT_wsc_ctrl := 1

# The select of the blind error unit alone peaks at 11.9 GB on one thread
PNR_EQUIV_GB_wsc_blind_error := 13
PNR_ALONE_THREADS            ?= 1

# One proof of netlist $(4) of unit $(1) against its RTL in folder $(2),
# with the modules $(3) as black boxes
pnr_equiv      = EQUIV_RESET=$(PNR_EQUIV_RESET_$(1)) EQUIV_RSS_GB=$(or $(PNR_EQUIV_GB_$(1)),8) \
                 EQUIV_BOXES="$(3)" $(PNR_LOCK) $(TEAM_EQUIV_RUN) $(PNR_DIR)/unit/$(1)/$(2) \
                 $(4) $(PNR_DIR)/unit/$(1)/syn/stages $(1) $(call pnr_symbols,$(1)) \
                 $(call pnr_taps,$(1)) $(RTL_F) $(PNR_CORES) $(TEAM_SYNTH_LIBS)

# The variants of module $(2) of unit $(1), each proved alone against the
# RTL of the module, on PNR_ALONE_THREADS threads. Such a proof takes as
# much memory as a synthesis of the whole slice, so it takes the lock of
# heavy runs too, before that of layout, to keep layouts running while it
# waits.
pnr_equiv_alone = EQUIV_RESET=$(PNR_EQUIV_RESET_$(1)) EQUIV_RSS_GB=$(or $(PNR_EQUIV_GB_$(1)),8) \
                  $(HEAVY_LOCK) $(PNR_LOCK) $(TEAM_EQUIV_ALONE) $(PNR_DIR)/unit/$(1)/equiv/$(2) \
                  $(call pnr_synthesized,$(1)) $(2) $(RTL_F) $(PNR_ALONE_THREADS) \
                  $(TEAM_SYNTH_LIBS)
pnr_routed     = $(PNR_DIR)/unit/$(1)/flow/results/asap7/$(1)/base/6_final.v
pnr_synthesized = $(PNR_DIR)/unit/$(1)/syn/netlist.v

# A unit that keeps modules apart, or that PNR_EQUIV_SPLIT_U names, is
# proved in two steps. Layout, which adds ports to kept modules as it
# buffers across them, keeps every register, so the routed netlist is
# proved equal to the synthesized one register by register. The
# synthesized netlist, whose kept modules have the ports of their text, is
# proved equal to the RTL with all of them as
# black boxes (top), then once with each of them in place and the others
# as black boxes. A module of PNR_ALONE_U is proved alone instead, every
# variant that synthesis wrote of it against its RTL, which with the pins
# compared in the proof of the top covers each of its instances.
pnr-equiv-%:
	status=0; \
	if [ -z "$(PNR_KEEP_$*)$(PNR_EQUIV_SPLIT_$*)" ]; then \
	  $(call pnr_equiv,$*,equiv,,$(call pnr_routed,$*)) || status=1; \
	else \
	  EQUIV_RSS_GB=$(or $(PNR_EQUIV_GB_$*),8) $(PNR_LOCK) $(TEAM_EQUIV_NETLISTS) \
	    $(PNR_DIR)/unit/$*/equiv/layout $(call pnr_routed,$*) $(call pnr_synthesized,$*) \
	    $* $(PNR_CORES) $(TEAM_SYNTH_LIBS) || status=1; \
	  $(call pnr_equiv,$*,equiv/top,$(PNR_KEEP_$*),$(call pnr_synthesized,$*)) || status=1; \
	  for module in $(PNR_KEEP_$*); do \
	    case " $(PNR_ALONE_$*) " in \
	    *" $$module "*) \
	      $(call pnr_equiv_alone,$*,$$module) || status=1;; \
	    *) \
	      boxes=$$(for box in $(PNR_KEEP_$*); do test $$box = $$module || echo $$box; done); \
	      $(call pnr_equiv,$*,equiv/$$module,$$boxes,$(call pnr_synthesized,$*)) || status=1;; \
	    esac; \
	  done; \
	fi; \
	exit $$status

# The whole layout build, synthesized with the units kept as modules, for
# the netlist simulation
pnr-synth: $(PNR_NETLIST)

$(PNR_NETLIST): $(RTL_SRC) pnr/wsc_slice.sdc tools/layout_synth.tcl
	@mkdir -p $(dir $@)
	$(HEAVY_LOCK) $(TEAM_LAYOUT_SYNTH) $(dir $@) wsc_slice $(S_layout) $(T_layout) \
	  pnr/wsc_slice.sdc $(RTL_F) $(PNR_CORES) $(ASAP7_PLATFORM_DIR) $(TEAM_SYNTH_LIBS) \
	  > $(dir $@)synth.log 2>&1

# The slice around the units, synthesized with every unit a black box, and
# the outputs of every unit
pnr-top: $(RTL_SRC) pnr/wsc_slice.sdc tools/layout_synth.tcl
	@mkdir -p $(PNR_DIR)/top
	$(TEAM_LAYOUT_TOP_SYNTH) $(PNR_DIR)/top wsc_slice $(S_layout) $(T_layout) \
	  pnr/wsc_slice.sdc $(RTL_F) $(PNR_CORES) $(ASAP7_PLATFORM_DIR) $(TEAM_SYNTH_LIBS) \
	  > $(PNR_DIR)/top/synth.log 2>&1
	status=0; \
	$(PYTHON) pnr/top_check.py $(PNR_DIR)/top/netlist.v wsc_slice $(PNR_ALL_UNITS) || status=1; \
	$(MAKE) --no-print-directory BUILD=$(BUILD) pnr-outputs || status=1; \
	exit $$status

# Every output bit of every unit, synthesized alone, from a register
PNR_UNIT_NETLISTS := $(foreach unit,$(PNR_ALL_UNITS),$(PNR_DIR)/unit/$(unit)/syn/netlist.v)

pnr-outputs: $(PNR_UNIT_NETLISTS)
	$(PYTHON) pnr/output_check.py $(addprefix --liberty ,$(TEAM_SYNTH_LIBS)) \
	  $(foreach unit,$(PNR_ALL_UNITS),$(unit)=$(PNR_DIR)/unit/$(unit)/syn/netlist.v)

# Smoke test of the top-level bench on the layout netlist, from unknown
# register values. The checkers bound into the RTL's submodules are left
# out, because the netlist has none of those modules inside the units.
GATE_DIR      := $(PNR_DIR)/gate

gate-smoke: $(PNR_NETLIST)
	@mkdir -p $(GATE_DIR)
	sed 's/^module wsc_slice\b/module wsc_slice_netlist/' $(PNR_NETLIST) > $(GATE_DIR)/netlist.v
	grep -v '_bind\.sv$$' $(TB_F) > $(GATE_DIR)/tb.f
	$(TEAM_GATE_SIM) +incdir+rtl/include rtl/pkg/wsc_pkg.sv $(ASAP7_CELL_MODELS) \
	  $(GATE_DIR)/netlist.v dv/gate/wsc_slice_netlist.sv -f $(GATE_DIR)/tb.f $(DPI_SRC) \
	  $(TEAM_SIM_TOP) tb_top $(TEAM_SIM_SEED) 1 -G S=$(S_layout) -G T=$(T_layout) \
	  +TEST=smoke +SEED=1 > $(GATE_DIR)/smoke.log 2>&1; \
	  status=$$?; grep -E "TEST (PASSED|FAILED)|Error|error" $(GATE_DIR)/smoke.log | head -20; \
	  test $$status -eq 0 && grep -q "TEST PASSED" $(GATE_DIR)/smoke.log

# =============================================================================
# Formal proofs
# =============================================================================

# Every proof of dv/formal/proofs.list by SymbiYosys; an undecided or
# timed-out proof fails
FORMAL_TIMEOUT ?= 1800

.PHONY: formal

formal:
	$(PYTHON) dv/formal/run_formal.py --build $(BUILD) --jobs $(JOBS) --timeout $(FORMAL_TIMEOUT)

# =============================================================================
# Mutants
# =============================================================================

mutants: $(DPI_LIB)
	$(PYTHON) dv/mutants/run_mutants.py --build $(BUILD) --jobs $(JOBS) --models='$(TEAM_MODELS)' \
	  --sim-cmd='$(TEAM_SIM)' --elab-cmd='$(TEAM_SIM_ELAB)' --top-flag='$(TEAM_SIM_TOP)' \
	  --seed-flag='$(TEAM_SIM_SEED)' $(if $(MUTANTS),--only=$(MUTANTS))

mutant-proofs:
	$(PYTHON) dv/mutants/prove_mutants.py --build $(BUILD) --jobs $(JOBS) $(if $(MUTANTS),--only=$(MUTANTS))

clean:
	rm -rf $(BUILD)

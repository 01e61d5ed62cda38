# =============================================================================
# tools.mk: commands of the team simulator, synthesis and layout tools
# =============================================================================

# Simulator
TEAM_SIM        ?= poppy sim
TEAM_SIM_ELAB   ?= poppy elab
TEAM_SIM_SEED    = --seed
TEAM_SIM_TOP     = --top
TEAM_SIM_RANDOM  = --two-state=random:{seed} --two-state-module {dut}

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

# Synthesis at the ASAP7 slow corner
ASAP7_LIB_DIR   ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_SLOW_LIBS := AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
                   OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
                   SIMPLE_RVT_SS_nldm_211120.lib.gz
TEAM_SYNTH_CMD   = gatesyn --top wsc_slice \
                   $(addprefix --lib $(ASAP7_LIB_DIR)/asap7sc7p5t_,$(ASAP7_SLOW_LIBS)) \
                   --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' \
                   --dont-use 'ICG*' --same-polarity --threads $(JOBS)

# Cell count and timing estimate of a synthesis log
TEAM_SYNTH_SUMMARY = grep -E 'FLOW-040|FLOW-046|error' 

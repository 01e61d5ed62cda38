# =============================================================================
# tools.mk: commands of the team simulator, synthesis and layout tools
# =============================================================================

# Simulator
TEAM_SIM        ?= poppy sim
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

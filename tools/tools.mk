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

# ============================================================================
# tools.mk : commands of the team's simulator, synthesis and router
# ============================================================================

# Simulator
SIM_BIN                ?= poppy
SIM_RUN                 = $(SIM_BIN) sim --cache $(BUILD)/sim-cache
SIM_RANDOM_INIT         = --two-state=random:
SIM_RANDOM_INIT_MODULE  = --two-state-module
SIM_PARAM               = -G

# Synthesis lint and elaboration check of the shipped build
SYN_BIN                ?= gatesyn
SYN_ELAB                = $(SYN_BIN) lint --rules chip --no-latches --portable

# Synthesis, place and route, equivalence
SYN_SCRIPT              = tools/synth.tcl
PNR_EXE                ?= laypnr
EQ_BIN                 ?= eqcheck

TOOL_CHECK              = $(SIM_BIN) $(SYN_BIN)
include tools/synth.mk
include tools/pnr.mk
include tools/eq.mk
include tools/gate.mk

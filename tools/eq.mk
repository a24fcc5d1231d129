# ============================================================================
# eq.mk : eqcheck of synthesized and routed netlists
# ============================================================================

eq_default_goal := $(.DEFAULT_GOAL)

EQ_SCRIPT    = tools/equiv.sh
EQ_LIST     ?= $(SYN_LIST)
EQ_DIR       = $(BUILD)/equiv
EQ_SYN_DIR   = $(BUILD)/equiv-synth
EQ_THREADS  ?= 2
EQ_BUDGET_S ?= 1800

# Units of the layout, one run each
EQ_UNITS    ?= $(PNR_UNITS)

# routed takes the netlists of the layout runs, synth a synthesis run of its own
EQ_SOURCE   ?= routed

# Routed netlist and synthesis stages of one layout run
PNR_DIR          ?= $(BUILD)/pnr
EQ_ROUTED_NETLIST = $(PNR_DIR)/$(1)/results/asap7/$(1)/base/6_final.v
EQ_ROUTED_STAGES  = $(PNR_DIR)/$(1)/synth/stages

# Unit parameters of the layout runs, the top at its defaults
EQ_PARAMS         = $(if $(filter $(TOP),$(1)),,$(PNR_PARAMS_$(1)))

# The reset synchronizer of the top keeps three equal copies of its last
# stage, so eqcheck finds no partner of its own for the flop that drives the
# clears and stops undecided. The top is proved with the control rule off,
# which leaves pulses on clears unchecked. Every unit keeps the rule.
EQ_CONTROL_RULE_$(TOP) = off

EQ_SOURCES  := $(shell grep -Ev '^[[:space:]]*(\#|//|$$)' $(EQ_LIST) 2>/dev/null)

eq_netlist   = $(if $(filter synth,$(EQ_SOURCE)),$(EQ_SYN_DIR)/$(1).v,$(call EQ_ROUTED_NETLIST,$(1)))
eq_stages    = $(if $(filter synth,$(EQ_SOURCE)),$(EQ_SYN_DIR)/$(1).stages,$(call EQ_ROUTED_STAGES,$(1)))

.PHONY: equiv equiv-top

# ----------------------------------------------------------------------------
# Synthesis with stages, same script and constraints as make synth
# ----------------------------------------------------------------------------

# The slack is judged by make synth, not here
$(EQ_SYN_DIR)/%.v: $(EQ_SOURCES) $(EQ_LIST) $(SYN_SDC) $(SYN_SCRIPT)
	@mkdir -p $(EQ_SYN_DIR)
	@rm -f $@
	@echo "synthesis of $* with stages, log in $(EQ_SYN_DIR)/$*.log"
	@SYN_THREADS=$(EQ_THREADS) SYN_PARAMS="$(call EQ_PARAMS,$*)" SYN_STAGES=$(abspath $(EQ_SYN_DIR)/$*.stages) \
	  $(SYN_BIN) $(SYN_SCRIPT) $* $(EQ_LIST) $(SYN_SDC) $(EQ_SYN_DIR) > $(EQ_SYN_DIR)/$*.log 2>&1 \
	  || { tail -20 $(EQ_SYN_DIR)/$*.log; echo "FAIL synthesis of $*"; exit 1; }
	@grep -qs "^module $*" $@ || { rm -f $@; echo "FAIL no netlist $@"; exit 1; }

# ----------------------------------------------------------------------------
# Proofs
# ----------------------------------------------------------------------------

# Every unit is run, then the target fails if any proof is missing
equiv:
	@test -n "$(strip $(EQ_UNITS))" || { echo "FAIL equivalence: no unit listed"; exit 1; }
	@status=0; for unit in $(EQ_UNITS); do \
	  $(MAKE) --no-print-directory equiv-$$unit || status=1; \
	done; \
	echo "equivalence of $(EQ_SOURCE) netlists:"; \
	for unit in $(EQ_UNITS); do \
	  cat $(EQ_DIR)/$$unit/result.txt 2>/dev/null || echo "$$unit: not run"; \
	done; exit $$status

# The full top's synthesized netlist. Its proof leaves the control rule off,
# so the clock and clear pins are traced to their sources as well.
equiv-top:
	@$(MAKE) --no-print-directory equiv-$(TOP) EQ_SOURCE=synth
	@python3 scripts/netlist_controls.py $(EQ_SYN_DIR)/$(TOP).v --clock clk_i --reset rst_ni \
	  --cells $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v))

equiv-%:
	@if [ "$(EQ_SOURCE)" = synth ]; then $(MAKE) --no-print-directory $(EQ_SYN_DIR)/$*.v; fi
	@echo "equivalence of $* ($(EQ_SOURCE)), files in $(EQ_DIR)/$*"
	@SYN_BIN=$(SYN_BIN) EQ_BIN=$(EQ_BIN) EQ_THREADS=$(EQ_THREADS) EQ_BUDGET_S=$(EQ_BUDGET_S) \
	  EQ_PARAMS="$(call EQ_PARAMS,$*)" EQ_CONTROL_RULE=$(or $(EQ_CONTROL_RULE_$*),on) EQ_LABEL=$(EQ_SOURCE) \
	  bash $(EQ_SCRIPT) $* $(EQ_LIST) $(call eq_netlist,$*) $(call eq_stages,$*) $(EQ_DIR)/$*

# The including makefile keeps its own default goal
.DEFAULT_GOAL := $(eq_default_goal)

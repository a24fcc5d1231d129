# ============================================================================
# gate.mk : Poppy runs of the synthesized netlist of the top
# ============================================================================

gate_default_goal := $(.DEFAULT_GOAL)

GATE_DIR      = $(BUILD)/gate
GATE_LIST     = dv/gate/gate.f
GATE_NETLIST ?= $(EQ_SYN_DIR)/$(TOP).v
GATE_TEST    ?= program_all
GATE_SEED    ?= 5

# ASAP7 cell models, without timing
GATE_CELL_DIR   = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS      = $(sort $(wildcard $(GATE_CELL_DIR)/*RVT*.v)) $(GATE_CELL_DIR)/empty.v
GATE_SIM_FLAGS  = -nospecify
GATE_NO_RESET_CYCLES = 2000

# Lines that fail a run whatever the exit code
GATE_FAIL_WORDS = 'ERROR|FAIL|FATAL|Error|Fatal'

.PHONY: gate gate-program gate-no-reset

gate: gate-program gate-no-reset

# The module is renamed, so the wrapper of dv/gate can take the RTL top's name
$(GATE_DIR)/$(TOP)_gates.v: $(GATE_NETLIST)
	@mkdir -p $(GATE_DIR)
	sed 's/^module $(TOP)(/module $(TOP)_gates(/' $< > $@
	@grep -q "^module $(TOP)_gates(" $@ || { rm -f $@; echo "FAIL netlist module $(TOP) not found"; exit 1; }

# ----------------------------------------------------------------------------
# One program test, started from X
# ----------------------------------------------------------------------------

gate-program: tools-check $(GATE_DIR)/$(TOP)_gates.v
	@$(MAKE) --no-print-directory top-programs
	@test -n "$(GATE_CELL_DIR)" -a -s "$(GATE_CELL_DIR)/empty.v" || { echo "FAIL no cell models in $(GATE_CELL_DIR)"; exit 1; }
	@echo "netlist test $(GATE_TEST), seed $(GATE_SEED), log in $(GATE_DIR)/$(GATE_TEST).log"
	@start=$$(date +%s); \
	$(SIM_RUN) $(GATE_SIM_FLAGS) -f $(GATE_LIST) $(GATE_DIR)/$(TOP)_gates.v $(GATE_CELLS) \
	  --top tb_top --seed $(GATE_SEED) +TEST=$(GATE_TEST) +SEED=$(GATE_SEED) +TOP_DIR=$(TOP_BUILD) \
	  > $(GATE_DIR)/$(GATE_TEST).log 2>&1; code=$$?; \
	echo "run time $$(( $$(date +%s) - start )) s, exit $$code"; \
	grep "^x check:" $(GATE_DIR)/$(GATE_TEST).log; \
	test $$code -eq 0 || { echo "FAIL netlist test: exit $$code"; exit 1; }; \
	grep -qx PASS $(GATE_DIR)/$(GATE_TEST).log || { echo "FAIL netlist test: no PASS line"; exit 1; }; \
	! grep -Eqw $(GATE_FAIL_WORDS) $(GATE_DIR)/$(GATE_TEST).log || { echo "FAIL netlist test: errors in the log"; exit 1; }; \
	grep -Eq "^x check: [0-9]+ cycles checked, 0 with" $(GATE_DIR)/$(GATE_TEST).log \
	  || { echo "FAIL netlist test: no clean x check line"; exit 1; }; \
	echo "PASS netlist test $(GATE_TEST)"

# ----------------------------------------------------------------------------
# The x check itself: with the netlist never reset it has to fail
# ----------------------------------------------------------------------------

gate-no-reset: tools-check $(GATE_DIR)/$(TOP)_gates.v
	@$(MAKE) --no-print-directory top-programs
	@echo "netlist without reset, log in $(GATE_DIR)/no_reset.log"
	@start=$$(date +%s); \
	$(SIM_RUN) $(GATE_SIM_FLAGS) -f $(GATE_LIST) $(GATE_DIR)/$(TOP)_gates.v $(GATE_CELLS) \
	  --top tb_top --seed $(GATE_SEED) +TEST=$(GATE_TEST) +SEED=$(GATE_SEED) +TOP_DIR=$(TOP_BUILD) \
	  +GATE_NO_RESET +MAX_CYCLES=$(GATE_NO_RESET_CYCLES) > $(GATE_DIR)/no_reset.log 2>&1; \
	echo "run time $$(( $$(date +%s) - start )) s"; \
	grep "^x check:" $(GATE_DIR)/no_reset.log; \
	grep -q "unknown control output after reset" $(GATE_DIR)/no_reset.log \
	  || { echo "FAIL x check: no unknown output reported without reset"; exit 1; }; \
	grep -Eq "^x check: [0-9]+ cycles checked, [1-9][0-9]* with" $(GATE_DIR)/no_reset.log \
	  || { echo "FAIL x check: no count of unknown cycles"; exit 1; }; \
	echo "PASS x check reports the netlist without reset"

# The including makefile keeps its own default goal
.DEFAULT_GOAL := $(gate_default_goal)

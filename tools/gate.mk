# ============================================================================
# gate.mk : Poppy runs of the synthesized netlist of the top
# ============================================================================

gate_default_goal := $(.DEFAULT_GOAL)

GATE_DIR      = $(BUILD)/gate
GATE_LIST     = dv/gate/gate.f
GATE_NETLIST ?= $(EQ_SYN_DIR)/$(TOP).v

# Tests of dv/top that use the ports only, each with its seed
GATE_TESTS   ?= program_all rollback_programs reset_pair
GATE_SEED_program_all       = 5
GATE_SEED_rollback_programs = 44
GATE_SEED_reset_pair        = 10

# ASAP7 cell models, without timing
GATE_CELL_DIR   = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS      = $(sort $(wildcard $(GATE_CELL_DIR)/*RVT*.v)) $(GATE_CELL_DIR)/empty.v
GATE_SIM_FLAGS  = -nospecify
GATE_NO_RESET_CYCLES = 2000

# Lines that fail a run whatever the exit code
GATE_FAIL_WORDS = 'ERROR|FAIL|FATAL|Error|Fatal'

.PHONY: gate gate-no-reset

# Every run is tried, then the target fails if any of them failed
gate: tools-check $(GATE_DIR)/$(TOP)_gates.v
	@status=0; for test in $(GATE_TESTS); do \
	  $(MAKE) --no-print-directory gate-test-$$test || status=1; \
	done; \
	$(MAKE) --no-print-directory gate-no-reset || status=1; \
	exit $$status

# The module is renamed, so the wrapper of dv/gate can take the RTL top's name
$(GATE_DIR)/$(TOP)_gates.v: $(GATE_NETLIST)
	@mkdir -p $(GATE_DIR)
	sed 's/^module $(TOP)(/module $(TOP)_gates(/' $< > $@
	@grep -q "^module $(TOP)_gates(" $@ || { rm -f $@; echo "FAIL netlist module $(TOP) not found"; exit 1; }

# ----------------------------------------------------------------------------
# One test, started from X
# ----------------------------------------------------------------------------

gate-test-%: tools-check $(GATE_DIR)/$(TOP)_gates.v
	@$(MAKE) --no-print-directory top-programs
	@test -s "$(GATE_CELL_DIR)/empty.v" || { echo "FAIL no cell models in $(GATE_CELL_DIR)"; exit 1; }
	@test -n "$(GATE_SEED_$*)" || { echo "FAIL netlist test $*: no seed in GATE_SEED_$*"; exit 1; }
	@echo "netlist test $*, seed $(GATE_SEED_$*), log in $(GATE_DIR)/$*.log"
	@start=$$(date +%s); \
	$(SIM_RUN) $(GATE_SIM_FLAGS) -f $(GATE_LIST) $(GATE_DIR)/$(TOP)_gates.v $(GATE_CELLS) \
	  --top tb_top --seed $(GATE_SEED_$*) +TEST=$* +SEED=$(GATE_SEED_$*) +TOP_DIR=$(TOP_BUILD) \
	  > $(GATE_DIR)/$*.log 2>&1; code=$$?; \
	echo "run time $$(( $$(date +%s) - start )) s, exit $$code"; \
	grep "^x check:" $(GATE_DIR)/$*.log; \
	test $$code -eq 0 || { echo "FAIL netlist test $*: exit $$code"; exit 1; }; \
	grep -qx PASS $(GATE_DIR)/$*.log || { echo "FAIL netlist test $*: no PASS line"; exit 1; }; \
	! grep -Eqw $(GATE_FAIL_WORDS) $(GATE_DIR)/$*.log || { echo "FAIL netlist test $*: errors in the log"; exit 1; }; \
	grep -Eq "^x check: [0-9]+ cycles checked, 0 with" $(GATE_DIR)/$*.log \
	  || { echo "FAIL netlist test $*: no clean x check line"; exit 1; }; \
	echo "PASS netlist test $*"

# ----------------------------------------------------------------------------
# The x check must fail on a netlist that is never reset
# ----------------------------------------------------------------------------

gate-no-reset: tools-check $(GATE_DIR)/$(TOP)_gates.v
	@$(MAKE) --no-print-directory top-programs
	@echo "netlist without reset, log in $(GATE_DIR)/no_reset.log"
	@start=$$(date +%s); \
	$(SIM_RUN) $(GATE_SIM_FLAGS) -f $(GATE_LIST) $(GATE_DIR)/$(TOP)_gates.v $(GATE_CELLS) \
	  --top tb_top --seed 1 +TEST=program_all +SEED=1 +TOP_DIR=$(TOP_BUILD) \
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

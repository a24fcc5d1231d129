# ============================================================================
# mutants.mk : draw and run the one-line RTL faults
# ============================================================================

PYTHON          ?= python3
MUTANTS_TABLE   ?= mutants/table.tsv
MUTANTS_ENABLED ?= mutants/enabled.list
MUTANTS_WAIVED  ?= mutants/waived.list
MUTANTS_EQUIV   ?= mutants/equivalent.list
MUTANTS_BUILD   ?= $(BUILD)/mutants
MUTANTS_COUNT   ?= 30
MUTANTS_FILES   ?=
MUTANTS_SEED    ?= 1
MUTANTS_TIMEOUT ?= 900
MUTANTS_TESTS   := dv/tests.list

# Test programs only when a top-level test is enabled
MUTANTS_DEPS    := $(if $(filter top_%,$(shell cat $(MUTANTS_ENABLED) 2>/dev/null)),$(TOP_TEST_DEPS))

.PHONY: mutants-draw mutants

# ----------------------------------------------------------------------------
# Draw: appends rows to the table, never rewrites them
# ----------------------------------------------------------------------------

mutants-draw:
	$(PYTHON) scripts/mutants/draw.py --count $(MUTANTS_COUNT) --seed $(MUTANTS_SEED) \
	  --table $(MUTANTS_TABLE) $(addprefix --file ,$(MUTANTS_FILES))

# ----------------------------------------------------------------------------
# Run: every row whose test is enabled, each in its own copy
# ----------------------------------------------------------------------------

mutants: tools-check $(MUTANTS_DEPS)
	@SIM_RUN="$(SIM_RUN)" SIM_RANDOM_INIT="$(SIM_RANDOM_INIT)" SIM_PARAM="$(SIM_PARAM)" \
	  SIM_RANDOM_INIT_MODULE="$(SIM_RANDOM_INIT_MODULE)" \
	  $(PYTHON) scripts/mutants/run.py --table $(MUTANTS_TABLE) --enabled $(MUTANTS_ENABLED) \
	  --waived $(MUTANTS_WAIVED) --equivalent $(MUTANTS_EQUIV) $(addprefix --tests ,$(MUTANTS_TESTS)) \
	  $(if $(MUTANTS_DEPS),--link $(TOP_BUILD)) --build $(MUTANTS_BUILD) --jobs $(JOBS) \
	  --timeout $(MUTANTS_TIMEOUT)

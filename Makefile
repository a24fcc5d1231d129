# ============================================================================
# Makefile : lint, test, elaboration, proofs and models
# ============================================================================

.DEFAULT_GOAL := all

BUILD   ?= build
TOP     := mln_dcls_top
RTL_F   := rtl/mln_dcls_top.f
JOBS    ?= $(shell nproc)

include tools/tools.mk
-include dv/top/top.mk
include mutants/mutants.mk
include dv/coverage.mk

.PHONY: all ci lint test elab formal model synth clean tools-check

all: ci

ci: lint test elab formal mutants coverage

# ----------------------------------------------------------------------------
# Tool presence: a missing tool fails the target
# ----------------------------------------------------------------------------

tools-check:
	@for tool in $(TOOL_CHECK) verilator slang; do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

# ----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on each of the four builds
# ----------------------------------------------------------------------------

# ROLLBACK_EN,SCRUBBER_EN of the base, rollback, scrubber and full builds
LINT_BUILDS := 0,0 1,0 0,1 1,1

# slang waivers:
#   unused-package-parameter  package constants serve the rollback build and software
#   unused-package-typedef    golden file and scrubber types are unused in the builds without them
#   unused-subroutine         RAM backdoor tasks are called only by testbenches
#   unused-but-set-variable   observation points read only by bound checkers
#   unused-port               PPROT is accepted and ignored by the specification
SLANG_WAIVERS := -Wno-unused-package-parameter -Wno-unused-package-typedef -Wno-unused-subroutine \
                 -Wno-unused-but-set-variable -Wno-unused-port

lint: tools-check
	@set -e; for build in $(LINT_BUILDS); do \
	  params="-GROLLBACK_EN=$${build%,*} -GSCRUBBER_EN=$${build#*,}"; \
	  echo "lint $$params"; \
	  verilator --lint-only -Wall --top-module $(TOP) $$params -f $(RTL_F) rtl/lint_waivers.vlt; \
	  slang --top $(TOP) $$params -Weverything -Werror $(SLANG_WAIVERS) --error-limit 0 -f $(RTL_F); \
	done

# ----------------------------------------------------------------------------
# Elaboration: no latch, loop, undriven or multiply driven net
# ----------------------------------------------------------------------------

elab: tools-check
	@mkdir -p $(BUILD)/elab
	$(SYN_ELAB) --top $(TOP) --lists $(BUILD)/elab/ -f $(RTL_F)

# ----------------------------------------------------------------------------
# Tests: every line of dv/tests.list; known issues listed in dv/known_fail.list
# ----------------------------------------------------------------------------

test: tools-check $(TOP_TEST_DEPS)
	@SIM_RUN="$(SIM_RUN)" SIM_RANDOM_INIT="$(SIM_RANDOM_INIT)" SIM_PARAM="$(SIM_PARAM)" \
	  SIM_RANDOM_INIT_MODULE="$(SIM_RANDOM_INIT_MODULE)" BUILD=$(BUILD) JOBS=$(JOBS) \
	  bash dv/run_tests.sh dv/tests.list dv/known_fail.list "$(ONLY)"

# ----------------------------------------------------------------------------
# Proofs and protocol models
# ----------------------------------------------------------------------------

FORMAL_SBY   := $(wildcard formal/*/*.sby)
FORMAL_NAMES := $(basename $(notdir $(FORMAL_SBY)))

# Proofs run side by side; each passes only on its own DONE (PASS) line
formal:
	@$(MAKE) --no-print-directory -j$(JOBS) $(addprefix formal-,$(FORMAL_NAMES))
	@echo "all $(words $(FORMAL_NAMES)) proofs passed"

formal-%:
	@mkdir -p $(BUILD)/formal
	@sby=$(filter %/$*.sby,$(FORMAL_SBY)); test -n "$$sby" || { echo "FAIL no proof $*"; exit 1; }; \
	start=$$(date +%s); \
	sby -f -d $(BUILD)/formal/$* $$sby > $(BUILD)/formal/$*.log 2>&1 \
	  || { tail -20 $(BUILD)/formal/$*.log; echo "FAIL $*"; exit 1; }; \
	grep -q "DONE (PASS" $(BUILD)/formal/$*.log || { echo "FAIL $*"; exit 1; }; \
	echo "proof $* passed in $$(( $$(date +%s) - start )) s"

model:
	sh model/run_models.sh $(BUILD)/model

clean:
	rm -rf $(BUILD)

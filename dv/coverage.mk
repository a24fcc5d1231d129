# ============================================================================
# coverage.mk : line, branch and cover point coverage in Verilator
# ============================================================================

PYTHON              ?= python3
COVERAGE_BUILD      ?= $(BUILD)/coverage
COVERAGE_TESTS      ?= dv/tests.list
COVERAGE_EXCLUSIONS ?= dv/coverage_exclusions.txt
COVERAGE_TARGET     ?= 90
COVERAGE_OPTIMIZE   ?= -O0

# Test programs only when a list runs the top-level testbench
COVERAGE_DEPS := $(if $(TOP_LIST),$(if $(shell grep -l '$(TOP_LIST)' $(COVERAGE_TESTS) 2>/dev/null),$(TOP_TEST_DEPS)))

.PHONY: coverage coverage-clean

# Models are compiled without optimization, which cuts the build time to
# about a third. An -Os build of the top-level testbench spends more than ten
# minutes compiling a single file.
coverage: $(COVERAGE_DEPS)
	$(PYTHON) scripts/coverage.py $(addprefix --tests ,$(COVERAGE_TESTS)) \
	  --known dv/known_fail.list --exclusions $(COVERAGE_EXCLUSIONS) --plan doc/test_plan.rst \
	  --rtl $(RTL_F) --top $(TOP) --build $(COVERAGE_BUILD) --jobs $(JOBS) \
	  --optimize=$(COVERAGE_OPTIMIZE) --target $(COVERAGE_TARGET) \
	  $(if $(TOP_BUILD),--top-dir $(TOP_BUILD))

coverage-clean:
	rm -rf $(COVERAGE_BUILD)

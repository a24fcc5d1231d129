# ============================================================================
# pnr.mk : unit synthesis and laypnr runs under the flow scripts
# ============================================================================

pnr_default_goal := $(.DEFAULT_GOAL)

include layout/units.mk

PNR_DIR      = $(BUILD)/pnr
PNR_CONFIG   = $(abspath layout/config.mk)
PNR_CORES   ?= 4
PNR_JOBS    ?= 2
PNR_THREADS ?= 2
PNR_TARGET  ?= finish
PNR_CHECK    = python3 scripts/pnr_check.py

# Results of the flow for one unit: $(call pnr_results,UNIT)
pnr_results = $(abspath $(PNR_DIR)/$(1))/results/asap7/$(1)/base

.PHONY: pnr pnr-check $(addprefix pnr-,$(PNR_UNITS)) $(addprefix pnr-run-,$(PNR_UNITS)) \
        $(addprefix pnr-flow-,$(PNR_UNITS))

# Every run is tried, and the check gives the verdict
pnr:
	@$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-run-,$(PNR_UNITS)) || true
	@$(MAKE) --no-print-directory pnr-check

pnr-check:
	@$(PNR_CHECK) $(PNR_DIR) $(PNR_UNITS)

$(addprefix pnr-,$(PNR_UNITS)): pnr-%: pnr-run-%
	@$(PNR_CHECK) $(PNR_DIR) $*

# ----------------------------------------------------------------------------
# One unit: synthesis with the unit budgets, then the stock flow
# ----------------------------------------------------------------------------

# The netlist and SDC are put in place as 1_2_yosys.v and 1_2_yosys.sdc, and
# make is told they are up to date, so the flow does not run its own synthesis.
$(addprefix pnr-run-,$(PNR_UNITS)): pnr-run-%:
	@rm -rf $(PNR_DIR)/$*
	@mkdir -p $(PNR_DIR)/$*/synth $(call pnr_results,$*)
	@git rev-parse HEAD > $(PNR_DIR)/$*/commit.txt
	@git status --porcelain --untracked-files=no | sed 's/^/changed /' >> $(PNR_DIR)/$*/commit.txt
	@date +%s > $(PNR_DIR)/$*/start.txt
	@echo "synthesis of $*, log in $(PNR_DIR)/$*/synth/$*.log"
	@DESIGN_NAME=$* SYN_THREADS=$(PNR_THREADS) SYN_PARAMS="$(PNR_PARAMS_$*)" \
	  SYN_STAGES=$(abspath $(PNR_DIR)/$*/synth/stages) \
	  $(SYN_BIN) $(SYN_SCRIPT) $* $(SYN_LIST) $(SYN_SDC) $(PNR_DIR)/$*/synth \
	  > $(PNR_DIR)/$*/synth/$*.log 2>&1 \
	  || { tail -20 $(PNR_DIR)/$*/synth/$*.log; echo "FAIL synthesis of $*"; exit 1; }
	@cp $(PNR_DIR)/$*/synth/$*.v $(call pnr_results,$*)/1_2_yosys.v
	@cp $(SYN_SDC) $(call pnr_results,$*)/1_2_yosys.sdc
	@$(MAKE) --no-print-directory pnr-flow-$*

# The flow alone, which goes on from the last stage that finished. It runs
# without the caller's job slots, because under `make pnr -j` the stock flow
# makefile loses its floorplan and route SDC rules.
$(addprefix pnr-flow-,$(PNR_UNITS)): pnr-flow-%:
	@echo "layout of $*, log in $(PNR_DIR)/$*/flow.log"
	@MAKEFLAGS= $(MAKE) --no-print-directory -C $(PNR_DIR)/$* -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(PNR_CONFIG) \
	  DESIGN_NAME=$* \
	  WORK_HOME=$(abspath $(PNR_DIR)/$*) \
	  SYNTH_NETLIST_FILES=$(abspath $(PNR_DIR)/$*/synth/$*.v) \
	  OPENROAD_EXE=$$(command -v $(PNR_EXE)) \
	  NUM_CORES=$(PNR_CORES) \
	  -o $(call pnr_results,$*)/1_2_yosys.v \
	  -o $(call pnr_results,$*)/1_2_yosys.sdc \
	  $(PNR_TARGET) >> $(PNR_DIR)/$*/flow.log 2>&1 \
	  || { tail -30 $(PNR_DIR)/$*/flow.log; echo "FAIL layout of $*"; exit 1; }
	@echo $$(( $$(date +%s) - $$(cat $(PNR_DIR)/$*/start.txt) )) > $(PNR_DIR)/$*/seconds.txt
	@echo "layout of $* done in $$(cat $(PNR_DIR)/$*/seconds.txt) s"

# The including makefile keeps its own default goal
.DEFAULT_GOAL := $(pnr_default_goal)

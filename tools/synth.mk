# ============================================================================
# synth.mk : gatesyn runs of the top and of single units
# ============================================================================

syn_default_goal := $(.DEFAULT_GOAL)

SYN_LIST    ?= $(RTL_F)
SYN_SDC     ?= syn/mln_dcls_top.sdc
SYN_BUILD   ?= full
SYN_DIR      = $(BUILD)/synth$(if $(filter full,$(SYN_BUILD)),,-$(SYN_BUILD))

# Parameters of the four builds of the top
SYN_PARAMS_base     = ROLLBACK_EN=0 SCRUBBER_EN=0
SYN_PARAMS_rollback = ROLLBACK_EN=1 SCRUBBER_EN=0
SYN_PARAMS_scrubber = ROLLBACK_EN=0 SCRUBBER_EN=1
SYN_PARAMS_full     = ROLLBACK_EN=1 SCRUBBER_EN=1
SYN_PARAMS          = $(if $(filter $(TOP),$*),$(SYN_PARAMS_$(SYN_BUILD)))
SYN_THREADS ?= $(JOBS)
SYN_UNITS   ?= mln_pair mln_fill_arbiter mln_axi_master mln_fault_unit
SYN_MARGIN  ?= 174

# Titles written by the script, checked after every run
SYN_AREA_SECTIONS   = Results Cells Memories "Design rules"
SYN_TIMING_SECTIONS = "Setup summary" "Setup paths" "Setup endpoints" "Margin groups" "Layout estimate" Hold

.PHONY: synth-units synth-builds

synth: synth-$(TOP)

synth-units: $(addprefix synth-,$(SYN_UNITS))

# Every build of the top, one after the other; each passes or fails alone
synth-builds:
	@status=0; for build in base rollback scrubber full; do \
	  $(MAKE) --no-print-directory synth SYN_BUILD=$$build || status=1; \
	done; exit $$status

# ----------------------------------------------------------------------------
# One top: run, then check netlist, sections and slack
# ----------------------------------------------------------------------------

synth-%:
	@mkdir -p $(SYN_DIR)
	@rm -f $(SYN_DIR)/$*.v $(SYN_DIR)/$*.area.rpt $(SYN_DIR)/$*.timing.rpt
	@echo "synthesis of $*$(if $(SYN_PARAMS), ($(SYN_PARAMS))), log in $(SYN_DIR)/$*.log"
	@SYN_THREADS=$(SYN_THREADS) SYN_MARGIN=$(SYN_MARGIN) SYN_PARAMS="$(SYN_PARAMS)" $(SYN_BIN) $(SYN_SCRIPT) $* $(SYN_LIST) $(SYN_SDC) $(SYN_DIR) \
	  > $(SYN_DIR)/$*.log 2>&1 \
	  || { tail -20 $(SYN_DIR)/$*.log; echo "FAIL synthesis of $*"; exit 1; }
	@grep -qs "^module $*" $(SYN_DIR)/$*.v \
	  || { echo "FAIL no netlist $(SYN_DIR)/$*.v"; exit 1; }
	@for title in $(SYN_AREA_SECTIONS); do \
	  grep -qs "^# $$title" $(SYN_DIR)/$*.area.rpt \
	    || { echo "FAIL section $$title missing in $(SYN_DIR)/$*.area.rpt"; exit 1; }; \
	done
	@for title in $(SYN_TIMING_SECTIONS); do \
	  grep -qs "^# $$title" $(SYN_DIR)/$*.timing.rpt \
	    || { echo "FAIL section $$title missing in $(SYN_DIR)/$*.timing.rpt"; exit 1; }; \
	done
	@cells=$$(awk '$$1 == "cells" { print $$2; exit }' $(SYN_DIR)/$*.area.rpt); \
	area=$$(awk '$$1 == "area" { print $$2; exit }' $(SYN_DIR)/$*.area.rpt); \
	slack=$$(awk '/^worst slack/ { print $$3; exit }' $(SYN_DIR)/$*.timing.rpt); \
	grep -q "^Endpoint" $(SYN_DIR)/$*.timing.rpt || slack=none; \
	grep -h "\[FLOW-040\]" $(SYN_DIR)/$*.log | sed 's/^Note: //'; \
	echo "$*: $$cells cells, area $$area um2, worst setup slack $$slack ps"; \
	below=$$(awk '/^endpoints below margin/ { print $$4; exit }' $(SYN_DIR)/$*.timing.rpt); \
	case $$below in ''|*[!0-9]*) echo "FAIL $*: no margin count"; exit 1;; esac; \
	echo "$*: $$below endpoints below the $(SYN_MARGIN) ps margin, worst groups:"; \
	sed -n '/^endpoints below margin/,/^$$/p' $(SYN_DIR)/$*.timing.rpt | sed -n '2,11p'; \
	case $$slack in ''|none|*[!-0-9.]*) echo "FAIL $*: no timed path"; exit 1;; esac; \
	awk -v slack=$$slack 'BEGIN { exit !(slack + 0 >= 0) }' \
	  || { echo "FAIL $*: negative setup slack"; exit 1; }; \
	echo "PASS synthesis of $*"

# The including makefile keeps its own default goal
.DEFAULT_GOAL := $(syn_default_goal)

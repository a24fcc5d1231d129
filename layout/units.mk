# ============================================================================
# units.mk : units laid out alone and their full-build parameters
# ============================================================================

# Small units first, so the flow is proven before the long runs
PNR_UNITS ?= mln_fill_arbiter \
             mln_axi_master \
             mln_fault_unit \
             mln_scrubber \
             mln_pair_ctrl \
             mln_commit_queue \
             mln_lockstep_cmp \
             mln_store_buffer \
             mln_golden_file \
             mln_icache

# Parameters of the full build, as the top passes them to pair 0
PNR_PARAMS_mln_fault_unit   = ROLLBACK_EN=1 SCRUBBER_EN=1
PNR_PARAMS_mln_store_buffer = ROLLBACK_EN=1
PNR_PARAMS_mln_pair_ctrl    = ROLLBACK_EN=1
PNR_PARAMS_mln_scrubber     = GOLDEN_EN=1
PNR_PARAMS_mln_icache       = PAIR_ID=0

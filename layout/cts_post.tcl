# ============================================================================
# cts_post.tcl : hold repair beyond the flow's buffer cap
# ============================================================================

# Units with wide registered inputs from the ports of the top need more hold
# buffers than the flow's cap of 20 % of the cells, so the repair goes on here.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -warn_on_max_buffer_count
detailed_placement

# ============================================================================
# floorplan_pre.tcl : leave reset pins untimed before placement
# ============================================================================

set_false_path -to [all_registers -async_pins]

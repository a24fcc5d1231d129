# ============================================================================
# mln_dcls_top.sdc : clock and port constraints
# ============================================================================

# Clock, 575 MHz, in picoseconds as the ASAP7 libraries use
set clock_period 1739
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# ============================================================================
# Ports
# ============================================================================

# Budgets, as a share of the period for the neighbour's logic
set input_max  [expr {0.30 * $clock_period}]
set input_min  20
set output_max [expr {0.30 * $clock_period}]
set output_min 20

set inputs [delete_from_list [all_inputs] [get_ports clk_i]]

set_input_delay  -max $input_max  -clock clk $inputs
set_input_delay  -min $input_min  -clock clk $inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# ============================================================================
# Design rules
# ============================================================================

# The fan-out limit makes synthesis build buffer trees itself. Without it a
# load enable of 60 flops stays on one cell and the timing report charges a
# delay that the router would repair.
set_max_fanout 16 [current_design]

# ============================================================================
# Exceptions
# ============================================================================

# The block reset is asynchronous and reaches only the three flops of the reset
# synchronizer, so no path from it is timed. Its delays above are never used.
set_false_path -from [get_ports rst_ni]

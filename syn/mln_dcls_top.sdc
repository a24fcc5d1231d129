# ============================================================================
# mln_dcls_top.sdc : clock and port constraints
# ============================================================================

# Clock, 575 MHz, in picoseconds as the ASAP7 libraries use
set clock_period 1739
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# Units laid out alone take the budgets of the unit section below
set design_name mln_dcls_top
if {[info exists ::env(DESIGN_NAME)] && $::env(DESIGN_NAME) ne ""} {
  set design_name $::env(DESIGN_NAME)
}

set layout_units {
  mln_icache
  mln_golden_file
  mln_store_buffer
  mln_lockstep_cmp
  mln_commit_queue
  mln_pair_ctrl
  mln_scrubber
  mln_fill_arbiter
  mln_axi_master
  mln_fault_unit
}

set inputs [delete_from_list [all_inputs] [get_ports clk_i]]

if {[lsearch -exact $layout_units $design_name] < 0} {

  # ==========================================================================
  # Ports of the top
  # ==========================================================================

  # Budgets, as a share of the period for the neighbour's logic
  set input_max  [expr {0.30 * $clock_period}]
  set input_min  20
  set output_max [expr {0.30 * $clock_period}]
  set output_min 20

  set_input_delay  -max $input_max  -clock clk $inputs
  set_input_delay  -min $input_min  -clock clk $inputs
  set_output_delay -max $output_max -clock clk [all_outputs]
  set_output_delay -min $output_min -clock clk [all_outputs]

  # The block reset is asynchronous and reaches only the three flops of the
  # reset synchronizer, so no path from it is timed. Its delays above are
  # never used.
  set_false_path -from [get_ports rst_ni]

} else {

  # ==========================================================================
  # Ports of a unit
  # ==========================================================================

  # Every net between two units crosses the unit boundary at a set share of
  # the period. The driver's output delay is the rest of the period and the
  # receiver's input delay is that share, so the two add up to one period.
  # The uncertainty is charged in both runs, which leaves 50 ps for the AND
  # gates of mln_pair that some nets pass between the units. Ports wired to
  # ports of the top cross at 0.50, inside the top's own 0.30 budgets.
  set unit_crossing  0.50
  set unit_input_min 20

  # Nets that cross at another share: driver, its ports, receiver, its ports
  set unit_nets {
  }

  set input_max  [expr {$unit_crossing * $clock_period}]
  set output_max [expr {(1.0 - $unit_crossing) * $clock_period}]

  set_input_delay  -max $input_max                -clock clk $inputs
  set_input_delay  -min $unit_input_min           -clock clk $inputs
  set_output_delay -max $output_max               -clock clk [all_outputs]
  set_output_delay -min [expr {-$unit_input_min}] -clock clk [all_outputs]

  foreach {driver outputs receiver inputs crossing} $unit_nets {
    if {$design_name eq $driver} {
      set_output_delay -max [expr {(1.0 - $crossing) * $clock_period}] -clock clk [get_ports $outputs]
    }
    if {$design_name eq $receiver} {
      set_input_delay -max [expr {$crossing * $clock_period}] -clock clk [get_ports $inputs]
    }
  }
}

# ============================================================================
# Design rules
# ============================================================================

# The fan-out limit makes synthesis build buffer trees itself. Without it a
# load enable of 60 flops stays on one cell and the timing report charges a
# delay that the router would repair.
set_max_fanout 16 [current_design]

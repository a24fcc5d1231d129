# ============================================================================
# mln_dcls_top.sdc : clock and port constraints
# ============================================================================

# Clock, 575 MHz, in picoseconds as the ASAP7 libraries use
set clock_period 1739
create_clock -name clk -period $clock_period [get_ports clk_i]
set clock_uncertainty 50
set_clock_uncertainty $clock_uncertainty [get_clocks clk]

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

  # Every net between units, or between a unit and a port of the top, crosses
  # at a set share of the period. The driver's output delay is the rest of
  # the period and each receiver's input delay is that share, so the two add
  # up to one period. An input reached by several nets through gates of
  # mln_pair takes the latest. The uncertainty is charged in both runs, which
  # leaves 50 ps for those gates. Nets from ports of the top cross at 0.32 (their
  # 0.30 and a gate), and nets to them cross by 0.70 at the latest.
  #
  # The shares split the slack of the worst path through each net in
  # proportion to the path's delay on each side. The delays were taken from
  # unit synthesis runs with the top's 0.30 port budgets and ideal clocks.
  # Nets from flops take at least 0.15 where the receiver allows it, because
  # the flops of a unit's latest leaves need that long to reach the port.
  # Ports on no net keep the default.
  set unit_crossing_default 0.50

  # Each run times its ports against the ideal clock, while its own flops sit
  # behind its own clock tree. Every port delay of a run is moved later by the
  # run's tree latency, the latest leaf at the slow corner for setup and the
  # earliest leaf at the fast corner for hold, so the budgets counted from
  # each unit's own clock add up to one period. The latencies were measured in
  # the units' layouts. Ports of the top count as timed from the same clock as
  # the flops behind them.
  set unit_tree_latency {
    mln_pair_ctrl     { 51 20}
    mln_lockstep_cmp  {104 47}
    mln_commit_queue  {108 48}
    mln_store_buffer  {103 49}
    mln_icache        {266 73}
    mln_golden_file   {204 42}
    mln_scrubber      { 36 14}
    mln_fill_arbiter  { 48 21}
    mln_axi_master    { 78 20}
    mln_fault_unit    {142 69}
  }

  # Hold budgets. A net driven by a unit changes no earlier than 60 ps after
  # the driver's clock, and one from a port of the top no earlier than the
  # top's 20 ps. A driver's minimum output delay is the uncertainty less that
  # time, so the uncertainty is charged once across the boundary, in the
  # receiver. Some of the hold delay is thus built in the driver, where an
  # input with a late setup crossing would leave it too little room.
  set unit_hold_crossing 60
  set top_hold_crossing  20

  # Nets to ports of the top leave room for the top's own output budget
  set top_output_crossing [expr {0.70 * $clock_period}]

  # Driver, its output, crossing share, receivers and their inputs. The
  # driver top stands for a port or the reset synchronizer of the top.
  set unit_nets {
    mln_pair_ctrl     ctrl_clear_o              0.15  {mln_fill_arbiter pair_arb_clear_i
                                                       mln_lockstep_cmp ctrl_cmp_clear_i
                                                       mln_commit_queue ctrl_cq_clear_i
                                                       mln_store_buffer ctrl_sb_clear_i
                                                       mln_icache       ctrl_icache_clear_i
                                                       mln_scrubber     ctrl_scrub_clear_i}
    mln_pair_ctrl     ctrl_fcu_event_o          0.15  {mln_fault_unit   pair_fcu_event_i}
    mln_pair_ctrl     ctrl_fence_o              0.15  {mln_lockstep_cmp ctrl_cmp_fence_i
                                                       mln_commit_queue ctrl_cq_drop_i
                                                       mln_store_buffer ctrl_sb_fence_i
                                                       mln_icache       ctrl_icache_flush_i}
    mln_pair_ctrl     ctrl_golden_init_o        0.15  {mln_golden_file  ctrl_golden_init_i}
    mln_pair_ctrl     ctrl_golden_restore_o     0.15  {mln_golden_file  ctrl_golden_restore_i
                                                       mln_store_buffer ctrl_sb_restore_i
                                                       mln_scrubber     ctrl_scrub_pause_i
                                                       mln_lockstep_cmp ctrl_cmp_clear_i
                                                       top              dcls_core_o}
    mln_pair_ctrl     ctrl_read_run_o           0.15  {mln_fill_arbiter pair_arb_run_i
                                                       mln_store_buffer ctrl_sb_run_i
                                                       mln_fill_arbiter pair_arb_rd_req_i}
    mln_pair_ctrl     ctrl_regs_status_o        0.21  {mln_fault_unit   pair_regs_status_i}
    mln_pair_ctrl     ctrl_run_o                0.15  {mln_lockstep_cmp ctrl_cmp_run_i
                                                       mln_icache       ctrl_icache_run_i
                                                       mln_icache       core_icache_req_i
                                                       top              dcls_core_o
                                                       mln_store_buffer core_sb_req_i
                                                       mln_lockstep_cmp pair_cmp_fetch_accept_i
                                                       mln_lockstep_cmp pair_cmp_data_accept_i}
    mln_lockstep_cmp  cmp_block_o               0.26  {mln_icache       ctrl_icache_block_i
                                                       mln_icache       core_icache_req_i
                                                       mln_store_buffer core_sb_req_i
                                                       mln_lockstep_cmp pair_cmp_fetch_accept_i
                                                       mln_lockstep_cmp pair_cmp_data_accept_i
                                                       top              dcls_core_o}
    mln_lockstep_cmp  cmp_data_verified_o       0.44  {mln_store_buffer cmp_sb_verify_i}
    mln_lockstep_cmp  cmp_mask_o                0.69  {mln_pair_ctrl    cmp_ctrl_mask_i}
    mln_lockstep_cmp  cmp_mismatch_o            0.29  {mln_pair_ctrl    cmp_ctrl_mismatch_i}
    mln_lockstep_cmp  cmp_read_block_o          0.15  {mln_store_buffer cmp_sb_block_i
                                                       mln_fill_arbiter pair_arb_rd_req_i}
    mln_lockstep_cmp  cmp_retire_o              0.25  {mln_commit_queue cmp_cq_record_i
                                                       mln_store_buffer cmp_sb_retire_i
                                                       mln_pair_ctrl    cmp_ctrl_commit_i}
    mln_commit_queue  cq_commit_o               0.59  {top              dcls_trace_o
                                                       mln_golden_file  cq_golden_commit_i}
    mln_commit_queue  cq_empty_o                0.41  {mln_pair_ctrl    cq_ctrl_empty_i}
    mln_store_buffer  sb_arb_rd_req_o           0.27  {mln_fill_arbiter pair_arb_rd_req_i}
    mln_store_buffer  sb_axi_wr_req_o           0.68  {mln_axi_master   pair_axi_wr_req_i}
    mln_store_buffer  sb_core_irq_defer_o       0.26  {top              dcls_core_o}
    mln_store_buffer  sb_core_load_rsp_o        0.22  {top              dcls_core_o}
    mln_store_buffer  sb_core_ready_o           0.46  {top              dcls_core_o
                                                       mln_lockstep_cmp pair_cmp_data_accept_i
                                                       mln_store_buffer core_sb_req_i}
    mln_store_buffer  sb_ctrl_busy_o            0.40  {mln_pair_ctrl    sb_ctrl_busy_i}
    mln_store_buffer  sb_ctrl_replay_fault_o    0.52  {mln_pair_ctrl    sb_ctrl_replay_fault_i}
    mln_store_buffer  sb_fcu_event_o            0.29  {mln_fault_unit   pair_fcu_event_i}
    mln_icache        icache_arb_rd_req_o       0.23  {mln_fill_arbiter pair_arb_rd_req_i}
    mln_icache        icache_arb_token_take_o   0.15  {mln_fill_arbiter pair_arb_token_take_i
                                                       mln_pair_ctrl    icache_ctrl_token_take_i}
    mln_icache        icache_core_ready_o       0.57  {top              dcls_core_o
                                                       mln_lockstep_cmp pair_cmp_fetch_accept_i}
    mln_icache        icache_core_rsp_o         0.21  {top              dcls_core_o}
    mln_icache        icache_ctrl_busy_o        0.25  {mln_pair_ctrl    icache_ctrl_busy_i}
    mln_icache        icache_fcu_fetch_event_o  0.22  {mln_fault_unit   pair_fcu_event_i}
    mln_icache        icache_fcu_fill_event_o   0.15  {mln_fault_unit   pair_fcu_event_i}
    mln_icache        icache_fcu_scrub_event_o  0.14  {mln_scrubber     icache_scrub_event_i}
    mln_icache        icache_scrub_ack_o        0.62  {mln_scrubber     icache_scrub_ack_i}
    mln_golden_file   golden_core_restore_o     0.30  {top              dcls_core_o
                                                       mln_pair_ctrl    golden_ctrl_restore_last_i}
    mln_golden_file   golden_ctrl_error_o       0.28  {mln_pair_ctrl    golden_ctrl_error_i}
    mln_golden_file   golden_ctrl_init_done_o   0.38  {mln_pair_ctrl    golden_ctrl_init_done_i}
    mln_golden_file   golden_ctrl_unusable_o    0.15  {mln_pair_ctrl    golden_ctrl_unusable_i}
    mln_golden_file   golden_scrub_ack_o        0.59  {mln_scrubber     golden_scrub_ack_i}
    mln_golden_file   golden_scrub_event_o      0.15  {mln_scrubber     golden_scrub_event_i}
    mln_scrubber      scrub_ctrl_sweep_done_o   0.15  {mln_pair_ctrl    scrub_ctrl_sweep_done_i}
    mln_scrubber      scrub_fcu_event_o         0.28  {mln_fault_unit   pair_fcu_event_i}
    mln_scrubber      scrub_golden_req_o        0.23  {mln_golden_file  scrub_golden_req_i}
    mln_scrubber      scrub_icache_req_o        0.15  {mln_icache       scrub_icache_req_i}
    mln_fill_arbiter  arb_axi_rd_o              0.85  {mln_axi_master   arb_axi_rd_i}
    mln_fill_arbiter  arb_pair_grant_o          0.78  {mln_icache       arb_icache_grant_i
                                                       mln_store_buffer arb_sb_grant_i}
    mln_fill_arbiter  arb_pair_overdraw_o       0.17  {mln_pair_ctrl    arb_ctrl_overdraw_i}
    mln_fill_arbiter  arb_pair_proven_o         0.57  {mln_icache       arb_icache_proven_i}
    mln_fill_arbiter  arb_regs_demoted_o        0.24  {mln_fault_unit   arb_regs_demoted_i}
    mln_fill_arbiter  arb_regs_tokens_o         0.41  {mln_fault_unit   arb_regs_tokens_i}
    mln_axi_master    axi_ar_o                  0.31  {top              axi_ar_o}
    mln_axi_master    axi_arb_ar_free_o         0.60  {mln_fill_arbiter axi_arb_ar_free_i}
    mln_axi_master    axi_arb_fill_clean_o      0.88  {mln_fill_arbiter axi_arb_fill_clean_i}
    mln_axi_master    axi_arb_fill_error_o      0.88  {mln_fill_arbiter axi_arb_fill_error_i}
    mln_axi_master    axi_arb_rd_done_o         0.75  {mln_fill_arbiter axi_arb_rd_done_i}
    mln_axi_master    axi_aw_o                  0.27  {top              axi_aw_o}
    mln_axi_master    axi_b_ready_o             0.29  {top              axi_b_ready_o}
    mln_axi_master    axi_pair_rd_rsp_o         0.44  {mln_icache       axi_icache_rd_rsp_i
                                                       mln_store_buffer axi_sb_rd_rsp_i}
    mln_axi_master    axi_pair_wr_ready_o       0.79  {mln_store_buffer axi_sb_wr_ready_i}
    mln_axi_master    axi_pair_wr_rsp_o         0.60  {mln_store_buffer axi_sb_wr_rsp_i}
    mln_axi_master    axi_r_ready_o             0.29  {top              axi_r_ready_o}
    mln_axi_master    axi_w_o                   0.26  {top              axi_w_o}
    mln_fault_unit    apb_prdata_o              0.67  {top              apb_prdata_o}
    mln_fault_unit    apb_pready_o              0.29  {top              apb_pready_o}
    mln_fault_unit    apb_pslverr_o             0.66  {top              apb_pslverr_o}
    mln_fault_unit    irq_error_o               0.22  {top              irq_error_o}
    mln_fault_unit    irq_fatal_o               0.22  {top              irq_fatal_o}
    mln_fault_unit    regs_cfg_o                0.15  {mln_icache       cfg_i
                                                       mln_store_buffer cfg_i
                                                       mln_scrubber     cfg_i
                                                       mln_pair_ctrl    regs_ctrl_retry_window_i
                                                       mln_fill_arbiter cfg_i}
    mln_fault_unit    regs_pair_ctrl_o          0.16  {mln_pair_ctrl    regs_ctrl_i}
    top               apb_paddr_i               0.32  {mln_fault_unit   apb_paddr_i}
    top               apb_penable_i             0.32  {mln_fault_unit   apb_penable_i}
    top               apb_pprot_i               0.32  {mln_fault_unit   apb_pprot_i}
    top               apb_psel_i                0.32  {mln_fault_unit   apb_psel_i}
    top               apb_pstrb_i               0.32  {mln_fault_unit   apb_pstrb_i}
    top               apb_pwdata_i              0.32  {mln_fault_unit   apb_pwdata_i}
    top               apb_pwrite_i              0.32  {mln_fault_unit   apb_pwrite_i}
    top               axi_ar_ready_i            0.32  {mln_axi_master   axi_ar_ready_i}
    top               axi_aw_ready_i            0.32  {mln_axi_master   axi_aw_ready_i}
    top               axi_b_i                   0.32  {mln_axi_master   axi_b_i}
    top               axi_r_i                   0.32  {mln_axi_master   axi_r_i}
    top               axi_w_ready_i             0.32  {mln_axi_master   axi_w_ready_i}
    top               boot_addr_i               0.32  {mln_golden_file  boot_golden_pc_i}
    top               core_dcls_i               0.32  {mln_lockstep_cmp core_cmp_main_i
                                                       mln_lockstep_cmp core_cmp_shadow_i
                                                       mln_icache       core_icache_req_i
                                                       mln_store_buffer core_sb_req_i
                                                       mln_lockstep_cmp pair_cmp_fetch_accept_i
                                                       mln_lockstep_cmp pair_cmp_data_accept_i}
    top               reset_pair_ready          0.09  {mln_icache       reset_icache_ready_i}
    top               reset_ready               0.09  {mln_axi_master   reset_axi_ready_i
                                                       mln_fault_unit   reset_regs_ready_i}
    top               rst_sync_n                0.20  {mln_fill_arbiter rst_ni
                                                       mln_axi_master   rst_ni
                                                       mln_scrubber     rst_ni
                                                       mln_pair_ctrl    rst_ni
                                                       mln_lockstep_cmp rst_ni
                                                       mln_commit_queue rst_ni
                                                       mln_store_buffer rst_ni
                                                       mln_golden_file  rst_ni
                                                       mln_fault_unit   rst_ni
                                                       mln_icache       rst_ni}
  }

  # Latencies of this run, setup and hold. Until the clock tree is built the
  # flops take the setup latency as an ideal network latency, so synthesis and
  # placement see the port budgets as the routed run does. The port delays
  # below include the latency, so it is not added to them a second time.
  lassign [dict get $unit_tree_latency $design_name] own_setup own_hold
  set_clock_latency $own_setup [get_clocks clk]

  set port_clock       {-clock clk -network_latency_included}
  set default_crossing [expr {$unit_crossing_default * $clock_period}]
  set input_max        [expr {$default_crossing + $own_setup}]
  set input_min        [expr {$unit_hold_crossing + $own_hold}]
  set output_max       [expr {$clock_period - $default_crossing - $own_setup}]
  set output_min       [expr {$clock_uncertainty - $unit_hold_crossing - $own_hold}]

  set_input_delay  -max $input_max  {*}$port_clock $inputs
  set_input_delay  -min $input_min  {*}$port_clock $inputs
  set_output_delay -max $output_max {*}$port_clock [all_outputs]
  set_output_delay -min $output_min {*}$port_clock [all_outputs]

  set input_crossing [dict create]
  set input_hold     [dict create]
  foreach {driver output share receivers} $unit_nets {
    set crossing [expr {$share * $clock_period}]
    set hold     [expr {$driver eq "top" ? $top_hold_crossing : $unit_hold_crossing}]
    if {$driver eq $design_name} {
      if {[lsearch -exact $receivers top] >= 0} {
        set crossing [expr {min($crossing, $top_output_crossing)}]
      }
      set output_max [expr {$clock_period - $crossing - $own_setup}]
      set_output_delay -max $output_max {*}$port_clock [get_ports ${output}*]
    }
    foreach {receiver input} $receivers {
      if {$receiver ne $design_name} {
        continue
      }
      if {![dict exists $input_crossing $input] || [dict get $input_crossing $input] < $crossing} {
        dict set input_crossing $input $crossing
      }
      if {![dict exists $input_hold $input] || [dict get $input_hold $input] > $hold} {
        dict set input_hold $input $hold
      }
    }
  }
  dict for {input crossing} $input_crossing {
    set_input_delay -max [expr {$crossing + $own_setup}] {*}$port_clock [get_ports ${input}*]
  }
  dict for {input hold} $input_hold {
    set_input_delay -min [expr {$hold + $own_hold}] {*}$port_clock [get_ports ${input}*]
  }
}

# ============================================================================
# Design rules
# ============================================================================

# The fan-out limit makes synthesis build buffer trees itself. Without it a
# load enable of 60 flops stays on one cell and the timing report charges a
# delay that the router would repair.
set_max_fanout 16 [current_design]

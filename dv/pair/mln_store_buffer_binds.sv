// ============================================================================
// mln_store_buffer_binds.sv : checker bind for the store buffer
// ============================================================================

module mln_store_buffer_binds;

  bind mln_store_buffer mln_store_buffer_checker #(
    .ROLLBACK_EN(ROLLBACK_EN)
  ) u_checker (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .ctrl_sb_run_i         (ctrl_sb_run_i),
    .ctrl_sb_fence_i       (ctrl_sb_fence_i),
    .ctrl_sb_clear_i       (ctrl_sb_clear_i),
    .ctrl_sb_restore_i     (ctrl_sb_restore_i),
    .cmp_sb_block_i        (cmp_sb_block_i),
    .core_sb_req_i         (core_sb_req_i),
    .sb_core_ready_o       (sb_core_ready_o),
    .sb_core_load_rsp_o    (sb_core_load_rsp_o),
    .cmp_sb_verify_i       (cmp_sb_verify_i),
    .sb_axi_wr_req_o       (sb_axi_wr_req_o),
    .axi_sb_wr_ready_i     (axi_sb_wr_ready_i),
    .axi_sb_wr_rsp_i       (axi_sb_wr_rsp_i),
    .sb_arb_rd_req_o       (sb_arb_rd_req_o),
    .arb_sb_grant_i        (arb_sb_grant_i),
    .entry_q               (entry_q),
    .head_q                (head_q),
    .issue_q               (issue_ptr),
    .verify_q              (verify_q),
    .tail_q                (tail_q),
    .load_busy_q           (load_busy_q),
    .store_done            (store_done),
    .load_done             (load_done),
    .cmp_sb_retire_i       (cmp_sb_retire_i),
    .replay_valid          (replay_q.valid),
    .replay_pc_known       (replay_q.pc_known),
    .replay_pc             (replay_q.pc),
    .replay_restart_q      (replay_restart_q),
    .replay_answered_q     (replay_answered_q),
    .replay_hit            (replay_hit),
    .replay_diverge        (replay_diverge),
    .sb_core_irq_defer_o   (sb_core_irq_defer_o),
    .load_offset_q         (load_offset_q),
    .load_lane_size_q      (load_lane_size_q),
    .sb_ctrl_replay_fault_o(sb_ctrl_replay_fault_o),
    .sb_fcu_event_o        (sb_fcu_event_o)
  );

endmodule

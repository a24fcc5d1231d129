// ============================================================================
// mln_pair_ctrl_binds.sv : checker bind for the pair controller
// ============================================================================

module mln_pair_ctrl_binds;

  bind mln_pair_ctrl mln_pair_ctrl_checker #(
    .ROLLBACK_EN(ROLLBACK_EN)
  ) u_checker (
    .clk_i                     (clk_i),
    .rst_ni                    (rst_ni),
    .regs_ctrl_i               (regs_ctrl_i),
    .cmp_ctrl_mismatch_i       (cmp_ctrl_mismatch_i),
    .arb_ctrl_overdraw_i       (arb_ctrl_overdraw_i),
    .sb_ctrl_replay_fault_i    (sb_ctrl_replay_fault_i),
    .icache_ctrl_token_take_i  (icache_ctrl_token_take_i),
    .icache_ctrl_busy_i        (icache_ctrl_busy_i),
    .sb_ctrl_busy_i            (sb_ctrl_busy_i),
    .cq_ctrl_empty_i           (cq_ctrl_empty_i),
    .cmp_ctrl_commit_i         (cmp_ctrl_commit_i),
    .regs_ctrl_retry_window_i  (regs_ctrl_retry_window_i),
    .golden_ctrl_init_done_i   (golden_ctrl_init_done_i),
    .golden_ctrl_restore_last_i(golden_ctrl_restore_last_i),
    .golden_ctrl_error_i       (golden_ctrl_error_i),
    .golden_ctrl_unusable_i    (golden_ctrl_unusable_i),
    .ctrl_golden_init_o        (ctrl_golden_init_o),
    .ctrl_golden_restore_o     (ctrl_golden_restore_o),
    .state_q                   (state_q),
    .ctrl_regs_status_o        (ctrl_regs_status_o),
    .ctrl_run_o                (ctrl_run_o),
    .ctrl_fence_o              (ctrl_fence_o),
    .ctrl_clear_o              (ctrl_clear_o),
    .ctrl_fcu_event_o          (ctrl_fcu_event_o)
  );

endmodule

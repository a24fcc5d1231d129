// ============================================================================
// mln_pair_ctrl_bind.sv : binds the proof properties into the controller
// ============================================================================

module mln_pair_ctrl_bind;

  bind mln_pair_ctrl mln_pair_ctrl_props u_props (
    .clk_i                     (clk_i),
    .rst_ni                    (rst_ni),
    .regs_ctrl_i               (regs_ctrl_i),
    .regs_ctrl_retry_window_i  (regs_ctrl_retry_window_i),
    .ctrl_regs_status_o        (ctrl_regs_status_o),
    .cmp_ctrl_mismatch_i       (cmp_ctrl_mismatch_i),
    .arb_ctrl_overdraw_i       (arb_ctrl_overdraw_i),
    .sb_ctrl_replay_fault_i    (sb_ctrl_replay_fault_i),
    .cmp_ctrl_commit_i         (cmp_ctrl_commit_i),
    .golden_ctrl_restore_last_i(golden_ctrl_restore_last_i),
    .golden_ctrl_error_i       (golden_ctrl_error_i),
    .golden_ctrl_unusable_i    (golden_ctrl_unusable_i),
    .ctrl_golden_init_o        (ctrl_golden_init_o),
    .ctrl_golden_restore_o     (ctrl_golden_restore_o),
    .ctrl_run_o                (ctrl_run_o),
    .ctrl_fence_o              (ctrl_fence_o),
    .ctrl_clear_o              (ctrl_clear_o),
    .window_count_q            (window_count_q),
    .to_held_q                 (to_held_q),
    .to_fenced_q               (to_fenced_q),
    .software_q                (software_q),
    .rollback_q                (rollback_q)
  );

endmodule

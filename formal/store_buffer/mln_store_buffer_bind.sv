// ============================================================================
// mln_store_buffer_bind.sv : binds the proof properties into the buffer
// ============================================================================

module mln_store_buffer_bind;

  bind mln_store_buffer mln_store_buffer_props #(
    .ROLLBACK_EN        (ROLLBACK_EN)
  ) u_props (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .ctrl_sb_run_i      (ctrl_sb_run_i),
    .ctrl_sb_clear_i    (ctrl_sb_clear_i),
    .cmp_sb_block_i     (cmp_sb_block_i),
    .core_sb_req_i      (core_sb_req_i),
    .cmp_sb_verify_i    (cmp_sb_verify_i),
    .sb_axi_wr_req_o    (sb_axi_wr_req_o),
    .sb_arb_rd_req_o    (sb_arb_rd_req_o),
    .entry_q            (entry_q),
    .head_q             (head_q),
    .issue_q            (issue_ptr),
    .verify_q           (verify_q),
    .tail_q             (tail_q),
    .load_busy_q        (load_busy_q),
    .replay_valid       (replay_q.valid),
    .replay_restart_q   (replay_restart_q),
    .replay_answered_q  (replay_answered_q),
    .replay_hit         (replay_hit),
    .sb_core_irq_defer_o(sb_core_irq_defer_o)
  );

endmodule

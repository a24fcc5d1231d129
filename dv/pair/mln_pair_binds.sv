// ============================================================================
// mln_pair_binds.sv : checker binds for the pair and its units
// ============================================================================

module mln_pair_binds;

  mln_lockstep_cmp_binds u_lockstep_cmp_binds ();
  mln_commit_queue_binds u_commit_queue_binds ();
  mln_store_buffer_binds u_store_buffer_binds ();
  mln_pair_ctrl_binds u_pair_ctrl_binds ();

  bind mln_pair mln_pair_checker #(
    .ROLLBACK_EN(ROLLBACK_EN)
  ) u_checker (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .core_pair_i       (core_pair_i),
    .pair_core_o       (pair_core_o),
    .pair_arb_rd_req_o (pair_arb_rd_req_o),
    .pair_axi_wr_req_o (pair_axi_wr_req_o),
    .pair_regs_status_o(pair_regs_status_o),
    .ctrl_run          (ctrl_run),
    .ctrl_restore      (ctrl_restore),
    .ctrl_fence        (ctrl_fence),
    .cmp_mismatch      (cmp_mismatch),
    .cmp_block         (cmp_block),
    .cmp_retire        (cmp_retire),
    .cmp_data_verified (cmp_data_verified)
  );

endmodule

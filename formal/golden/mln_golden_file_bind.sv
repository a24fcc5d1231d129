// ============================================================================
// mln_golden_file_bind.sv : binds the proof properties into the golden file
// ============================================================================

module mln_golden_file_bind;

  bind mln_golden_file mln_golden_file_props #(
    .RF_ROWS                (RF_ROWS),
    .CSR_WORDS              (CSR_WORDS)
  ) u_props (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .boot_golden_pc_i       (boot_golden_pc_i),
    .ctrl_golden_init_i     (ctrl_golden_init_i),
    .golden_ctrl_init_done_o(golden_ctrl_init_done_o),
    .ctrl_golden_restore_i  (ctrl_golden_restore_i),
    .golden_core_restore_o  (golden_core_restore_o),
    .golden_ctrl_error_o    (golden_ctrl_error_o),
    .cq_golden_commit_i     (cq_golden_commit_i),
    .rf_write               (rf_write),
    .init_active_q          (init_active_q),
    .rf_waddr               (rf_waddr),
    .rf_wdata               (rf_wdata),
    .wb_fix                 (wb_fix),
    .wb_pc_q                (wb_pc_q),
    .wb_csr_q               (wb_csr_q),
    .wb_target_q            (wb_target_q),
    .fix_code               (fix_code)
  );

endmodule

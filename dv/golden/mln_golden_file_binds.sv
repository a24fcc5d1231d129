// ============================================================================
// mln_golden_file_binds.sv : checker bind for the golden file
// ============================================================================

module mln_golden_file_binds;

  bind mln_golden_file mln_golden_file_checker u_checker (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .boot_golden_pc_i       (boot_golden_pc_i),
    .ctrl_golden_init_i     (ctrl_golden_init_i),
    .golden_ctrl_init_done_o(golden_ctrl_init_done_o),
    .ctrl_golden_restore_i  (ctrl_golden_restore_i),
    .golden_core_restore_o  (golden_core_restore_o),
    .golden_ctrl_error_o    (golden_ctrl_error_o),
    .cq_golden_commit_i     (cq_golden_commit_i),
    .scrub_golden_req_i     (scrub_golden_req_i),
    .golden_scrub_ack_o     (golden_scrub_ack_o),
    .golden_scrub_event_o   (golden_scrub_event_o),
    .rf_write               (rf_write),
    .rf_waddr               (rf_waddr),
    .rf_wdata               (rf_wdata),
    .pc_code_q              (pc_code_q),
    .csr_code_q             (csr_code_q),
    .init_active_q          (init_active_q),
    .commit_valid_q         (commit_valid_q),
    .rd_write               (rd_write),
    .rf_fix                 (rf_fix),
    .wb_valid_q             (wb_valid_q),
    .held_write             (held_write),
    .stream_active_q        (stream_active_q),
    .count_delta            (u_count.delta_value),
    .count_delta_double     (u_count.delta_double)
  );

endmodule

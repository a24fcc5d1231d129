// ============================================================================
// mln_regs_binds.sv : checker binds for the fault unit
// ============================================================================

module mln_regs_binds;

  bind mln_fcu_records mln_fcu_records_checker u_checker (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .count_q         (count_q),
    .head_q          (head_q),
    .tail_q          (tail_q),
    .used_q          (used_q),
    .landing_map_q   (landing_map_q),
    .pop_en          (pop_en),
    .pushed          (pushed),
    .push_total      (push_total),
    .space           (space),
    .regs_fcu_clear_i(regs_fcu_clear_i),
    .lost            (lost),
    .counter_value   (counter_value),
    .fcu_regs_head_o (fcu_regs_head_o),
    .fcu_irq_error_o (fcu_irq_error_o)
  );

  bind mln_apb_regs mln_apb_regs_checker u_checker (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .apb_psel_i        (apb_psel_i),
    .apb_penable_i     (apb_penable_i),
    .apb_pwrite_i      (apb_pwrite_i),
    .apb_paddr_i       (apb_paddr_i),
    .apb_pwdata_i      (apb_pwdata_i),
    .apb_pstrb_i       (apb_pstrb_i),
    .apb_pprot_i       (apb_pprot_i),
    .apb_prdata_o      (apb_prdata_o),
    .apb_pready_o      (apb_pready_o),
    .apb_pslverr_o     (apb_pslverr_o),
    .regs_cfg_o        (regs_cfg_o),
    .regs_pair_ctrl_o  (regs_pair_ctrl_o),
    .pair_regs_status_i(pair_regs_status_i),
    .clear_q           (clear_q),
    .recovery_q        (recovery_q)
  );

endmodule

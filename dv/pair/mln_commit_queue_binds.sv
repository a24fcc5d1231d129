// ============================================================================
// mln_commit_queue_binds.sv : checker bind for the commit queue
// ============================================================================

module mln_commit_queue_binds;

  bind mln_commit_queue mln_commit_queue_checker u_checker (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .ctrl_cq_drop_i (ctrl_cq_drop_i),
    .ctrl_cq_clear_i(ctrl_cq_clear_i),
    .cmp_cq_record_i(cmp_cq_record_i),
    .cq_commit_o    (cq_commit_o),
    .cq_empty_o     (cq_empty_o),
    .push           (push),
    .head_q         (head_q),
    .commit_q       (commit_q),
    .tail_q         (tail_q)
  );

endmodule

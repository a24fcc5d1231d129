// ============================================================================
// mln_pair_held_bind.sv : binds the held pair lemmas into the pair
// ============================================================================

module mln_pair_held_bind;

  bind mln_store_buffer mln_pair_held_sb_props u_held_props (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .entry_q       (entry_q),
    .head_q        (head_q),
    .issue_q       (issue_ptr),
    .verify_q      (verify_q),
    .tail_q        (tail_q),
    .load_busy_q   (load_busy_q),
    .load_request_q(load_request_q),
    .load_offer_q  (load_offer_q),
    .store_ok_q    (store_ok_q)
  );

  bind mln_pair mln_pair_held_props u_held_props (
    .rst_ni            (rst_ni),
    .pair_regs_status_o(pair_regs_status_o),
    .sb_ctrl_busy      (sb_ctrl_busy)
  );

endmodule

// ============================================================================
// mln_lockstep_cmp_binds.sv : checker bind for the lockstep comparator
// ============================================================================

module mln_lockstep_cmp_binds;

  bind mln_lockstep_cmp mln_lockstep_cmp_checker u_checker (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .ctrl_cmp_run_i        (ctrl_cmp_run_i),
    .ctrl_cmp_fence_i      (ctrl_cmp_fence_i),
    .ctrl_cmp_clear_i      (ctrl_cmp_clear_i),
    .core_cmp_main_i       (core_cmp_main_i),
    .core_cmp_shadow_i     (core_cmp_shadow_i),
    .pair_cmp_data_accept_i(pair_cmp_data_accept_i),
    .cmp_mismatch_o        (cmp_mismatch_o),
    .cmp_mask_o            (cmp_mask_o),
    .cmp_block_o           (cmp_block_o),
    .cmp_read_block_o      (cmp_read_block_o),
    .cmp_fetch_verified_o  (cmp_fetch_verified_o),
    .cmp_data_verified_o   (cmp_data_verified_o),
    .cmp_retire_o          (cmp_retire_o),
    .latched_q             (latched_q)
  );

endmodule

// ============================================================================
// mln_icache_bind.sv : binds the proof properties into the cache
// ============================================================================

module mln_icache_bind;

  bind mln_icache mln_icache_props u_props (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .ctrl_icache_flush_i(ctrl_icache_flush_i),
      .ctrl_icache_clear_i(ctrl_icache_clear_i),
      .icache_core_rsp_o  (icache_core_rsp_o),
      .pipe_f3_fetch      (pipe_f3_fetch),
      .pipe_f3_hit        (pipe_f3_hit),
      .pipe_f3_code       (pipe_f3_code),
      .pipe_f2_fetch      (pipe_f2_fetch),
      .fwd_valid          (fwd_valid),
      .replay_wait        (replay_wait),
      .replay_count       (replay_count),
      .replay_issued      (replay_issued),
      .pipe_f3_lookup     (pipe_f3_lookup),
      .pipe_f3_set        (pipe_f3_set),
      .pipe_f3_valid      (pipe_f3_valid),
      .pipe_f3_plru       (pipe_f3_plru),
      .valid_q            (valid_q),
      .plru_q             (plru_q),
      .valid_upd_q        (valid_upd_q),
      .scrub_upd_q        (scrub_upd_q),
      .plru_upd_q         (plru_upd_q),
      .fill_valid_upd     (fill_valid_upd),
      .fill_upd_q         (fill_upd_q),
      .scrub_overflow     (scrub_overflow),
      .scrub_held_q       (scrub_held_q),
      .scrub_ready_q      (u_scrub.ready_q),
      .scrub_count_q      (u_scrub.count_q),
      .scrub_queued_q     (u_scrub.queued_q),
      .scrub_full_q       (u_scrub.full_q),
      .scrub_f2_valid_q   (u_scrub.f2_valid_q),
      .scrub_f3_valid_q   (u_scrub.f3_valid_q),
      .scrub_f4_valid_q   (u_scrub.f4_valid_q)
  );

endmodule

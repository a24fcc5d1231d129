// ============================================================================
// mln_scrubber_bind.sv : binds the proof properties into the scrubber
// ============================================================================

module mln_scrubber_bind;

  bind mln_scrubber mln_scrubber_props #(
    .GOLDEN_EN  (GOLDEN_EN),
    .SWEEP_ROWS (SWEEP_ROWS),
    .SWEEP_WORDS(SWEEP_WORDS)
  ) u_props (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .cfg_i                  (cfg_i),
    .ctrl_scrub_clear_i     (ctrl_scrub_clear_i),
    .ctrl_scrub_pause_i     (ctrl_scrub_pause_i),
    .scrub_icache_req_o     (scrub_icache_req_o),
    .icache_scrub_ack_i     (icache_scrub_ack_i),
    .icache_scrub_event_i   (icache_scrub_event_i),
    .scrub_golden_req_o     (scrub_golden_req_o),
    .golden_scrub_ack_i     (golden_scrub_ack_i),
    .scrub_ctrl_sweep_done_o(scrub_ctrl_sweep_done_o),
    .wait_count_q           (wait_count_q),
    .drain_count_q          (drain_count_q),
    .golden_req_q           (golden_req_q)
  );

endmodule

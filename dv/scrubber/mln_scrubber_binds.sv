// ============================================================================
// mln_scrubber_binds.sv : checker bind for the scrubber
// ============================================================================

// The bind sits outside any module, so the top testbench gets it from its
// file list alone, and the base build leaves it without a target.

bind mln_scrubber mln_scrubber_checker #(
    .GOLDEN_EN  (GOLDEN_EN),
    .SWEEP_ROWS (SWEEP_ROWS),
    .SWEEP_WORDS(SWEEP_WORDS)
) u_checker (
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
    .golden_scrub_event_i   (golden_scrub_event_i),
    .scrub_fcu_event_o      (scrub_fcu_event_o),
    .scrub_ctrl_sweep_done_o(scrub_ctrl_sweep_done_o)
);

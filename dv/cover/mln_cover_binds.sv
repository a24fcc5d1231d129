// ============================================================================
// mln_cover_binds.sv : test plan cover modules bound to the units
// ============================================================================

// The binds sit outside any module, so that every testbench whose file list
// holds this file gets them without an instance. A unit missing from a list
// leaves its bind without a target, which the simulators accept.

bind mln_icache mln_icache_cover u_icache_cover (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .ctrl_icache_run_i       (ctrl_icache_run_i),
    .ctrl_icache_block_i     (ctrl_icache_block_i),
    .ctrl_icache_flush_i     (ctrl_icache_flush_i),
    .ctrl_icache_clear_i     (ctrl_icache_clear_i),
    .cfg_i                   (cfg_i),
    .core_icache_req_i       (core_icache_req_i),
    .icache_core_ready_o     (icache_core_ready_o),
    .icache_core_rsp_o       (icache_core_rsp_o),
    .icache_arb_rd_req_o     (icache_arb_rd_req_o),
    .arb_icache_grant_i      (arb_icache_grant_i),
    .axi_icache_rd_rsp_i     (axi_icache_rd_rsp_i),
    .scrub_icache_req_i      (scrub_icache_req_i),
    .icache_scrub_ack_o      (icache_scrub_ack_o),
    .icache_fcu_fetch_event_o(icache_fcu_fetch_event_o),
    .icache_fcu_scrub_event_o(icache_fcu_scrub_event_o)
);

bind mln_pair mln_pair_cover u_pair_cover (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .core_pair_i       (core_pair_i),
    .pair_core_o       (pair_core_o),
    .regs_pair_ctrl_i  (regs_pair_ctrl_i),
    .pair_regs_status_o(pair_regs_status_o),
    .pair_arb_clear_o  (pair_arb_clear_o),
    .pair_arb_rd_req_o (pair_arb_rd_req_o),
    .arb_pair_grant_i  (arb_pair_grant_i),
    .axi_pair_rd_rsp_i (axi_pair_rd_rsp_i),
    .axi_pair_wr_rsp_i (axi_pair_wr_rsp_i)
);

bind mln_pair_ctrl mln_pair_ctrl_cover u_pair_ctrl_cover (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .regs_ctrl_i        (regs_ctrl_i),
    .ctrl_regs_status_o (ctrl_regs_status_o),
    .cmp_ctrl_mismatch_i(cmp_ctrl_mismatch_i),
    .arb_ctrl_overdraw_i(arb_ctrl_overdraw_i),
    .golden_ctrl_error_i(golden_ctrl_error_i),
    .ctrl_fcu_event_o   (ctrl_fcu_event_o)
);

bind mln_store_buffer mln_store_buffer_cover u_store_buffer_cover (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .replay_hit(replay_hit)
);

bind mln_golden_file mln_golden_file_cover u_golden_file_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .wb_valid_q (wb_valid_q),
    .wb_cancel_q(wb_cancel_q),
    .wb_stream_q(wb_stream_q)
);

bind mln_scrubber mln_scrubber_cover u_scrubber_cover (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .golden_scrub_event_i(golden_scrub_event_i)
);

bind mln_fill_arbiter mln_fill_arbiter_cover u_fill_arbiter_cover (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .cfg_i                (cfg_i),
    .pair_arb_run_i       (pair_arb_run_i),
    .pair_arb_clear_i     (pair_arb_clear_i),
    .pair_arb_rd_req_i    (pair_arb_rd_req_i),
    .arb_pair_grant_o     (arb_pair_grant_o),
    .pair_arb_token_take_i(pair_arb_token_take_i),
    .arb_regs_demoted_o   (arb_regs_demoted_o)
);

bind mln_token_bucket mln_token_bucket_cover #(
    .BUCKET_W(BUCKET_W),
    .PERIOD_W(PERIOD_W)
) u_token_bucket_cover (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .clear_i (clear_i),
    .depth_i (depth_i),
    .period_i(period_i),
    .take_i  (take_i),
    .tokens_o(tokens_o)
);

bind mln_fcu_records mln_fcu_records_cover u_fcu_records_cover (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .pair_fcu_event_i  (pair_fcu_event_i),
    .regs_fcu_pop_i    (regs_fcu_pop_i),
    .regs_fcu_clear_i  (regs_fcu_clear_i),
    .fcu_regs_count_o  (fcu_regs_count_o),
    .fcu_regs_lost_o   (fcu_regs_lost_o),
    .fcu_regs_counter_o(fcu_regs_counter_o)
);

bind mln_apb_regs mln_apb_regs_cover u_apb_regs_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .apb_psel_i   (apb_psel_i),
    .apb_penable_i(apb_penable_i),
    .apb_pwrite_i (apb_pwrite_i),
    .apb_paddr_i  (apb_paddr_i),
    .apb_pwdata_i (apb_pwdata_i),
    .apb_pstrb_i  (apb_pstrb_i),
    .apb_pready_o (apb_pready_o),
    .apb_pslverr_o(apb_pslverr_o)
);

bind mln_axi_master mln_axi_master_cover u_axi_master_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .axi_aw_o      (axi_aw_o),
    .axi_aw_ready_i(axi_aw_ready_i),
    .axi_w_o       (axi_w_o),
    .axi_w_ready_i (axi_w_ready_i),
    .axi_b_i       (axi_b_i),
    .axi_b_ready_o (axi_b_ready_o),
    .axi_ar_o      (axi_ar_o),
    .axi_ar_ready_i(axi_ar_ready_i),
    .axi_r_i       (axi_r_i),
    .axi_r_ready_o (axi_r_ready_o)
);

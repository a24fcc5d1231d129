// ============================================================================
// mln_icache_formal.sv : proof harness for the instruction cache
// ============================================================================

module mln_icache_formal
  import mln_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            ctrl_icache_run_i,
    input logic                            ctrl_icache_block_i,
    input logic                            ctrl_icache_flush_i,
    input logic                            ctrl_icache_clear_i,
    input mln_cfg_t                        cfg_i,
    input mln_fetch_req_t                  core_icache_req_i,
    input logic           [FILL_SLOTS-1:0] arb_icache_grant_i,
    input logic                            arb_icache_proven_i,
    input mln_rd_rsp_t                     axi_icache_rd_rsp_i,
    input mln_scrub_req_t                  scrub_icache_req_i
);

  // ==========================================================================
  // Design
  // ==========================================================================

  logic                            icache_ctrl_busy;
  logic                            icache_core_ready;
  mln_fetch_rsp_t                  icache_core_rsp;
  mln_rd_req_t    [FILL_SLOTS-1:0] icache_arb_rd_req;
  logic           [           1:0] icache_arb_token_take;
  logic                            icache_scrub_ack;
  mln_event_t                      icache_fcu_fetch_event;
  mln_event_t                      icache_fcu_fill_event;
  mln_event_t                      icache_fcu_scrub_event;

  mln_icache_bind u_bind ();

  mln_icache #(
      .PAIR_ID(0)
  ) u_icache (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .ctrl_icache_run_i       (ctrl_icache_run_i),
      .ctrl_icache_block_i     (ctrl_icache_block_i),
      .ctrl_icache_flush_i     (ctrl_icache_flush_i),
      .ctrl_icache_clear_i     (ctrl_icache_clear_i),
      .icache_ctrl_busy_o      (icache_ctrl_busy),
      .cfg_i                   (cfg_i),
      .core_icache_req_i       (core_icache_req_i),
      .icache_core_ready_o     (icache_core_ready),
      .icache_core_rsp_o       (icache_core_rsp),
      .icache_arb_rd_req_o     (icache_arb_rd_req),
      .arb_icache_grant_i      (arb_icache_grant_i),
      .arb_icache_proven_i     (arb_icache_proven_i),
      .reset_icache_ready_i    (rst_ni),
      .axi_icache_rd_rsp_i     (axi_icache_rd_rsp_i),
      .icache_arb_token_take_o (icache_arb_token_take),
      .scrub_icache_req_i      (scrub_icache_req_i),
      .icache_scrub_ack_o      (icache_scrub_ack),
      .icache_fcu_fetch_event_o(icache_fcu_fetch_event),
      .icache_fcu_fill_event_o (icache_fcu_fill_event),
      .icache_fcu_scrub_event_o(icache_fcu_scrub_event)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================

  // Every input is free after the first cycle, which starts in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

endmodule

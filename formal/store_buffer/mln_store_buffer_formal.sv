// ============================================================================
// mln_store_buffer_formal.sv : proof harness for the store buffer
// ============================================================================

module mln_store_buffer_formal
  import mln_pkg::*;
#(
  parameter bit ROLLBACK_EN = 1'b0
) (
  input logic          clk_i,
  input logic          rst_ni,
  input mln_cfg_t      cfg_i,
  input logic          ctrl_sb_run_i,
  input logic          ctrl_sb_fence_i,
  input logic          ctrl_sb_clear_i,
  input logic          ctrl_sb_restore_i,
  input logic          cmp_sb_block_i,
  input mln_data_req_t core_sb_req_i,
  input logic          cmp_sb_verify_i,
  input mln_retire_t   cmp_sb_retire_i,
  input logic          axi_sb_wr_ready_i,
  input mln_wr_rsp_t   axi_sb_wr_rsp_i,
  input logic          arb_sb_grant_i,
  input mln_rd_rsp_t   axi_sb_rd_rsp_i
);

  // ==========================================================================
  // Design
  // ==========================================================================

  logic          sb_ctrl_busy;
  logic          sb_ctrl_replay_fault;
  logic          sb_core_ready;
  mln_load_rsp_t sb_core_load_rsp;
  logic          sb_core_irq_defer;
  mln_wr_req_t   sb_axi_wr_req;
  mln_rd_req_t   sb_arb_rd_req;
  mln_event_t    sb_fcu_event;

  mln_store_buffer_bind u_bind ();

  mln_store_buffer #(
    .ROLLBACK_EN(ROLLBACK_EN)
  ) u_store_buffer (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .cfg_i                 (cfg_i),
    .ctrl_sb_run_i         (ctrl_sb_run_i),
    .ctrl_sb_fence_i       (ctrl_sb_fence_i),
    .ctrl_sb_clear_i       (ctrl_sb_clear_i),
    .ctrl_sb_restore_i     (ctrl_sb_restore_i),
    .cmp_sb_block_i        (cmp_sb_block_i),
    .sb_ctrl_busy_o        (sb_ctrl_busy),
    .sb_ctrl_replay_fault_o(sb_ctrl_replay_fault),
    .core_sb_req_i         (core_sb_req_i),
    .sb_core_ready_o       (sb_core_ready),
    .sb_core_load_rsp_o    (sb_core_load_rsp),
    .sb_core_irq_defer_o   (sb_core_irq_defer),
    .cmp_sb_verify_i       (cmp_sb_verify_i),
    .cmp_sb_retire_i       (cmp_sb_retire_i),
    .sb_axi_wr_req_o       (sb_axi_wr_req),
    .axi_sb_wr_ready_i     (axi_sb_wr_ready_i),
    .axi_sb_wr_rsp_i       (axi_sb_wr_rsp_i),
    .sb_arb_rd_req_o       (sb_arb_rd_req),
    .arb_sb_grant_i        (arb_sb_grant_i),
    .axi_sb_rd_rsp_i       (axi_sb_rd_rsp_i),
    .sb_fcu_event_o        (sb_fcu_event)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end

    // Allocation and verification only in RUN, fence and clear outside it
    if (core_sb_req_i.valid) begin
      assume (sb_core_ready && ctrl_sb_run_i);
    end
    if (cmp_sb_verify_i) begin
      assume (ctrl_sb_run_i);
    end
    if (ctrl_sb_fence_i || ctrl_sb_clear_i || ctrl_sb_restore_i) begin
      assume (!ctrl_sb_run_i);
    end

    // RESTORE follows a drain and brings no fence or clear
    if (ctrl_sb_restore_i) begin
      assume (!sb_ctrl_busy && !ctrl_sb_fence_i && !ctrl_sb_clear_i);
    end

    // The pair clear comes only after the drain
    if (ctrl_sb_clear_i) begin
      assume (!sb_ctrl_busy);
    end
  end

endmodule

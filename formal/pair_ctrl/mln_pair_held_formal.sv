// ============================================================================
// mln_pair_held_formal.sv : proof harness for a held or fenced pair
// ============================================================================

// The rollback build with the cache and the golden file cut out, so their
// outputs are free and the properties hold whatever they present.
module mln_pair_held_formal
  import mln_pkg::*;
(
  input logic                           clk_i,
  input logic                           rst_ni,
  input mln_core_out_t  [NUM_ROLES-1:0] core_pair_i,
  input mln_cfg_t                       cfg_i,
  input mln_pair_ctrl_t                 regs_pair_ctrl_i,
  input logic           [ RD_SRC_N-1:0] arb_pair_grant_i,
  input logic                           arb_pair_proven_i,
  input mln_rd_rsp_t                    axi_pair_rd_rsp_i,
  input logic                           arb_pair_overdraw_i,
  input logic                           axi_pair_wr_ready_i,
  input mln_wr_rsp_t                    axi_pair_wr_rsp_i
);

  // ==========================================================================
  // Design
  // ==========================================================================

  mln_core_in_t     [NUM_ROLES-1:0] pair_core;
  mln_retire_t                      pair_trace;
  mln_pair_status_t                 pair_regs_status;
  logic                             pair_arb_run;
  logic                             pair_arb_clear;
  mln_rd_req_t      [ RD_SRC_N-1:0] pair_arb_rd_req;
  logic             [          1:0] pair_arb_token_take;
  mln_wr_req_t                      pair_axi_wr_req;
  mln_event_t       [EVT_SRC_N-1:0] pair_fcu_event;

  mln_pair_held_bind u_bind ();

  mln_pair #(
    .PAIR_ID    (0),
    .ROLLBACK_EN(1'b1)
  ) u_pair (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .boot_addr_i          ('0),
    .core_pair_i          (core_pair_i),
    .pair_core_o          (pair_core),
    .pair_trace_o         (pair_trace),
    .cfg_i                (cfg_i),
    .regs_pair_ctrl_i     (regs_pair_ctrl_i),
    .pair_regs_status_o   (pair_regs_status),
    .pair_arb_run_o       (pair_arb_run),
    .pair_arb_clear_o     (pair_arb_clear),
    .pair_arb_rd_req_o    (pair_arb_rd_req),
    .arb_pair_grant_i     (arb_pair_grant_i),
    .arb_pair_proven_i    (arb_pair_proven_i),
    .reset_pair_ready_i   (rst_ni),
    .axi_pair_rd_rsp_i    (axi_pair_rd_rsp_i),
    .pair_arb_token_take_o(pair_arb_token_take),
    .arb_pair_overdraw_i  (arb_pair_overdraw_i),
    .pair_axi_wr_req_o    (pair_axi_wr_req),
    .axi_pair_wr_ready_i  (axi_pair_wr_ready_i),
    .axi_pair_wr_rsp_i    (axi_pair_wr_rsp_i),
    .pair_fcu_event_o     (pair_fcu_event)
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
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic stopped;

  assign stopped = (pair_regs_status.state == PAIR_HELD) || (pair_regs_status.state == PAIR_FENCED);

  always_comb begin
    if (rst_ni && stopped) begin
      // Nothing new on the read or write channels
      for (int unsigned source = 0; source < RD_SRC_N; source++) begin
        assert (!pair_arb_rd_req[source].valid);
      end
      assert (!pair_axi_wr_req.valid);

      // Both cores held in reset with closed ports. The shadow can still see
      // the last words of a restore cut by a double error, two cycles late,
      // and discards them with the rest of that restore.
      for (int unsigned role = 0; role < NUM_ROLES; role++) begin
        assert (!pair_core[role].rst_n);
        assert (!pair_core[role].fetch_ready && !pair_core[role].data_ready);
      end
      assert (!pair_core[ROLE_MAIN].restore.valid);
    end
  end

endmodule

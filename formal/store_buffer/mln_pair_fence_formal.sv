// ============================================================================
// mln_pair_fence_formal.sv : proof harness for a fenced pair
// ============================================================================

// The cache is cut out of this proof and its outputs are left free, so the
// properties hold whatever the cache requests.
module mln_pair_fence_formal
  import mln_pkg::*;
#(
  parameter bit ROLLBACK_EN = 1'b0
) (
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

  mln_pair #(
    .PAIR_ID    (0),
    .ROLLBACK_EN(ROLLBACK_EN)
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

  // Main core inputs of the last two cycles, and whether a token take was
  // in flight in the last cycle of DRAIN
  mln_core_in_t [SKEW_CYCLES-1:0] main_in_q;
  logic         [SKEW_CYCLES-1:0] main_in_known_q;
  logic                           take_in_drain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_in_q       <= '0;
      main_in_known_q <= '0;
      take_in_drain_q <= 1'b0;
    end else begin
      main_in_q       <= {main_in_q[0], pair_core[ROLE_MAIN]};
      main_in_known_q <= {main_in_known_q[0], 1'b1};
      take_in_drain_q <= (pair_regs_status.state == PAIR_DRAIN) && (pair_arb_token_take != '0);
    end
  end

  always_comb begin
    if (rst_ni) begin
      // A pair out of RUN, fenced ones included, asks for no read
      for (int unsigned source = 0; source < RD_SRC_N; source++) begin
        if (pair_arb_rd_req[source].valid) begin
          assert (pair_arb_run && (pair_regs_status.state == PAIR_RUN));
        end
      end

      // The pair clear comes only with RESET, never with FENCED
      if (pair_arb_clear) begin
        assert (pair_regs_status.state == PAIR_RESET);
      end

      // A drain does not end while a token take may still overdraw
      if (take_in_drain_q) begin
        assert (pair_regs_status.state == PAIR_DRAIN);
      end

      // Cores held in reset and closed ports outside RUN
      if (!pair_arb_run) begin
        assert (!pair_core[ROLE_MAIN].rst_n);
        assert (!pair_core[ROLE_MAIN].fetch_ready && !pair_core[ROLE_MAIN].data_ready);
        assert (!pair_core[ROLE_MAIN].fetch_rsp.valid && !pair_core[ROLE_MAIN].load_rsp.valid);
      end

      // The shadow sees exactly the main core's inputs two cycles late
      if (main_in_known_q[SKEW_CYCLES-1]) begin
        assert (pair_core[ROLE_SHADOW] == main_in_q[SKEW_CYCLES-1]);
      end else begin
        assert (!pair_core[ROLE_SHADOW].rst_n);
      end
    end
  end

endmodule

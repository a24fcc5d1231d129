// ============================================================================
// mln_dcls_top.sv : four-pair lockstep safety subsystem
// ============================================================================

module mln_dcls_top
  import mln_pkg::*;
#(
  parameter bit ROLLBACK_EN = 1'b1,
  parameter bit SCRUBBER_EN = 1'b1
) (
  input  logic                                        clk_i,
  input  logic                                        rst_ni,

  // Reset vector of each pair's cores, stable while the pair is in reset
  input  logic          [NUM_PAIRS-1:0][XLEN-1:0]      boot_addr_i,

  // Cores, indexed by pair and role
  input  mln_core_out_t [NUM_PAIRS-1:0][NUM_ROLES-1:0] core_dcls_i,
  output mln_core_in_t  [NUM_PAIRS-1:0][NUM_ROLES-1:0] dcls_core_o,

  // Verified retire stream per pair
  output mln_retire_t   [NUM_PAIRS-1:0]                dcls_trace_o,

  // AXI4 master
  output mln_axi_ax_t                                 axi_aw_o,
  input  logic                                        axi_aw_ready_i,
  output mln_axi_w_t                                  axi_w_o,
  input  logic                                        axi_w_ready_i,
  input  mln_axi_b_t                                  axi_b_i,
  output logic                                        axi_b_ready_o,
  output mln_axi_ax_t                                 axi_ar_o,
  input  logic                                        axi_ar_ready_i,
  input  mln_axi_r_t                                  axi_r_i,
  output logic                                        axi_r_ready_o,

  // APB4 slave
  input  logic                                        apb_psel_i,
  input  logic                                        apb_penable_i,
  input  logic                                        apb_pwrite_i,
  input  logic [APB_ADDR_W-1:0]                       apb_paddr_i,
  input  logic [APB_DATA_W-1:0]                       apb_pwdata_i,
  input  logic [APB_DATA_W/8-1:0]                     apb_pstrb_i,
  input  logic [2:0]                                  apb_pprot_i,
  output logic [APB_DATA_W-1:0]                       apb_prdata_o,
  output logic                                        apb_pready_o,
  output logic                                        apb_pslverr_o,

  // Interrupts to the safety manager
  output logic [NUM_PAIRS-1:0]                        irq_error_o,
  output logic [NUM_PAIRS-1:0]                        irq_fatal_o
);

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic rst_sync_n;
  logic reset_ready;
  logic reset_pair_ready;

  mln_reset_sync u_reset_sync (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .rst_no        (rst_sync_n),
    .ready_o       (reset_ready),
    .ready_pairs_o (reset_pair_ready)
  );

  // ==========================================================================
  // Interconnect
  // ==========================================================================

  mln_cfg_t                                       cfg;
  mln_pair_ctrl_t   [NUM_PAIRS-1:0]               regs_pair_ctrl;
  mln_pair_status_t [NUM_PAIRS-1:0]               pair_regs_status;
  logic             [NUM_PAIRS-1:0]               pair_arb_run;
  logic             [NUM_PAIRS-1:0]               pair_arb_clear;

  mln_rd_req_t      [NUM_PAIRS-1:0][RD_SRC_N-1:0] pair_arb_rd_req;
  logic             [NUM_PAIRS-1:0][RD_SRC_N-1:0] arb_pair_grant;
  logic             [NUM_PAIRS-1:0]               arb_pair_proven;
  mln_rd_issue_t                                  arb_axi_rd;
  logic                                           axi_arb_ar_free;
  logic             [NUM_PAIRS-1:0]               axi_arb_rd_done;
  logic             [NUM_PAIRS-1:0]               axi_arb_fill_clean;
  mln_rd_rsp_t      [NUM_PAIRS-1:0]               axi_pair_rd_rsp;

  logic             [NUM_PAIRS-1:0][1:0]          pair_arb_token_take;
  logic             [NUM_PAIRS-1:0]               arb_pair_overdraw;
  logic             [NUM_PAIRS-1:0]               arb_regs_demoted;
  logic             [NUM_PAIRS-1:0][3:0]          arb_regs_tokens;

  mln_wr_req_t      [NUM_PAIRS-1:0]               pair_axi_wr_req;
  logic             [NUM_PAIRS-1:0]               axi_pair_wr_ready;
  mln_wr_rsp_t      [NUM_PAIRS-1:0]               axi_pair_wr_rsp;

  mln_event_t       [NUM_PAIRS-1:0][EVT_SRC_N-1:0] pair_fcu_event;

  // ==========================================================================
  // Pairs
  // ==========================================================================

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_pair
    mln_pair #(
      .PAIR_ID     (p),
      .ROLLBACK_EN (ROLLBACK_EN),
      .SCRUBBER_EN (SCRUBBER_EN)
    ) u_pair (
      .clk_i                 (clk_i),
      .rst_ni                (rst_sync_n),
      .reset_pair_ready_i    (reset_pair_ready),
      .boot_addr_i           (boot_addr_i[p]),
      .core_pair_i           (core_dcls_i[p]),
      .pair_core_o           (dcls_core_o[p]),
      .pair_trace_o          (dcls_trace_o[p]),
      .cfg_i                 (cfg),
      .regs_pair_ctrl_i      (regs_pair_ctrl[p]),
      .pair_regs_status_o    (pair_regs_status[p]),
      .pair_arb_run_o        (pair_arb_run[p]),
      .pair_arb_clear_o      (pair_arb_clear[p]),
      .pair_arb_rd_req_o     (pair_arb_rd_req[p]),
      .arb_pair_grant_i      (arb_pair_grant[p]),
      .arb_pair_proven_i     (arb_pair_proven[p]),
      .axi_pair_rd_rsp_i     (axi_pair_rd_rsp[p]),
      .pair_arb_token_take_o (pair_arb_token_take[p]),
      .arb_pair_overdraw_i   (arb_pair_overdraw[p]),
      .pair_axi_wr_req_o     (pair_axi_wr_req[p]),
      .axi_pair_wr_ready_i   (axi_pair_wr_ready[p]),
      .axi_pair_wr_rsp_i     (axi_pair_wr_rsp[p]),
      .pair_fcu_event_o      (pair_fcu_event[p])
    );
  end

  // ==========================================================================
  // Fill arbiter and token buckets
  // ==========================================================================

  mln_fill_arbiter u_fill_arbiter (
    .clk_i                 (clk_i),
    .rst_ni                (rst_sync_n),
    .cfg_i                 (cfg),
    .pair_arb_run_i        (pair_arb_run),
    .pair_arb_clear_i      (pair_arb_clear),
    .pair_arb_rd_req_i     (pair_arb_rd_req),
    .arb_pair_grant_o      (arb_pair_grant),
    .arb_pair_proven_o     (arb_pair_proven),
    .arb_axi_rd_o          (arb_axi_rd),
    .axi_arb_ar_free_i     (axi_arb_ar_free),
    .axi_arb_rd_done_i     (axi_arb_rd_done),
    .axi_arb_fill_clean_i  (axi_arb_fill_clean),
    .pair_arb_token_take_i (pair_arb_token_take),
    .arb_pair_overdraw_o   (arb_pair_overdraw),
    .arb_regs_demoted_o    (arb_regs_demoted),
    .arb_regs_tokens_o     (arb_regs_tokens)
  );

  // ==========================================================================
  // AXI master
  // ==========================================================================

  mln_axi_master u_axi_master (
    .clk_i               (clk_i),
    .rst_ni              (rst_sync_n),
    .reset_axi_ready_i   (reset_ready),
    .arb_axi_rd_i        (arb_axi_rd),
    .axi_arb_ar_free_o   (axi_arb_ar_free),
    .axi_arb_rd_done_o   (axi_arb_rd_done),
    .axi_arb_fill_clean_o(axi_arb_fill_clean),
    .axi_pair_rd_rsp_o   (axi_pair_rd_rsp),
    .pair_axi_wr_req_i   (pair_axi_wr_req),
    .axi_pair_wr_ready_o (axi_pair_wr_ready),
    .axi_pair_wr_rsp_o   (axi_pair_wr_rsp),
    .axi_aw_o            (axi_aw_o),
    .axi_aw_ready_i      (axi_aw_ready_i),
    .axi_w_o             (axi_w_o),
    .axi_w_ready_i       (axi_w_ready_i),
    .axi_b_i             (axi_b_i),
    .axi_b_ready_o       (axi_b_ready_o),
    .axi_ar_o            (axi_ar_o),
    .axi_ar_ready_i      (axi_ar_ready_i),
    .axi_r_i             (axi_r_i),
    .axi_r_ready_o       (axi_r_ready_o)
  );

  // ==========================================================================
  // Fault collection unit and registers
  // ==========================================================================

  mln_fault_unit #(
    .ROLLBACK_EN (ROLLBACK_EN),
    .SCRUBBER_EN (SCRUBBER_EN)
  ) u_fault_unit (
    .clk_i              (clk_i),
    .rst_ni             (rst_sync_n),
    .reset_regs_ready_i (reset_ready),
    .pair_fcu_event_i   (pair_fcu_event),
    .pair_regs_status_i (pair_regs_status),
    .arb_regs_demoted_i (arb_regs_demoted),
    .arb_regs_tokens_i  (arb_regs_tokens),
    .regs_cfg_o         (cfg),
    .regs_pair_ctrl_o   (regs_pair_ctrl),
    .apb_psel_i         (apb_psel_i),
    .apb_penable_i      (apb_penable_i),
    .apb_pwrite_i       (apb_pwrite_i),
    .apb_paddr_i        (apb_paddr_i),
    .apb_pwdata_i       (apb_pwdata_i),
    .apb_pstrb_i        (apb_pstrb_i),
    .apb_pprot_i        (apb_pprot_i),
    .apb_prdata_o       (apb_prdata_o),
    .apb_pready_o       (apb_pready_o),
    .apb_pslverr_o      (apb_pslverr_o),
    .irq_error_o        (irq_error_o),
    .irq_fatal_o        (irq_fatal_o)
  );

endmodule

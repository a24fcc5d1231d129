// ============================================================================
// mln_pair_ctrl_formal.sv : proof harness for the pair controller
// ============================================================================

module mln_pair_ctrl_formal
  import mln_pkg::*;
(
  input logic                     clk_i,
  input logic                     rst_ni,
  input mln_pair_ctrl_t           regs_ctrl_i,
  input logic              [15:0] regs_ctrl_retry_window_i,
  input logic                     cmp_ctrl_mismatch_i,
  input logic              [ 2:0] cmp_ctrl_mask_i,
  input logic                     arb_ctrl_overdraw_i,
  input logic                     sb_ctrl_replay_fault_i,
  input logic                     icache_ctrl_token_take_i,
  input logic                     icache_ctrl_busy_i,
  input logic                     sb_ctrl_busy_i,
  input logic                     cq_ctrl_empty_i,
  input logic                     cmp_ctrl_commit_i,
  input logic                     golden_ctrl_init_done_i,
  input logic                     golden_ctrl_restore_last_i,
  input mln_golden_error_t        golden_ctrl_error_i,
  input logic                     golden_ctrl_unusable_i,
  input logic                     scrub_ctrl_sweep_done_i
);

  // ==========================================================================
  // Design
  // ==========================================================================

  mln_pair_status_t ctrl_regs_status;
  logic             ctrl_golden_init;
  logic             ctrl_golden_restore;
  logic             ctrl_run;
  logic             ctrl_fence;
  logic             ctrl_clear;
  mln_event_t       ctrl_fcu_event;

  mln_pair_ctrl_bind u_bind ();

  mln_pair_ctrl #(
    .ROLLBACK_EN(1'b1)
  ) u_pair_ctrl (
    .clk_i                     (clk_i),
    .rst_ni                    (rst_ni),
    .regs_ctrl_i               (regs_ctrl_i),
    .regs_ctrl_retry_window_i  (regs_ctrl_retry_window_i),
    .ctrl_regs_status_o        (ctrl_regs_status),
    .cmp_ctrl_mismatch_i       (cmp_ctrl_mismatch_i),
    .cmp_ctrl_mask_i           (cmp_ctrl_mask_i),
    .arb_ctrl_overdraw_i       (arb_ctrl_overdraw_i),
    .sb_ctrl_replay_fault_i    (sb_ctrl_replay_fault_i),
    .icache_ctrl_token_take_i  (icache_ctrl_token_take_i),
    .icache_ctrl_busy_i        (icache_ctrl_busy_i),
    .sb_ctrl_busy_i            (sb_ctrl_busy_i),
    .cq_ctrl_empty_i           (cq_ctrl_empty_i),
    .cmp_ctrl_commit_i         (cmp_ctrl_commit_i),
    .golden_ctrl_init_done_i   (golden_ctrl_init_done_i),
    .golden_ctrl_restore_last_i(golden_ctrl_restore_last_i),
    .golden_ctrl_error_i       (golden_ctrl_error_i),
    .golden_ctrl_unusable_i    (golden_ctrl_unusable_i),
    .ctrl_golden_init_o        (ctrl_golden_init),
    .ctrl_golden_restore_o     (ctrl_golden_restore),
    .scrub_ctrl_sweep_done_i   (scrub_ctrl_sweep_done_i),
    .ctrl_run_o                (ctrl_run),
    .ctrl_fence_o              (ctrl_fence),
    .ctrl_clear_o              (ctrl_clear),
    .ctrl_fcu_event_o          (ctrl_fcu_event)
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

endmodule

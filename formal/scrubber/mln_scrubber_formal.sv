// ============================================================================
// mln_scrubber_formal.sv : proof harness for the scrubber sweep bound
// ============================================================================

module mln_scrubber_formal
  import mln_pkg::*;
#(
  parameter bit          GOLDEN_EN   = 1'b1,
  parameter int unsigned SWEEP_ROWS  = 4,
  parameter int unsigned SWEEP_WORDS = 3
) (
  input logic       clk_i,
  input logic       rst_ni,
  input mln_cfg_t   cfg_i,
  input logic       ctrl_scrub_clear_i,
  input logic       ctrl_scrub_pause_i,
  input logic       icache_scrub_ack_i,
  input mln_event_t icache_scrub_event_i,
  input logic       golden_scrub_ack_i,
  input mln_event_t golden_scrub_event_i
);

  // ==========================================================================
  // Design
  // ==========================================================================

  mln_scrub_req_t        scrub_icache_req;
  mln_golden_scrub_req_t scrub_golden_req;
  mln_event_t            scrub_fcu_event;
  logic                  scrub_ctrl_sweep_done;

  mln_scrubber_bind u_bind ();

  mln_scrubber #(
    .GOLDEN_EN  (GOLDEN_EN),
    .SWEEP_ROWS (SWEEP_ROWS),
    .SWEEP_WORDS(SWEEP_WORDS)
  ) u_scrubber (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .cfg_i                  (cfg_i),
    .ctrl_scrub_clear_i     (ctrl_scrub_clear_i),
    .ctrl_scrub_pause_i     (ctrl_scrub_pause_i),
    .scrub_icache_req_o     (scrub_icache_req),
    .icache_scrub_ack_i     (icache_scrub_ack_i),
    .icache_scrub_event_i   (icache_scrub_event_i),
    .scrub_golden_req_o     (scrub_golden_req),
    .golden_scrub_ack_i     (golden_scrub_ack_i),
    .golden_scrub_event_i   (golden_scrub_event_i),
    .scrub_fcu_event_o      (scrub_fcu_event),
    .scrub_ctrl_sweep_done_o(scrub_ctrl_sweep_done)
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

// ============================================================================
// mln_icache_props.sv : instruction cache properties for the proof
// ============================================================================

module mln_icache_props
  import mln_pkg::*;
  import mln_icache_pkg::*;
(
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               ctrl_icache_flush_i,
    input logic                               ctrl_icache_clear_i,
    input mln_fetch_rsp_t                     icache_core_rsp_o,
    input logic                               pipe_f3_fetch,
    input logic                               pipe_f3_hit,
    input logic             [ ECC_CODE_W-1:0] pipe_f3_code,
    input logic                               pipe_f2_fetch,
    input logic                               fwd_valid,
    input mln_icache_wait_e                   replay_wait,
    input logic             [TRACK_PTR_W-1:0] replay_count,
    input logic             [TRACK_PTR_W-1:0] replay_issued
);

  logic                   kill;
  logic [       XLEN-1:0] reference_data;
  logic [ECC_CHECK_W-1:0] reference_syndrome;
  logic                   reference_single;
  logic                   reference_double;
  logic                   f3_bad_q;

  assign kill = ctrl_icache_flush_i || ctrl_icache_clear_i;

  mln_secded_dec u_reference_dec (
      .code_i        (pipe_f3_code),
      .data_o        (reference_data),
      .syndrome_o    (reference_syndrome),
      .single_error_o(reference_single),
      .double_error_o(reference_double)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) f3_bad_q <= 1'b0;
    else
      f3_bad_q <= pipe_f3_fetch && !kill && pipe_f3_hit && (reference_single || reference_double);
  end

  // ==========================================================================
  // Property
  // ==========================================================================

  // No word read with a nonzero syndrome is answered as good
  a_no_good_from_bad_line :
  assert property (@(posedge clk_i)
    !(rst_ni && f3_bad_q && icache_core_rsp_o.valid && !icache_core_rsp_o.error));

  // ==========================================================================
  // Induction helpers
  // ==========================================================================

  // Fetches in F2 and F3 are exactly the issued and unanswered queue entries
  logic [TRACK_PTR_W-1:0] in_flight;

  assign in_flight = TRACK_PTR_W'(pipe_f2_fetch) + TRACK_PTR_W'(pipe_f3_fetch);

  a_queue_order :
  assert property (@(posedge clk_i)
    !rst_ni || (replay_issued <= replay_count && replay_count <= TRACK_PTR_W'(TRACK_DEPTH)));

  a_in_flight :
  assert property (@(posedge clk_i) !rst_ni || replay_issued == in_flight);

  // The oldest fetch waits with nothing issued behind it
  a_wait_holds_oldest :
  assert property (@(posedge clk_i)
    !rst_ni || replay_wait == WAIT_NONE || (replay_issued == '0 && replay_count != '0));

  a_forward_while_waiting :
  assert property (@(posedge clk_i) !(rst_ni && fwd_valid && replay_wait != WAIT_SLOT));

endmodule

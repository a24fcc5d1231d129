// ============================================================================
// mln_token_bucket.sv : per-pair error token bucket with timed refill
// ============================================================================

module mln_token_bucket #(
  parameter int unsigned BUCKET_W = 4,
  parameter int unsigned PERIOD_W = 16
) (
  input logic clk_i,
  input logic rst_ni,

  input logic                clear_i,
  input logic [BUCKET_W-1:0] depth_i,
  input logic [PERIOD_W-1:0] period_i,
  input logic [         1:0] take_i,

  output logic [BUCKET_W-1:0] tokens_o,
  output logic                below_o,
  output logic                overdraw_o
);

  // ==========================================================================
  // State
  // ==========================================================================

  // The bucket holds the number of tokens spent rather than the number left,
  // so a full bucket stays full when software changes the depth.
  logic [BUCKET_W-1:0] spent_q;
  logic [BUCKET_W-1:0] spent_d;
  logic [PERIOD_W-1:0] period_count_q;
  logic [PERIOD_W-1:0] period_count_d;
  logic                overdraw_q;
  logic                overdraw_d;
  logic                frozen_q;
  logic                frozen_d;

  // ==========================================================================
  // Refill timer
  // ==========================================================================

  logic                below;
  logic                refill_due_q;
  logic                refill_due_d;
  logic                refill;

  // From an overdraw to the next clear the bucket is not refilled. An
  // overdraw always fences the pair, and only a pair clear ends the fence,
  // so a fenced pair keeps showing an empty bucket until it is reset.
  assign below  = spent_q != '0;
  assign refill = below && refill_due_q && !frozen_q;

  always_comb begin
    if (!below || refill || frozen_q) begin
      period_count_d = '0;
    end else begin
      period_count_d = period_count_q + 1'b1;
    end
  end

  // The period compare is made a cycle early on the next count, so the
  // 17-bit compare is off the path into spent_q. A new period therefore
  // takes effect one cycle after it is written.
  always_comb begin
    if (!below || refill) begin
      refill_due_d = period_i[PERIOD_W-1:1] == '0;
    end else begin
      refill_due_d = ({1'b0, period_count_q} + (PERIOD_W + 1)'(2'd2)) >= {1'b0, period_i};
    end
  end

  // ==========================================================================
  // Take and overdraw
  // ==========================================================================

  logic [BUCKET_W-1:0] spent_after_refill;
  logic [BUCKET_W-1:0] available;
  logic [         1:0] take_count;
  // The carry bit only matters on an overdraw, which takes the other arm
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  BUCKET_W:0] spent_after_take;
  /* verilator lint_on UNUSEDSIGNAL */

  assign spent_after_refill = spent_q - BUCKET_W'(refill);
  assign available          = (depth_i > spent_after_refill) ? depth_i - spent_after_refill : '0;
  assign take_count         = 2'(take_i[0]) + 2'(take_i[1]);
  assign spent_after_take   = {1'b0, spent_after_refill} + (BUCKET_W + 1)'(take_count);
  assign overdraw_d         = (BUCKET_W'(take_count) > available);
  assign frozen_d           = frozen_q || overdraw_d;

  // An overdraw empties the bucket. Spent tokens above a lowered depth are
  // kept, so they are refilled before the bucket holds tokens again.
  always_comb begin
    if (overdraw_d) begin
      spent_d = (spent_after_refill > depth_i) ? spent_after_refill : depth_i;
    end else begin
      spent_d = spent_after_take[BUCKET_W-1:0];
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spent_q        <= '0;
      period_count_q <= '0;
      refill_due_q   <= 1'b0;
      overdraw_q     <= 1'b0;
      frozen_q       <= 1'b0;
    end else if (clear_i) begin
      spent_q        <= '0;
      period_count_q <= '0;
      refill_due_q   <= 1'b0;
      overdraw_q     <= 1'b0;
      frozen_q       <= 1'b0;
    end else begin
      spent_q        <= spent_d;
      period_count_q <= period_count_d;
      refill_due_q   <= refill_due_d;
      overdraw_q     <= overdraw_d;
      frozen_q       <= frozen_d;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign tokens_o   = (depth_i > spent_q) ? depth_i - spent_q : '0;
  assign below_o    = below;
  assign overdraw_o = overdraw_q;

endmodule

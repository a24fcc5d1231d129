// ============================================================================
// mln_token_bucket_cover.sv : token bucket depth change cover points
// ============================================================================

/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module mln_token_bucket_cover #(
    parameter int unsigned BUCKET_W = 4,
    parameter int unsigned PERIOD_W = 16
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                clear_i,
    input logic [BUCKET_W-1:0] depth_i,
    input logic [PERIOD_W-1:0] period_i,
    input logic [         1:0] take_i,
    input logic [BUCKET_W-1:0] tokens_o
);

  logic [BUCKET_W-1:0] depth_q;
  logic [BUCKET_W-1:0] tokens_q;
  logic [BUCKET_W-1:0] lowered_from_q;
  logic                lowered_q;
  logic                lowered;

  // The tokens follow the depth in the same cycle, so a bucket that had tokens
  // and shows none right after the depth drops has a spent count at or above
  // the new depth
  assign lowered = (depth_i < depth_q) && (tokens_q != '0) && (tokens_o == '0);

  // Lowered state, left at the first token shown or at a clear
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      depth_q        <= '0;
      tokens_q       <= '0;
      lowered_from_q <= '0;
      lowered_q      <= 1'b0;
    end else begin
      depth_q  <= depth_i;
      tokens_q <= tokens_o;
      if (clear_i || (tokens_o != '0)) begin
        lowered_q <= 1'b0;
      end else if (lowered) begin
        lowered_q      <= 1'b1;
        lowered_from_q <= depth_q;
      end
    end
  end

  // ==========================================================================
  // C18 depth lowered below the spent count
  // ==========================================================================

  // verilog_format: off
  c18_depth_lowered_to_spent :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lowered);

  c18_depth_raised_back :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    lowered_q && (depth_i >= lowered_from_q) && (tokens_o != '0));

  c18_take_with_no_token :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    lowered_q && !clear_i && (tokens_o == '0) && (take_i != '0));
  // verilog_format: on

endmodule

// ============================================================================
// mln_rf_1r1w_flops.sv : proof stand-in register file held in flops
// ============================================================================

// A read and a write of the same row in one cycle return the old word, as in
// the wrapper.
module mln_rf_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 72
) (
    input  logic                     clk_i,
    input  logic                     re_i,
    input  logic [$clog2(DEPTH)-1:0] raddr_i,
    output logic [        WIDTH-1:0] rdata_o,
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] waddr_i,
    input  logic [        WIDTH-1:0] wdata_i
);

  logic [DEPTH-1:0][WIDTH-1:0] rows_q;
  logic [      WIDTH-1:0]      rdata_q;

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      rows_q[waddr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_q <= rows_q[raddr_i];
    end
  end

  assign rdata_o = rdata_q;

endmodule

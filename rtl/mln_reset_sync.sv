// ============================================================================
// mln_reset_sync.sv : two-flop reset synchronizer
// ============================================================================

module mln_reset_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no,
    output logic ready_o
);

  logic first_q;
  logic last_q;
  logic ready_q;

  // Stages kept as separate flops, because the last one drives asynchronous
  // resets and the first one only data inputs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b0;
      last_q  <= 1'b0;
    end else begin
      first_q <= 1'b1;
      last_q  <= first_q;
    end
  end

  // Copy of the last stage for the ready outputs at the block ports. It
  // follows the synchronized reset cycle for cycle but drives only a few
  // loads, so the ports do not wait for the reset buffer tree.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= first_q;
    end
  end

  assign rst_no  = last_q;
  assign ready_o = ready_q;

endmodule

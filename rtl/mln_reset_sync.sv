// ============================================================================
// mln_reset_sync.sv : two-flop reset synchronizer
// ============================================================================

module mln_reset_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no,
    output logic ready_o,
    output logic ready_pairs_o
);

  logic first_q;
  logic last_q;
  logic ready_q;
  logic ready_pairs_q;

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

  // Copies of the last stage for logic that must act in the first cycle
  // after reset: one for the ready outputs at the block ports, one for the
  // pairs. They follow the synchronized reset cycle for cycle but drive only
  // a few loads, so neither waits for the reset buffer tree.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q       <= 1'b0;
      ready_pairs_q <= 1'b0;
    end else begin
      ready_q       <= first_q;
      ready_pairs_q <= first_q;
    end
  end

  assign rst_no        = last_q;
  assign ready_o       = ready_q;
  assign ready_pairs_o = ready_pairs_q;

endmodule

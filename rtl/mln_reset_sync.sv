// ============================================================================
// mln_reset_sync.sv : two-flop reset synchronizer
// ============================================================================

module mln_reset_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no,
    output logic ready_o
);

  logic [1:0] sync_q;
  logic       ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  // Copy of the last stage for the ready outputs at the block ports. It
  // follows the synchronized reset cycle for cycle but drives only a few
  // loads, so the ports do not wait for the reset buffer tree.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= sync_q[0];
    end
  end

  assign rst_no  = sync_q[1];
  assign ready_o = ready_q;

endmodule

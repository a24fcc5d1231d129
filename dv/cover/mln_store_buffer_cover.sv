// ============================================================================
// mln_store_buffer_cover.sv : replay slot cover point
// ============================================================================

/* verilator lint_off SYNCASYNCNET */
module mln_store_buffer_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic replay_hit
);

  // ==========================================================================
  // C22 replay slot hit
  // ==========================================================================

  // verilog_format: off
  c22_replay_slot_hit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) replay_hit);
  // verilog_format: on

endmodule

// ============================================================================
// mln_golden_file_cover.sv : scrub write-back cover point
// ============================================================================

/* verilator lint_off SYNCASYNCNET */
module mln_golden_file_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic wb_valid_q,
    input logic wb_cancel_q,
    input logic wb_stream_q
);

  // ==========================================================================
  // C23 scrub write-back cancelled by a commit
  // ==========================================================================

  // verilog_format: off
  c23_scrub_write_back_cancelled :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wb_valid_q && wb_cancel_q && !wb_stream_q);
  // verilog_format: on

endmodule

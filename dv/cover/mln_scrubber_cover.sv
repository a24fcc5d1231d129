// ============================================================================
// mln_scrubber_cover.sv : golden finding cover point
// ============================================================================

/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module mln_scrubber_cover
  import mln_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input mln_event_t golden_scrub_event_i
);

  // ==========================================================================
  // C24 golden double error found by a sweep
  // ==========================================================================

  // verilog_format: off
  c24_sweep_golden_double :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    golden_scrub_event_i.valid && (golden_scrub_event_i.kind == EVT_GOLDEN_DOUBLE));
  // verilog_format: on

endmodule

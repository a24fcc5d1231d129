// ============================================================================
// mln_commit_queue_checker.sv : commit queue bounds and order
// ============================================================================

// The checker reads only the fields that each rule needs, and its properties
// sample the reset synchronously through disable iff.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module mln_commit_queue_checker
  import mln_pkg::*;
(
  input logic              clk_i,
  input logic              rst_ni,
  input logic              ctrl_cq_drop_i,
  input logic              ctrl_cq_clear_i,
  input mln_retire_t       cmp_cq_record_i,
  input mln_retire_t       cq_commit_o,
  input logic              cq_empty_o,
  input logic              push,
  input logic        [2:0] head_q,
  input logic        [2:0] commit_q,
  input logic        [2:0] tail_q
);

  // Properties are laid out by hand
  // verilog_format: off

  localparam logic [2:0] CQ_DEPTH = 3'd4;

  logic [2:0] count;
  logic [2:0] committed;

  assign count     = tail_q - head_q;
  assign committed = commit_q - head_q;

  // ==========================================================================
  // Bounds
  // ==========================================================================

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (count <= CQ_DEPTH) && (committed <= count))
  else $error("commit queue pointers out of order");

  // At most three records of one instruction wait for its final record
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    3'(count - committed) < CQ_DEPTH)
  else $error("more than four records in one instruction");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmp_cq_record_i.valid |-> push)
  else $error("compared record lost at the commit queue");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cq_empty_o == (count == '0))
  else $error("empty flag disagrees with the count");

  // ==========================================================================
  // Commit port
  // ==========================================================================

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cq_commit_o.valid |-> (committed != '0))
  else $error("record released before its final record was compared");

  // No backpressure on the commit port
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (committed != '0) && !ctrl_cq_clear_i |-> cq_commit_o.valid)
  else $error("committed record held back");

  // verilog_format: on

endmodule

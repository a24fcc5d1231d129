// ============================================================================
// mln_golden_file_checker.sv : golden file write sources and restore stream
// ============================================================================

// The checker reads only the fields that each rule needs, and its properties
// sample the reset synchronously through disable iff.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module mln_golden_file_checker
  import mln_pkg::*;
(
  input logic                  clk_i,
  input logic                  rst_ni,
  input logic                  ctrl_golden_init_i,
  input logic                  golden_ctrl_init_done_o,
  input logic                  ctrl_golden_restore_i,
  input mln_restore_t          golden_core_restore_o,
  input mln_golden_error_t     golden_ctrl_error_o,
  input mln_retire_t           cq_golden_commit_i,
  input mln_golden_scrub_req_t scrub_golden_req_i,
  input logic                  golden_scrub_ack_o,
  input mln_event_t            golden_scrub_event_o,
  input logic                  rf_write,
  input logic                  init_active_q,
  input logic                  commit_valid_q,
  input logic                  rd_write,
  input logic                  rf_fix,
  input logic                  scrub_wb_valid_q,
  input logic                  stream_active_q,
  input logic [3:0]            count_delta,
  input logic                  count_delta_double
);

  // Properties are laid out by hand
  // verilog_format: off

  localparam logic [RESTORE_TARGET_W-1:0] LAST_TARGET = RESTORE_COUNT;

  // ==========================================================================
  // Register file writes
  // ==========================================================================

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rf_write |-> init_active_q || (rd_write && commit_valid_q) || (rf_fix && scrub_wb_valid_q))
  else $error("golden register file written without a commit, initialisation or write-back");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rf_write && !init_active_q && !rf_fix |-> $past(cq_golden_commit_i.valid))
  else $error("golden register file written without a committed record");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rf_fix |-> !rd_write && !init_active_q)
  else $error("scrub write-back took the port from a commit");

  // ==========================================================================
  // Retire count
  // ==========================================================================

  // A fold starts at four. Records still in flight when a restore blocks the
  // fold can add two more.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !count_delta_double |-> count_delta <= 4'd6)
  else $error("retire count delta at %0d", count_delta);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stream_active_q |-> !cq_golden_commit_i.valid)
  else $error("record committed during a restore stream");

  // ==========================================================================
  // Restore stream
  // ==========================================================================

  // A stream that has sent its last word or hit a double error sends nothing
  // more until the level drops
  logic stream_ended_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_ended_q <= 1'b0;
    end else if (!ctrl_golden_restore_i) begin
      stream_ended_q <= 1'b0;
    end else if (golden_core_restore_o.last
                 || (golden_ctrl_error_o.valid && golden_ctrl_error_o.uncorrectable)) begin
      stream_ended_q <= 1'b1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !ctrl_golden_restore_i |-> !golden_core_restore_o.valid && !golden_ctrl_error_o.valid)
  else $error("restore word while the level is low");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    golden_core_restore_o.valid |-> !stream_ended_q)
  else $error("restore word after the end of the stream");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    golden_core_restore_o.valid && !$past(golden_core_restore_o.valid) |-> golden_core_restore_o.target == RESTORE_PC)
  else $error("restore stream starts at target %0d", golden_core_restore_o.target);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    golden_core_restore_o.valid && golden_core_restore_o.target != LAST_TARGET
      |=> !ctrl_golden_restore_i
          || (golden_ctrl_error_o.valid && golden_ctrl_error_o.uncorrectable)
          || (golden_core_restore_o.valid
              && golden_core_restore_o.target == $past(golden_core_restore_o.target) + 1'b1))
  else $error("restore stream skips or repeats a target");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    golden_core_restore_o.last == (golden_core_restore_o.valid && golden_core_restore_o.target == LAST_TARGET))
  else $error("last flag not exactly on target 80");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    golden_ctrl_error_o.valid && golden_ctrl_error_o.uncorrectable |-> !golden_core_restore_o.valid)
  else $error("word with a double error sent");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    golden_ctrl_error_o.valid && !golden_ctrl_error_o.uncorrectable
      |-> golden_core_restore_o.valid && golden_core_restore_o.target == golden_ctrl_error_o.target)
  else $error("corrected error reported outside its word's cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $rose(ctrl_golden_restore_i) && golden_ctrl_init_done_o && !ctrl_golden_init_i
      |-> ##[1:4] (golden_core_restore_o.valid || golden_ctrl_error_o.valid || !ctrl_golden_restore_i))
  else $error("first restore word more than four cycles after the rise");

  // ==========================================================================
  // Scrub port
  // ==========================================================================

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    golden_scrub_ack_o |-> scrub_golden_req_i.valid && !ctrl_golden_restore_i && !init_active_q
                           && !stream_active_q)
  else $error("scrub acknowledged during a restore or an initialisation");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    scrub_golden_req_i.valid |-> scrub_golden_req_i.target <= LAST_TARGET)
  else $error("scrub request for target %0d", scrub_golden_req_i.target);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    golden_scrub_event_o.valid |-> golden_scrub_event_o.kind inside {EVT_GOLDEN_SINGLE, EVT_GOLDEN_DOUBLE}
                                   && golden_scrub_event_o.way == '0 && golden_scrub_event_o.addr == '0)
  else $error("scrub event of the wrong form");

  // verilog_format: on

endmodule

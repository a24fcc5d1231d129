// ============================================================================
// mln_lockstep_cmp_checker.sv : comparator timing and latch rules
// ============================================================================

// The checker reads only the fields that each rule needs, and its properties
// sample the reset synchronously through disable iff.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module mln_lockstep_cmp_checker
  import mln_pkg::*;
(
  input logic                clk_i,
  input logic                rst_ni,
  input logic                ctrl_cmp_run_i,
  input logic                ctrl_cmp_fence_i,
  input logic                ctrl_cmp_clear_i,
  input mln_core_out_t       core_cmp_main_i,
  input mln_core_out_t       core_cmp_shadow_i,
  input logic                pair_cmp_data_accept_i,
  input logic                cmp_mismatch_o,
  input logic          [2:0] cmp_mask_o,
  input logic                cmp_block_o,
  input logic                cmp_read_block_o,
  input logic                cmp_fetch_verified_o,
  input logic                cmp_data_verified_o,
  input mln_retire_t         cmp_retire_o,
  input logic                latched_q
);

  // Properties are laid out by hand
  // verilog_format: off

  // ==========================================================================
  // Reference mask
  // ==========================================================================

  function automatic logic [2:0] channel_mask(input mln_core_out_t main, input mln_core_out_t shadow);
    channel_mask = '0;
    if ((main.fetch_req.valid !== shadow.fetch_req.valid)
        || (main.fetch_req.valid && (main.fetch_req.addr !== shadow.fetch_req.addr))) begin
      channel_mask[0] = 1'b1;
    end
    if ((main.data_req.valid !== shadow.data_req.valid)
        || (main.data_req.valid && (main.data_req !== shadow.data_req))) begin
      channel_mask[1] = 1'b1;
    end
    if ((main.retire.valid !== shadow.retire.valid)
        || (main.retire.valid && (main.retire !== shadow.retire))) begin
      channel_mask[2] = 1'b1;
    end
  endfunction

  // Cycles since the delay lines were last emptied
  logic [1:0] filled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q <= '0;
    end else if (ctrl_cmp_fence_i || ctrl_cmp_clear_i) begin
      filled_q <= '0;
    end else if (filled_q != 2'd3) begin
      filled_q <= filled_q + 1'b1;
    end
  end

  // ==========================================================================
  // Timing
  // ==========================================================================

  // Main output in t against shadow output in t+2, flagged in t+3
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (filled_q == 2'd3) && ctrl_cmp_run_i && $past(ctrl_cmp_run_i, 3)
    |-> cmp_mask_o == channel_mask($past(core_cmp_main_i, 3), $past(core_cmp_shadow_i, 1)))
  else $error("comparator mask differs from the outputs three cycles back");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmp_mismatch_o |-> ctrl_cmp_run_i && (cmp_mask_o != '0))
  else $error("mismatch flagged outside RUN or with an empty mask");

  // ==========================================================================
  // Latch
  // ==========================================================================

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmp_mismatch_o && !ctrl_cmp_clear_i |=> latched_q)
  else $error("mismatch did not latch");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    latched_q && !ctrl_cmp_clear_i |=> latched_q)
  else $error("mismatch latch released without a pair clear");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmp_block_o |-> !cmp_retire_o.valid && !cmp_data_verified_o && !cmp_fetch_verified_o)
  else $error("work accepted after a mismatch");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ctrl_cmp_run_i |-> cmp_read_block_o == cmp_block_o)
  else $error("registered read block differs from the block in RUN");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmp_data_verified_o |-> $past(pair_cmp_data_accept_i, 3))
  else $error("data request verified that was not accepted three cycles back");

  // verilog_format: on

endmodule

// ============================================================================
// mln_pair_ctrl_checker.sv : pair state sequence rules
// ============================================================================

// The checker reads only the fields that each rule needs, and its properties
// sample the reset synchronously through disable iff.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module mln_pair_ctrl_checker
  import mln_pkg::*;
(
  input logic            clk_i,
  input logic            rst_ni,
  input mln_pair_ctrl_t  regs_ctrl_i,
  input logic            icache_ctrl_busy_i,
  input logic            sb_ctrl_busy_i,
  input logic            cq_ctrl_empty_i,
  input mln_pair_state_e state_q,
  input logic            ctrl_fence_o,
  input logic            ctrl_clear_o,
  input mln_event_t      ctrl_fcu_event_o
);

  // Properties are laid out by hand
  // verilog_format: off

  // ==========================================================================
  // States
  // ==========================================================================

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q inside {PAIR_RESET, PAIR_RUN, PAIR_DRAIN, PAIR_FENCED})
  else $error("pair state %0d is not built without rollback", state_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ctrl_fence_o |-> (state_q == PAIR_DRAIN) && ($past(state_q) != PAIR_DRAIN))
  else $error("fence pulse outside the first drain cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == PAIR_DRAIN) && ($past(state_q) != PAIR_DRAIN) |-> ctrl_fence_o)
  else $error("drain entered without a fence");

  // The pair leaves DRAIN only with its traffic gone
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == PAIR_DRAIN) && !ctrl_fence_o && (icache_ctrl_busy_i || sb_ctrl_busy_i
        || !cq_ctrl_empty_i) |=> state_q == PAIR_DRAIN)
  else $error("drain ended with traffic outstanding");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ctrl_clear_o |-> ($past(state_q) == PAIR_DRAIN) && (state_q inside {PAIR_RESET, PAIR_FENCED}))
  else $error("pair clear outside the end of a drain");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == PAIR_FENCED) && !regs_ctrl_i.reset_req |=> state_q == PAIR_FENCED)
  else $error("FENCED left without a software pair reset");

  // ==========================================================================
  // Reset length
  // ==========================================================================

  logic [4:0] reset_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_cycles_q <= '0;
    end else if (state_q != PAIR_RESET) begin
      reset_cycles_q <= '0;
    end else if (reset_cycles_q != 5'd31) begin
      reset_cycles_q <= reset_cycles_q + 1'b1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == PAIR_RUN) && ($past(state_q) == PAIR_RESET)
        |-> ($past(reset_cycles_q) >= 5'(PAIR_RESET_CYCLES - 1)) && !$past(regs_ctrl_i.hold))
  else $error("cores released before %0d reset cycles or while held", PAIR_RESET_CYCLES);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == PAIR_RESET) && (reset_cycles_q >= 5'(PAIR_RESET_CYCLES - 1))
        && !regs_ctrl_i.hold && !regs_ctrl_i.reset_req |=> state_q == PAIR_RUN)
  else $error("cores not released after %0d reset cycles", PAIR_RESET_CYCLES);

  // ==========================================================================
  // Events
  // ==========================================================================

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ctrl_fcu_event_o.valid |-> ctrl_fcu_event_o.kind inside {EVT_MISMATCH, EVT_TOKEN_FENCE})
  else $error("unexpected control event kind");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == PAIR_FENCED) && ($past(state_q) != PAIR_FENCED)
        |-> ctrl_fcu_event_o.valid && (ctrl_fcu_event_o.kind == EVT_TOKEN_FENCE))
  else $error("FENCED entered without a token fence event");

  // verilog_format: on

endmodule

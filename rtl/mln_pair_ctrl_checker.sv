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
  input logic            cmp_ctrl_mismatch_i,
  input logic            arb_ctrl_overdraw_i,
  input logic            icache_ctrl_token_take_i,
  input logic            icache_ctrl_busy_i,
  input logic            sb_ctrl_busy_i,
  input logic            cq_ctrl_empty_i,
  input mln_pair_state_e state_q,
  input logic            ctrl_run_o,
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
    ctrl_run_o == (state_q == PAIR_RUN))
  else $error("run flag differs from the state");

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

  // A token take on its way to the bucket may still overdraw
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == PAIR_DRAIN) && icache_ctrl_token_take_i |=> state_q == PAIR_DRAIN)
  else $error("drain ended with a token take in flight");

  // FENCED keeps the bucket and status it was entered with
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ctrl_clear_o |-> ($past(state_q) == PAIR_DRAIN) && (state_q == PAIR_RESET))
  else $error("pair clear outside the step from DRAIN to RESET");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == PAIR_FENCED) && !regs_ctrl_i.reset_req |=> state_q == PAIR_FENCED)
  else $error("FENCED left without a software pair reset");

  // ==========================================================================
  // End of a drain
  // ==========================================================================

  // Causes seen since the fence: a software reset, an overdraw
  logic software_seen_q;
  logic overdraw_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      software_seen_q <= 1'b0;
      overdraw_seen_q <= 1'b0;
    end else begin
      software_seen_q <= regs_ctrl_i.reset_req || (software_seen_q && (state_q == PAIR_DRAIN));
      overdraw_seen_q <= (arb_ctrl_overdraw_i && (state_q inside {PAIR_RUN, PAIR_DRAIN}))
          || (overdraw_seen_q && (state_q == PAIR_DRAIN));
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ($past(state_q) == PAIR_DRAIN) && (state_q != PAIR_DRAIN)
        |-> (state_q == PAIR_FENCED) == ($past(overdraw_seen_q || arb_ctrl_overdraw_i)
                                         && !$past(software_seen_q || regs_ctrl_i.reset_req)))
  else $error("drain ended in %s against its causes", state_q.name());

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

  logic mismatch_event;
  logic token_event;
  logic token_first;
  logic token_due_q;

  assign mismatch_event = ctrl_fcu_event_o.valid && (ctrl_fcu_event_o.kind == EVT_MISMATCH);
  assign token_event    = ctrl_fcu_event_o.valid && (ctrl_fcu_event_o.kind == EVT_TOKEN_FENCE);
  assign token_first    = arb_ctrl_overdraw_i && (state_q inside {PAIR_RUN, PAIR_DRAIN})
      && !overdraw_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_due_q <= 1'b0;
    end else if (token_first) begin
      token_due_q <= 1'b1;
    end else if (token_event) begin
      token_due_q <= 1'b0;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == PAIR_RUN) && cmp_ctrl_mismatch_i |=> mismatch_event)
  else $error("mismatch without EVT_MISMATCH in the next cycle");

  // One token event for the first overdraw of a fence, a cycle late when the
  // mismatch event holds the source
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    token_event |-> token_due_q)
  else $error("EVT_TOKEN_FENCE without an overdraw");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    token_due_q |-> token_event || mismatch_event)
  else $error("EVT_TOKEN_FENCE missing after an overdraw");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    token_due_q && !token_event |=> token_event)
  else $error("EVT_TOKEN_FENCE lost behind the mismatch event");

  // verilog_format: on

endmodule

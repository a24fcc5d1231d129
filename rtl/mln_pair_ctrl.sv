// ============================================================================
// mln_pair_ctrl.sv : pair state machine, fence, drain and reset
// ============================================================================

module mln_pair_ctrl
  import mln_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Software control
  input  mln_pair_ctrl_t   regs_ctrl_i,
  output mln_pair_status_t ctrl_regs_status_o,

  // Fence causes
  input logic       cmp_ctrl_mismatch_i,
  input logic [2:0] cmp_ctrl_mask_i,
  input logic       arb_ctrl_overdraw_i,

  // Drain conditions
  input logic icache_ctrl_token_take_i,
  input logic icache_ctrl_busy_i,
  input logic sb_ctrl_busy_i,
  input logic cq_ctrl_empty_i,

  // Pair state and commands
  output logic       ctrl_run_o,
  output logic       ctrl_fence_o,
  output logic       ctrl_clear_o,
  output mln_event_t ctrl_fcu_event_o
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int unsigned RESET_COUNT_W = $clog2(PAIR_RESET_CYCLES);
  localparam logic [RESET_COUNT_W-1:0] RESET_COUNT_LAST = RESET_COUNT_W'(PAIR_RESET_CYCLES - 1);

  // ==========================================================================
  // Next state
  // ==========================================================================

  mln_pair_state_e                     state_q;
  mln_pair_state_e                     state_d;
  logic            [RESET_COUNT_W-1:0] reset_count_q;
  logic                                fence_q;
  logic                                fence_d;
  logic                                clear_q;
  logic                                clear_d;
  logic                                to_fenced_q;
  logic                                to_fenced_d;
  logic                                software_q;
  logic                                software_d;
  logic                                run_q;
  logic                                drained;

  // The fence cycle itself still shows the dropped entries, so the drain is
  // judged from the cycle after it. A token take that is still on its way to
  // the bucket holds the drain one more cycle, so that its overdraw is seen
  // in DRAIN and not lost to the pair clear.
  assign drained = !fence_q && !icache_ctrl_token_take_i && !icache_ctrl_busy_i && !sb_ctrl_busy_i
      && cq_ctrl_empty_i;

  always_comb begin
    state_d     = state_q;
    fence_d     = 1'b0;
    clear_d     = 1'b0;
    to_fenced_d = to_fenced_q;
    software_d  = software_q;

    case (state_q)
      PAIR_RESET: begin
        if (regs_ctrl_i.reset_req) begin
          state_d     = PAIR_DRAIN;
          fence_d     = 1'b1;
          to_fenced_d = 1'b0;
          software_d  = 1'b1;
        end else if ((reset_count_q == RESET_COUNT_LAST) && !regs_ctrl_i.hold) begin
          state_d = PAIR_RUN;
        end
      end

      PAIR_RUN: begin
        if (regs_ctrl_i.reset_req || arb_ctrl_overdraw_i || cmp_ctrl_mismatch_i) begin
          state_d     = PAIR_DRAIN;
          fence_d     = 1'b1;
          to_fenced_d = arb_ctrl_overdraw_i && !regs_ctrl_i.reset_req;
          software_d  = regs_ctrl_i.reset_req;
        end
      end

      // A software reset that starts or joins a drain decides its end
      PAIR_DRAIN: begin
        software_d  = software_q || regs_ctrl_i.reset_req;
        to_fenced_d = (to_fenced_q || arb_ctrl_overdraw_i) && !software_d;
        if (drained) begin
          state_d = to_fenced_d ? PAIR_FENCED : PAIR_RESET;
          clear_d = !to_fenced_d;
        end
      end

      // RESTORE and HELD are reached only with rollback
      PAIR_FENCED, PAIR_RESTORE, PAIR_HELD: begin
        if (regs_ctrl_i.reset_req) begin
          state_d     = PAIR_DRAIN;
          fence_d     = 1'b1;
          to_fenced_d = 1'b0;
          software_d  = 1'b1;
        end
      end

      default: begin
        state_d = PAIR_RESET;
      end
    endcase
  end

  // ==========================================================================
  // State registers
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= PAIR_RESET;
      reset_count_q <= '0;
      fence_q       <= 1'b0;
      clear_q       <= 1'b0;
      to_fenced_q   <= 1'b0;
      software_q    <= 1'b0;
      run_q         <= 1'b0;
    end else begin
      state_q     <= state_d;
      run_q       <= state_d == PAIR_RUN;
      fence_q     <= fence_d;
      clear_q     <= clear_d;
      to_fenced_q <= to_fenced_d;
      software_q  <= software_d;

      if (state_d != PAIR_RESET || state_q != PAIR_RESET) begin
        reset_count_q <= '0;
      end else if (reset_count_q != RESET_COUNT_LAST) begin
        reset_count_q <= reset_count_q + 1'b1;
      end
    end
  end

  // RUN has its own flop, since it starts the read request and grant path
  assign ctrl_run_o   = run_q;
  assign ctrl_fence_o = fence_q;
  assign ctrl_clear_o = clear_q;

  // ==========================================================================
  // Events
  // ==========================================================================

  // The first overdraw of a fence raises EVT_TOKEN_FENCE, whatever the drain
  // ends in. When EVT_MISMATCH holds the control source in that cycle, the
  // token event waits one cycle. Later overdraws of the same fence raise
  // nothing and no mismatch is flagged outside RUN, so one waiting event is
  // enough.
  mln_event_t event_q;
  mln_event_t event_d;
  logic       mismatch_event;
  logic       token_event;
  logic       token_seen_q;
  logic       token_wait_q;

  assign mismatch_event = (state_q == PAIR_RUN) && cmp_ctrl_mismatch_i;
  assign token_event    = arb_ctrl_overdraw_i && !token_seen_q
      && ((state_q == PAIR_RUN) || (state_q == PAIR_DRAIN));

  always_comb begin
    event_d = '0;
    if (mismatch_event) begin
      event_d.valid    = 1'b1;
      event_d.kind     = EVT_MISMATCH;
      event_d.syndrome = 8'(cmp_ctrl_mask_i);
    end else if (token_event || token_wait_q) begin
      event_d.valid = 1'b1;
      event_d.kind  = EVT_TOKEN_FENCE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q      <= '0;
      token_seen_q <= 1'b0;
      token_wait_q <= 1'b0;
    end else begin
      event_q      <= event_d;
      token_seen_q <= (state_d == PAIR_DRAIN) && (token_seen_q || token_event);
      token_wait_q <= token_event && mismatch_event;
    end
  end

  assign ctrl_fcu_event_o = event_q;

  // ==========================================================================
  // Status
  // ==========================================================================

  always_comb begin
    ctrl_regs_status_o                 = '0;
    ctrl_regs_status_o.state           = state_q;
    ctrl_regs_status_o.retry_count     = '0;
    ctrl_regs_status_o.golden_unusable = 1'b0;
  end

endmodule

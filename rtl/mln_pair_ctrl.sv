// ============================================================================
// mln_pair_ctrl.sv : pair state machine, fence, drain, restore and reset
// ============================================================================

module mln_pair_ctrl
  import mln_pkg::*;
#(
  parameter bit ROLLBACK_EN = 1'b0
) (
  input logic clk_i,
  input logic rst_ni,

  // Software control
  input  mln_pair_ctrl_t   regs_ctrl_i,
  input  logic      [15:0] regs_ctrl_retry_window_i,
  output mln_pair_status_t ctrl_regs_status_o,

  // Fence causes
  input logic       cmp_ctrl_mismatch_i,
  input logic [2:0] cmp_ctrl_mask_i,
  input logic       arb_ctrl_overdraw_i,
  input logic       sb_ctrl_replay_fault_i,

  // Drain conditions
  input logic icache_ctrl_token_take_i,
  input logic icache_ctrl_busy_i,
  input logic sb_ctrl_busy_i,
  input logic cq_ctrl_empty_i,

  // Commit point, final records compared clean
  input logic cmp_ctrl_commit_i,

  // Golden file
  input  logic              golden_ctrl_init_done_i,
  input  logic              golden_ctrl_restore_last_i,
  input  mln_golden_error_t golden_ctrl_error_i,
  input  logic              golden_ctrl_unusable_i,
  output logic              ctrl_golden_init_o,
  output logic              ctrl_golden_restore_o,

  // Scrubber
  input logic scrub_ctrl_sweep_done_i,

  // Pair state and commands
  output logic       ctrl_run_o,
  output logic       ctrl_read_run_o,
  output logic       ctrl_fence_o,
  output logic       ctrl_clear_o,
  output mln_event_t ctrl_fcu_event_o
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int unsigned RESET_COUNT_W = $clog2(PAIR_RESET_CYCLES);
  localparam logic [RESET_COUNT_W-1:0] RESET_COUNT_LAST = RESET_COUNT_W'(PAIR_RESET_CYCLES - 1);
  localparam logic [RETRY_COUNT_W-1:0] RETRY_MAX        = RETRY_COUNT_W'(RETRY_LIMIT);

  // ==========================================================================
  // Rollback inputs
  // ==========================================================================

  // Without rollback the golden file is absent: its initialisation counts as
  // done, and its restore, errors and status never occur.
  logic              init_done;
  logic              restore_last;
  mln_golden_error_t golden_error;
  logic              golden_unusable;
  logic              replay_fault;
  logic              restore_level_q;

  assign init_done       = !ROLLBACK_EN || golden_ctrl_init_done_i;
  assign restore_last    = ROLLBACK_EN && restore_level_q && golden_ctrl_restore_last_i;
  assign golden_unusable = ROLLBACK_EN && golden_ctrl_unusable_i;
  assign replay_fault    = ROLLBACK_EN && sb_ctrl_replay_fault_i;

  always_comb begin
    golden_error       = golden_ctrl_error_i;
    golden_error.valid = ROLLBACK_EN && restore_level_q && golden_ctrl_error_i.valid;
  end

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
  logic                                to_held_q;
  logic                                to_held_d;
  logic                                rollback_q;
  logic                                rollback_d;
  logic            [RETRY_COUNT_W-1:0] retry_count_q;
  logic                                run_q;
  logic                                read_run_q;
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
    to_held_d   = to_held_q;
    rollback_d  = rollback_q;

    case (state_q)
      PAIR_RESET: begin
        if (regs_ctrl_i.reset_req) begin
          state_d     = PAIR_DRAIN;
          fence_d     = 1'b1;
          to_fenced_d = 1'b0;
          software_d  = 1'b1;
          to_held_d   = 1'b0;
        end else if ((reset_count_q == RESET_COUNT_LAST) && !regs_ctrl_i.hold && init_done) begin
          state_d    = ROLLBACK_EN ? PAIR_RESTORE : PAIR_RUN;
          rollback_d = 1'b0;
        end
      end

      PAIR_RUN: begin
        if (regs_ctrl_i.reset_req || arb_ctrl_overdraw_i || cmp_ctrl_mismatch_i
            || replay_fault) begin
          state_d     = PAIR_DRAIN;
          fence_d     = 1'b1;
          to_fenced_d = arb_ctrl_overdraw_i && !regs_ctrl_i.reset_req;
          software_d  = regs_ctrl_i.reset_req;
          to_held_d   = replay_fault;
        end
      end

      // A software reset that starts or joins a drain decides its end, then
      // an overdraw. What remains is a mismatch or a replay slot fault.
      PAIR_DRAIN: begin
        software_d  = software_q || regs_ctrl_i.reset_req;
        to_fenced_d = (to_fenced_q || arb_ctrl_overdraw_i) && !software_d;
        if (drained) begin
          if (to_fenced_d) begin
            state_d = PAIR_FENCED;
          end else if (software_d || !ROLLBACK_EN) begin
            state_d = PAIR_RESET;
            clear_d = 1'b1;
          end else if (to_held_q || (retry_count_q == RETRY_MAX) || golden_unusable) begin
            state_d = PAIR_HELD;
          end else begin
            state_d    = PAIR_RESTORE;
            rollback_d = 1'b1;
          end
        end
      end

      // An uncorrectable word ends the stream, and no final word follows it
      PAIR_RESTORE: begin
        if (regs_ctrl_i.reset_req) begin
          state_d     = PAIR_DRAIN;
          fence_d     = 1'b1;
          to_fenced_d = 1'b0;
          software_d  = 1'b1;
          to_held_d   = 1'b0;
        end else if (golden_error.valid && golden_error.uncorrectable) begin
          state_d = PAIR_HELD;
        end else if (restore_last) begin
          state_d = PAIR_RUN;
        end
      end

      PAIR_FENCED, PAIR_HELD: begin
        if (regs_ctrl_i.reset_req) begin
          state_d     = PAIR_DRAIN;
          fence_d     = 1'b1;
          to_fenced_d = 1'b0;
          software_d  = 1'b1;
          to_held_d   = 1'b0;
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
      state_q         <= PAIR_RESET;
      reset_count_q   <= '0;
      fence_q         <= 1'b0;
      clear_q         <= 1'b0;
      to_fenced_q     <= 1'b0;
      software_q      <= 1'b0;
      to_held_q       <= 1'b0;
      rollback_q      <= 1'b0;
      run_q           <= 1'b0;
      read_run_q      <= 1'b0;
      restore_level_q <= 1'b0;
    end else begin
      state_q         <= state_d;
      run_q           <= state_d == PAIR_RUN;
      read_run_q      <= state_d == PAIR_RUN;
      restore_level_q <= ROLLBACK_EN && (state_d == PAIR_RESTORE);
      fence_q         <= fence_d;
      clear_q         <= clear_d;
      to_fenced_q     <= to_fenced_d;
      software_q      <= software_d;
      to_held_q       <= ROLLBACK_EN && to_held_d;
      rollback_q      <= ROLLBACK_EN && rollback_d;

      if (state_d != PAIR_RESET || state_q != PAIR_RESET) begin
        reset_count_q <= '0;
      end else if (reset_count_q != RESET_COUNT_LAST) begin
        reset_count_q <= reset_count_q + 1'b1;
      end
    end
  end

  // RUN and RESTORE have their own flops, since they start the read request
  // and golden file paths
  assign ctrl_run_o            = run_q;
  assign ctrl_read_run_o       = read_run_q;
  assign ctrl_fence_o          = fence_q;
  assign ctrl_clear_o          = clear_q;
  assign ctrl_golden_init_o    = ROLLBACK_EN && clear_q;
  assign ctrl_golden_restore_o = restore_level_q;

  // ==========================================================================
  // Retry count and window
  // ==========================================================================

  // The window counts final records compared clean since the pair last
  // entered RUN. K = 0 turns the window off, so only a pair clear empties
  // the retry count then.
  logic [15:0] window_count_q;
  logic        window_done;
  logic        restore_done;

  assign window_done  = (regs_ctrl_retry_window_i != '0)
      && (window_count_q >= regs_ctrl_retry_window_i);
  assign restore_done = (state_q == PAIR_RESTORE) && (state_d == PAIR_RUN) && rollback_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_count_q <= '0;
      retry_count_q  <= '0;
    end else if (ROLLBACK_EN) begin
      if ((state_d == PAIR_RUN) && (state_q != PAIR_RUN)) begin
        window_count_q <= '0;
      end else if (cmp_ctrl_commit_i && (window_count_q != '1)) begin
        window_count_q <= window_count_q + 1'b1;
      end

      if (clear_d) begin
        retry_count_q <= '0;
      end else if (restore_done) begin
        retry_count_q <= retry_count_q + 1'b1;
      end else if (window_done && (state_q == PAIR_RUN)) begin
        retry_count_q <= '0;
      end
    end
  end

  // ==========================================================================
  // Events
  // ==========================================================================

  // Source 3 raises one event a cycle, in this order: EVT_MISMATCH,
  // EVT_TOKEN_FENCE, a golden error, EVT_HELD. Only two pairs can meet. A
  // mismatch and the first overdraw in one cycle delay the token event by a
  // cycle. A double-bit golden word and the step into HELD delay EVT_HELD by
  // a cycle. Golden errors arrive in RESTORE only, where nothing else is
  // raised, so they never wait.
  mln_event_t event_q;
  mln_event_t event_d;
  logic       mismatch_event;
  logic       token_event;
  logic       held_event;
  logic       token_seen_q;
  logic       token_wait_q;
  logic       held_wait_q;

  assign mismatch_event = (state_q == PAIR_RUN) && cmp_ctrl_mismatch_i;
  assign token_event    = arb_ctrl_overdraw_i && !token_seen_q
      && ((state_q == PAIR_RUN) || (state_q == PAIR_DRAIN));
  assign held_event     = ROLLBACK_EN && (state_d == PAIR_HELD) && (state_q != PAIR_HELD);

  always_comb begin
    event_d = '0;
    if (mismatch_event) begin
      event_d.valid    = 1'b1;
      event_d.kind     = EVT_MISMATCH;
      event_d.syndrome = 8'(cmp_ctrl_mask_i);
    end else if (token_event || token_wait_q) begin
      event_d.valid = 1'b1;
      event_d.kind  = EVT_TOKEN_FENCE;
    end else if (golden_error.valid) begin
      event_d.valid    = 1'b1;
      event_d.kind     = golden_error.uncorrectable ? EVT_GOLDEN_DOUBLE : EVT_GOLDEN_SINGLE;
      event_d.syndrome = golden_error.syndrome;
      event_d.set      = golden_error.target;
    end else if (held_event || held_wait_q) begin
      event_d.valid = 1'b1;
      event_d.kind  = EVT_HELD;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q      <= '0;
      token_seen_q <= 1'b0;
      token_wait_q <= 1'b0;
      held_wait_q  <= 1'b0;
    end else begin
      event_q      <= event_d;
      token_seen_q <= (state_d == PAIR_DRAIN) && (token_seen_q || token_event);
      token_wait_q <= token_event && mismatch_event;
      held_wait_q  <= held_event && golden_error.valid;
    end
  end

  assign ctrl_fcu_event_o = event_q;

  // ==========================================================================
  // Status
  // ==========================================================================

  // Both pulses line up with the state they announce: rollback_started with
  // the first cycle of RESTORE after a mismatch drain, restore_done with the
  // first cycle of RUN after that restore. The restore of the reset state
  // counts in neither.
  logic rollback_started_q;
  logic restore_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rollback_started_q <= 1'b0;
      restore_done_q     <= 1'b0;
    end else begin
      rollback_started_q <= ROLLBACK_EN && (state_q == PAIR_DRAIN) && (state_d == PAIR_RESTORE);
      restore_done_q     <= ROLLBACK_EN && restore_done;
    end
  end

  always_comb begin
    ctrl_regs_status_o                  = '0;
    ctrl_regs_status_o.state            = state_q;
    ctrl_regs_status_o.retry_count      = retry_count_q;
    ctrl_regs_status_o.golden_unusable  = golden_unusable;
    ctrl_regs_status_o.rollback_started = rollback_started_q;
    ctrl_regs_status_o.restore_done     = restore_done_q;
    ctrl_regs_status_o.sweep_done       = scrub_ctrl_sweep_done_i;
  end

endmodule

// ============================================================================
// mln_pair_ctrl_checker.sv : pair state sequence rules
// ============================================================================

// The checker reads only the fields that each rule needs, and its properties
// sample the reset synchronously through disable iff.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module mln_pair_ctrl_checker
  import mln_pkg::*;
#(
  parameter bit ROLLBACK_EN = 1'b0
) (
  input logic              clk_i,
  input logic              rst_ni,
  input mln_pair_ctrl_t    regs_ctrl_i,
  input logic              cmp_ctrl_mismatch_i,
  input logic              arb_ctrl_overdraw_i,
  input logic              sb_ctrl_replay_fault_i,
  input logic              icache_ctrl_token_take_i,
  input logic              icache_ctrl_busy_i,
  input logic              sb_ctrl_busy_i,
  input logic              cq_ctrl_empty_i,
  input logic              cmp_ctrl_commit_i,
  input logic       [15:0] regs_ctrl_retry_window_i,
  input logic              golden_ctrl_init_done_i,
  input logic              golden_ctrl_restore_last_i,
  input mln_golden_error_t golden_ctrl_error_i,
  input logic              golden_ctrl_unusable_i,
  input logic              ctrl_golden_init_o,
  input logic              ctrl_golden_restore_o,
  input mln_pair_state_e   state_q,
  input mln_pair_status_t  ctrl_regs_status_o,
  input logic              ctrl_run_o,
  input logic              ctrl_fence_o,
  input logic              ctrl_clear_o,
  input mln_event_t        ctrl_fcu_event_o
);

  // Properties are laid out by hand
  // verilog_format: off

  // ==========================================================================
  // States
  // ==========================================================================

  if (ROLLBACK_EN) begin : g_states_rollback
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q inside {PAIR_RESET, PAIR_RUN, PAIR_DRAIN, PAIR_RESTORE, PAIR_HELD, PAIR_FENCED})
    else $error("pair state %0d is not defined", state_q);
  end else begin : g_states_base
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q inside {PAIR_RESET, PAIR_RUN, PAIR_DRAIN, PAIR_FENCED})
    else $error("pair state %0d is not built without rollback", state_q);
  end

  // Steps of the transition table
  mln_pair_state_e state_prev_q;
  logic            started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_prev_q <= PAIR_RESET;
      started_q    <= 1'b0;
    end else begin
      state_prev_q <= state_q;
      started_q    <= 1'b1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    started_q && (state_q != state_prev_q) |->
      ((state_prev_q == PAIR_RESET)   && (state_q inside {PAIR_DRAIN, ROLLBACK_EN ? PAIR_RESTORE : PAIR_RUN}))
      || ((state_prev_q == PAIR_RUN)     && (state_q == PAIR_DRAIN))
      || ((state_prev_q == PAIR_DRAIN)   && (state_q inside {PAIR_RESET, PAIR_FENCED, PAIR_RESTORE, PAIR_HELD}))
      || ((state_prev_q == PAIR_RESTORE) && (state_q inside {PAIR_RUN, PAIR_HELD, PAIR_DRAIN}))
      || ((state_prev_q == PAIR_HELD)    && (state_q == PAIR_DRAIN))
      || ((state_prev_q == PAIR_FENCED)  && (state_q == PAIR_DRAIN)))
  else $error("step from %s to %s is not in the transition table", state_prev_q.name(), state_q.name());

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
    (state_q inside {PAIR_RUN, PAIR_RESTORE}) && ($past(state_q) == PAIR_RESET)
        |-> ($past(reset_cycles_q) >= 5'(PAIR_RESET_CYCLES - 1)) && !$past(regs_ctrl_i.hold)
            && (!ROLLBACK_EN || $past(golden_ctrl_init_done_i)))
  else $error("cores released before %0d reset cycles, while held or before the golden file", PAIR_RESET_CYCLES);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == PAIR_RESET) && (reset_cycles_q >= 5'(PAIR_RESET_CYCLES - 1))
        && !regs_ctrl_i.hold && !regs_ctrl_i.reset_req && (!ROLLBACK_EN || golden_ctrl_init_done_i)
        |=> state_q == (ROLLBACK_EN ? PAIR_RESTORE : PAIR_RUN))
  else $error("cores not released after %0d reset cycles", PAIR_RESET_CYCLES);

  // ==========================================================================
  // Events
  // ==========================================================================

  if (ROLLBACK_EN) begin : g_kinds_rollback
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctrl_fcu_event_o.valid |-> ctrl_fcu_event_o.kind inside {EVT_MISMATCH, EVT_TOKEN_FENCE,
          EVT_GOLDEN_SINGLE, EVT_GOLDEN_DOUBLE, EVT_HELD})
    else $error("unexpected control event kind");
  end else begin : g_kinds_base
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctrl_fcu_event_o.valid |-> ctrl_fcu_event_o.kind inside {EVT_MISMATCH, EVT_TOKEN_FENCE})
    else $error("unexpected control event kind");
  end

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

  // ==========================================================================
  // Restore, hold and retry count
  // ==========================================================================

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ctrl_golden_restore_o == (ROLLBACK_EN && (state_q == PAIR_RESTORE)))
  else $error("golden restore level differs from the state");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ctrl_golden_init_o == (ROLLBACK_EN && ctrl_clear_o))
  else $error("golden initialisation apart from the pair clear");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == PAIR_RUN) && ($past(state_q) == PAIR_RESTORE)
        |-> $past(golden_ctrl_restore_last_i) && !$past(regs_ctrl_i.reset_req)
            && !($past(golden_ctrl_error_i.valid) && $past(golden_ctrl_error_i.uncorrectable)))
  else $error("RESTORE left for RUN without the final word");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == PAIR_RESTORE) && golden_ctrl_error_i.valid && golden_ctrl_error_i.uncorrectable
        && !regs_ctrl_i.reset_req |=> state_q == PAIR_HELD)
  else $error("uncorrectable golden word did not end the restore in HELD");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == PAIR_HELD) && !regs_ctrl_i.reset_req |=> state_q == PAIR_HELD)
  else $error("HELD left without a software pair reset");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ctrl_regs_status_o.retry_count <= RETRY_COUNT_W'(RETRY_LIMIT))
  else $error("retry count above %0d", RETRY_LIMIT);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !ROLLBACK_EN |-> (ctrl_regs_status_o.retry_count == '0) && !ctrl_regs_status_o.golden_unusable
        && !ctrl_regs_status_o.rollback_started && !ctrl_regs_status_o.restore_done)
  else $error("rollback status set without rollback");

  // The count steps up only at the end of a rollback restore
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    started_q && (ctrl_regs_status_o.retry_count > $past(ctrl_regs_status_o.retry_count))
        |-> (state_q == PAIR_RUN) && (state_prev_q == PAIR_RESTORE) && ctrl_regs_status_o.restore_done
            && (ctrl_regs_status_o.retry_count == $past(ctrl_regs_status_o.retry_count) + 1'b1))
  else $error("retry count rose outside the end of a rollback");

  // A mismatch drain ends in HELD exactly when the count is at its limit,
  // the golden state is unusable or the replay slot was passed
  logic mismatch_drain_q;
  logic sb_fault_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sb_fault_seen_q <= 1'b0;
    end else if (state_q == PAIR_RUN) begin
      sb_fault_seen_q <= sb_ctrl_replay_fault_i;
    end else if (state_q != PAIR_DRAIN) begin
      sb_fault_seen_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mismatch_drain_q <= 1'b0;
    end else if (state_q == PAIR_RUN) begin
      mismatch_drain_q <= cmp_ctrl_mismatch_i || sb_ctrl_replay_fault_i;
    end else if (state_q != PAIR_DRAIN) begin
      mismatch_drain_q <= 1'b0;
    end
  end

  if (ROLLBACK_EN) begin : g_drain_end
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ($past(state_q) == PAIR_DRAIN) && (state_q inside {PAIR_RESTORE, PAIR_HELD})
          |-> $past(mismatch_drain_q) && !$past(software_seen_q || regs_ctrl_i.reset_req)
              && ((state_q == PAIR_HELD) == ($past(ctrl_regs_status_o.retry_count) == RETRY_COUNT_W'(RETRY_LIMIT)
                                             || $past(golden_ctrl_unusable_i) || $past(sb_fault_seen_q))))
    else $error("mismatch drain ended in %s against the retry count", state_q.name());

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ($past(state_q) == PAIR_DRAIN) && (state_q == PAIR_RESET) |-> $past(software_seen_q || regs_ctrl_i.reset_req))
    else $error("drain ended in RESET without a software pair reset");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == PAIR_HELD) && (state_prev_q != PAIR_HELD) |-> ##[0:1] ctrl_fcu_event_o.valid
          && (ctrl_fcu_event_o.kind == EVT_HELD))
    else $error("HELD entered without EVT_HELD");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == PAIR_RESTORE) && golden_ctrl_error_i.valid |=> ctrl_fcu_event_o.valid
          && (ctrl_fcu_event_o.kind == ($past(golden_ctrl_error_i.uncorrectable) ? EVT_GOLDEN_DOUBLE
                                                                                  : EVT_GOLDEN_SINGLE))
          && (ctrl_fcu_event_o.syndrome == $past(golden_ctrl_error_i.syndrome))
          && (ctrl_fcu_event_o.set == $past(golden_ctrl_error_i.target)))
    else $error("golden error in RESTORE without its event in the next cycle");
  end

  // ==========================================================================
  // Retry limit against a reference count
  // ==========================================================================

  // Mismatches in RUN since the last pair clear, or since the retry window
  // last saw K commits in one stay in RUN, counting the present stay's own
  logic        run_entry;
  logic        cleared;
  logic [15:0] commits;
  logic [15:0] commits_q;
  logic        window_full;
  logic [ 2:0] streak;
  logic [ 2:0] streak_q;

  assign run_entry   = (state_q == PAIR_RUN) && (state_prev_q != PAIR_RUN);
  assign cleared     = (state_q == PAIR_RESET) && (state_prev_q == PAIR_DRAIN);
  assign commits     = run_entry ? '0 : commits_q;
  assign window_full = (state_q == PAIR_RUN) && (regs_ctrl_retry_window_i != '0)
      && (commits >= regs_ctrl_retry_window_i);
  assign streak      = cleared ? '0 : streak_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commits_q <= '0;
      streak_q  <= '0;
    end else begin
      commits_q <= commits + 16'((state_q == PAIR_RUN) && cmp_ctrl_commit_i && (commits != '1));
      if (state_q == PAIR_RUN) begin
        streak_q <= (window_full ? '0 : streak) + 3'(cmp_ctrl_mismatch_i);
      end else begin
        streak_q <= streak;
      end
    end
  end

  if (ROLLBACK_EN) begin : g_retry_limit
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      started_q && (state_prev_q == PAIR_DRAIN) && (state_q inside {PAIR_RESTORE, PAIR_HELD})
          |-> (state_q == PAIR_HELD) == ((streak_q > 3'(RETRY_LIMIT)) || $past(golden_ctrl_unusable_i)
                                         || $past(sb_fault_seen_q)))
    else $error("mismatch %0d since the retry count last cleared ended in %s", streak_q, state_q.name());
  end

  // ==========================================================================
  // HELD, FENCED and the length of RESTORE
  // ==========================================================================

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q inside {PAIR_HELD, PAIR_FENCED} |-> !ctrl_run_o && !ctrl_fence_o && !ctrl_clear_o
        && !ctrl_golden_restore_o && !ctrl_golden_init_o)
  else $error("pair in %s released or commanded", state_q.name());

  // Cycles of the present RESTORE before this one
  localparam int unsigned RESTORE_LAST_WORD = 84;

  logic [6:0] restore_age;
  logic [6:0] restore_age_q;

  assign restore_age = (state_prev_q == PAIR_RESTORE) ? restore_age_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restore_age_q <= '0;
    end else if ((state_q == PAIR_RESTORE) && (restore_age != '1)) begin
      restore_age_q <= restore_age + 1'b1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == PAIR_RESTORE) |-> restore_age <= 7'(RESTORE_LAST_WORD))
  else $error("RESTORE longer than %0d cycles", RESTORE_LAST_WORD + 1);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    started_q && (state_prev_q == PAIR_RESTORE) && (state_q != PAIR_RESTORE)
        |-> (state_q inside {PAIR_RUN, PAIR_HELD}) || $past(regs_ctrl_i.reset_req))
  else $error("RESTORE left for %s without a software pair reset", state_q.name());

  // The proof assumes this rule of the golden file
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == PAIR_RESTORE) && (restore_age >= 7'(RESTORE_LAST_WORD))
        |-> golden_ctrl_restore_last_i || (golden_ctrl_error_i.valid && golden_ctrl_error_i.uncorrectable))
  else $error("golden stream not ended by cycle %0d of RESTORE", RESTORE_LAST_WORD);

  // verilog_format: on

endmodule

// ============================================================================
// mln_pair_ctrl_props.sv : pair controller properties for the proof
// ============================================================================

module mln_pair_ctrl_props
  import mln_pkg::*;
(
  input logic                                clk_i,
  input logic                                rst_ni,
  input mln_pair_ctrl_t                      regs_ctrl_i,
  input logic              [           15:0] regs_ctrl_retry_window_i,
  input mln_pair_status_t                    ctrl_regs_status_o,
  input logic                                cmp_ctrl_mismatch_i,
  input logic                                arb_ctrl_overdraw_i,
  input logic                                sb_ctrl_replay_fault_i,
  input logic                                cmp_ctrl_commit_i,
  input logic                                golden_ctrl_restore_last_i,
  input mln_golden_error_t                   golden_ctrl_error_i,
  input logic                                golden_ctrl_unusable_i,
  input logic                                ctrl_golden_init_o,
  input logic                                ctrl_golden_restore_o,
  input logic                                ctrl_run_o,
  input logic                                ctrl_fence_o,
  input logic                                ctrl_clear_o,
  input logic              [           15:0] window_count_q,
  input logic                                to_held_q,
  input logic                                to_fenced_q,
  input logic                                software_q,
  input logic                                rollback_q
);

  // The final restore word comes 84 cycles after the level rises at the
  // latest, and RUN or HELD follows it
  localparam int unsigned RESTORE_LAST_WORD = 84;
  localparam int unsigned STREAK_W          = 3;

  mln_pair_state_e state;
  logic            in_run;
  logic            double_error;

  assign state        = ctrl_regs_status_o.state;
  assign in_run       = state == PAIR_RUN;
  assign double_error = golden_ctrl_error_i.valid && golden_ctrl_error_i.uncorrectable;

  // ==========================================================================
  // Previous cycle
  // ==========================================================================

  logic            started_q;
  mln_pair_state_e state_q;
  logic            reset_req_q;
  logic            unusable_q;
  logic            cut_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q   <= 1'b0;
      state_q     <= PAIR_RESET;
      reset_req_q <= 1'b0;
      unusable_q  <= 1'b0;
      cut_q       <= 1'b0;
    end else begin
      started_q   <= 1'b1;
      state_q     <= state;
      reset_req_q <= regs_ctrl_i.reset_req;
      unusable_q  <= golden_ctrl_unusable_i;
      cut_q       <= (state == PAIR_RESTORE) && double_error && !regs_ctrl_i.reset_req;
    end
  end

  // ==========================================================================
  // Reference retry count
  // ==========================================================================

  // Mismatches in RUN since the last pair clear, or since the retry window
  // last saw K commits in one stay in RUN, counting the present stay's own
  // ones. A mismatch stays pending until its restore ends in RUN.
  logic                entry;
  logic                cleared;
  logic [        15:0] commits;
  logic [        15:0] commits_q;
  logic                window_full;
  logic [STREAK_W-1:0] streak;
  logic [STREAK_W-1:0] streak_q;
  logic                pending;
  logic                pending_q;

  assign entry       = in_run && (state_q != PAIR_RUN);
  assign cleared     = (state == PAIR_RESET) && (state_q == PAIR_DRAIN);
  assign commits     = entry ? '0 : commits_q;
  assign window_full = in_run && (regs_ctrl_retry_window_i != '0) && (commits >= regs_ctrl_retry_window_i);
  assign streak      = cleared ? '0 : streak_q;
  assign pending     = !cleared && !entry && pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commits_q <= '0;
      streak_q  <= '0;
      pending_q <= 1'b0;
    end else begin
      commits_q <= commits + 16'(in_run && cmp_ctrl_commit_i && (commits != '1));
      if (in_run) begin
        streak_q  <= (window_full ? '0 : streak) + STREAK_W'(cmp_ctrl_mismatch_i);
        pending_q <= cmp_ctrl_mismatch_i;
      end else begin
        streak_q  <= streak;
        pending_q <= pending;
      end
    end
  end

  // Causes of the present drain
  logic software_seen_q;
  logic overdraw_seen_q;
  logic replay_seen_q;
  logic mismatch_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      software_seen_q <= 1'b0;
      overdraw_seen_q <= 1'b0;
      replay_seen_q   <= 1'b0;
      mismatch_seen_q <= 1'b0;
    end else if (state == PAIR_DRAIN) begin
      software_seen_q <= software_seen_q || regs_ctrl_i.reset_req;
      overdraw_seen_q <= overdraw_seen_q || arb_ctrl_overdraw_i;
    end else begin
      software_seen_q <= regs_ctrl_i.reset_req;
      overdraw_seen_q <= in_run && arb_ctrl_overdraw_i;
      replay_seen_q   <= in_run && sb_ctrl_replay_fault_i;
      mismatch_seen_q <= in_run && cmp_ctrl_mismatch_i;
    end
  end

  // ==========================================================================
  // RESTORE length
  // ==========================================================================

  // Cycles of the present RESTORE before this one
  logic [6:0] restore_age;
  logic [6:0] restore_age_q;

  assign restore_age = (state_q == PAIR_RESTORE) ? restore_age_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restore_age_q <= '0;
    end else if ((state == PAIR_RESTORE) && (restore_age != '1)) begin
      restore_age_q <= restore_age + 1'b1;
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================

  // The golden file sends its final word or a double error by the 84th
  // cycle of the level
  always_comb begin
    if (rst_ni) begin
      if (ctrl_golden_restore_o && (restore_age >= 7'(RESTORE_LAST_WORD))) begin
        assume (golden_ctrl_restore_last_i || double_error);
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (rst_ni && started_q) begin
      // The fourth mismatch without K commits between retries ends in HELD,
      // and the drain table decides every other end
      if ((state_q == PAIR_DRAIN) && (state != PAIR_DRAIN)) begin
        if (software_seen_q) begin
          assert (state == PAIR_RESET);
        end else if (overdraw_seen_q) begin
          assert (state == PAIR_FENCED);
        end else if (replay_seen_q || (streak > STREAK_W'(RETRY_LIMIT)) || unusable_q) begin
          assert (state == PAIR_HELD);
        end else begin
          assert (state == PAIR_RESTORE);
        end
      end

      // A golden double error in RESTORE ends it in HELD
      if (cut_q) assert (state == PAIR_HELD);

      // HELD and FENCED: cores in reset, nothing started, left only by a
      // software pair reset
      if ((state == PAIR_HELD) || (state == PAIR_FENCED)) begin
        assert (!ctrl_run_o && !ctrl_fence_o && !ctrl_clear_o);
        assert (!ctrl_golden_restore_o && !ctrl_golden_init_o);
      end
      if (((state_q == PAIR_HELD) || (state_q == PAIR_FENCED)) && !reset_req_q) begin
        assert (state == state_q);
      end

      // RESTORE ends in RUN or HELD within the bound, or in DRAIN by a
      // software pair reset
      if (state == PAIR_RESTORE) assert (restore_age <= 7'(RESTORE_LAST_WORD));
      if ((state_q == PAIR_RESTORE) && (state != PAIR_RESTORE)) begin
        assert ((state == PAIR_RUN) || (state == PAIR_HELD) || ((state == PAIR_DRAIN) && reset_req_q));
      end
    end
  end

  // ==========================================================================
  // Invariants for the induction
  // ==========================================================================

  always_comb begin
    if (rst_ni && started_q) begin
      assert (ctrl_run_o == in_run);
      assert (ctrl_golden_restore_o == (state == PAIR_RESTORE));
      if (in_run) assert (window_count_q == commits);
      assert (streak <= STREAK_W'(RETRY_LIMIT + 1));
      assert (streak == STREAK_W'(ctrl_regs_status_o.retry_count) + STREAK_W'(pending));
      if (in_run) assert (!pending);
      if (state == PAIR_DRAIN) begin
        assert (software_q == software_seen_q);
        assert (to_fenced_q == (overdraw_seen_q && !software_seen_q));
        if (!software_seen_q) begin
          assert (to_held_q == replay_seen_q);
          assert (pending == mismatch_seen_q);
          if (!overdraw_seen_q) assert (replay_seen_q || mismatch_seen_q);
        end
      end
      if (state == PAIR_RESET) assert ((streak == '0) && !pending);
      if (state == PAIR_RESTORE) begin
        assert (rollback_q == pending);
        assert (streak <= STREAK_W'(RETRY_LIMIT));
      end
    end
  end

endmodule

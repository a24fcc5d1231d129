// ============================================================================
// mln_pair_ctrl_cover.sv : mismatch and pair state cover points
// ============================================================================

// The cover module reads only the fields that each point needs
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module mln_pair_ctrl_cover
  import mln_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input mln_pair_ctrl_t    regs_ctrl_i,
    input mln_pair_status_t  ctrl_regs_status_o,
    input logic              cmp_ctrl_mismatch_i,
    input logic              arb_ctrl_overdraw_i,
    input mln_golden_error_t golden_ctrl_error_i,
    input mln_event_t        ctrl_fcu_event_o
);

  mln_pair_state_e                     state;
  mln_pair_state_e                     state_q;
  logic                                mismatch_q;
  logic                                overdraw_q;
  logic                                software_q;
  logic                                reset_q;
  logic            [RETRY_COUNT_W-1:0] retry_count_q;

  assign state = ctrl_regs_status_o.state;

  // Fence causes of the previous cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= PAIR_RESET;
      mismatch_q    <= 1'b0;
      overdraw_q    <= 1'b0;
      software_q    <= 1'b0;
      retry_count_q <= '0;
    end else begin
      state_q       <= state;
      mismatch_q    <= cmp_ctrl_mismatch_i;
      overdraw_q    <= arb_ctrl_overdraw_i;
      software_q    <= regs_ctrl_i.reset_req;
      retry_count_q <= ctrl_regs_status_o.retry_count;
    end
  end

  // Reset seen at the previous edge, kept by a flop without reset
  always_ff @(posedge clk_i) begin
    reset_q <= !rst_ni;
  end

  // A drain ends as its later cause asks, a software pair reset or an
  // overdraw, and the software reset wins when both fall in one cycle
  typedef enum logic [1:0] {
    CAUSE_MISMATCH,
    CAUSE_OVERDRAW,
    CAUSE_SOFTWARE
  } mln_drain_cause_e;

  mln_drain_cause_e cause_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cause_q <= CAUSE_MISMATCH;
    end else if ((state_q != PAIR_DRAIN) && (state == PAIR_DRAIN)) begin
      cause_q <= software_q ? CAUSE_SOFTWARE : (overdraw_q ? CAUSE_OVERDRAW : CAUSE_MISMATCH);
    end else if ((state == PAIR_DRAIN) && regs_ctrl_i.reset_req) begin
      cause_q <= CAUSE_SOFTWARE;
    end else if ((state == PAIR_DRAIN) && arb_ctrl_overdraw_i) begin
      cause_q <= CAUSE_OVERDRAW;
    end
  end

  // Cause of the present drain, known already in its first cycle
  mln_drain_cause_e cause;

  always_comb begin
    cause = cause_q;
    if (state_q != PAIR_DRAIN) begin
      cause = software_q ? CAUSE_SOFTWARE : (overdraw_q ? CAUSE_OVERDRAW : CAUSE_MISMATCH);
    end
  end

  logic drain_end;
  logic mismatch_event;

  assign drain_end      = (state_q == PAIR_DRAIN) && (state != PAIR_DRAIN);
  assign mismatch_event = ctrl_fcu_event_o.valid && (ctrl_fcu_event_o.kind == EVT_MISMATCH);

  // ==========================================================================
  // C8 mismatch channels
  // ==========================================================================

  // verilog_format: off
  c8_mismatch_fetch_only :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    mismatch_event && (ctrl_fcu_event_o.syndrome[2:0] == 3'b001));

  c8_mismatch_data_only :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    mismatch_event && (ctrl_fcu_event_o.syndrome[2:0] == 3'b010));

  c8_mismatch_retire_only :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    mismatch_event && (ctrl_fcu_event_o.syndrome[2:0] == 3'b100));

  c8_mismatch_several_channels :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    mismatch_event && ($countones(ctrl_fcu_event_o.syndrome[2:0]) >= 2));

  // ==========================================================================
  // C10 pair state transitions of the base build
  // ==========================================================================

  c10_block_reset_to_reset :
  cover property (@(posedge clk_i) reset_q && rst_ni && (state == PAIR_RESET));

  c10_reset_to_run :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == PAIR_RESET) && (state == PAIR_RUN));

  c10_reset_to_drain_software :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == PAIR_RESET) && (state == PAIR_DRAIN) && software_q);

  c10_run_to_drain_mismatch :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == PAIR_RUN) && (state == PAIR_DRAIN) && mismatch_q && !overdraw_q && !software_q);

  c10_run_to_drain_overdraw :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == PAIR_RUN) && (state == PAIR_DRAIN) && overdraw_q && !software_q);

  c10_run_to_drain_software :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == PAIR_RUN) && (state == PAIR_DRAIN) && software_q);

  c10_fenced_to_drain_software :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == PAIR_FENCED) && (state == PAIR_DRAIN) && software_q);

  c10_drain_to_reset_mismatch :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    drain_end && (state == PAIR_RESET) && (cause_q == CAUSE_MISMATCH));

  c10_drain_to_reset_software :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    drain_end && (state == PAIR_RESET) && (cause_q == CAUSE_SOFTWARE));

  c10_drain_to_fenced :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drain_end && (state == PAIR_FENCED));

  // ==========================================================================
  // C11 overdraw to FENCED
  // ==========================================================================

  c11_overdraw_to_fenced :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    drain_end && (state == PAIR_FENCED) && (cause_q == CAUSE_OVERDRAW));

  // ==========================================================================
  // C17 overdraw in each state
  // ==========================================================================

  c17_overdraw_in_run :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (state == PAIR_RUN) && arb_ctrl_overdraw_i);

  c17_overdraw_in_mismatch_drain :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (state == PAIR_DRAIN) && (cause == CAUSE_MISMATCH) && arb_ctrl_overdraw_i);

  c17_overdraw_in_software_drain :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (state == PAIR_DRAIN) && (cause == CAUSE_SOFTWARE) && arb_ctrl_overdraw_i);

  c17_software_mismatch_overdraw :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    regs_ctrl_i.reset_req && cmp_ctrl_mismatch_i && arb_ctrl_overdraw_i);

  // ==========================================================================
  // C19 restore cut by a golden double error
  // ==========================================================================

  c19_restore_cut_by_double :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (state == PAIR_RESTORE) && golden_ctrl_error_i.valid && golden_ctrl_error_i.uncorrectable
        && !regs_ctrl_i.reset_req);

  // ==========================================================================
  // C20 retry limit reached
  // ==========================================================================

  c20_retry_limit_to_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    drain_end && (state == PAIR_HELD)
        && (ctrl_regs_status_o.retry_count == RETRY_COUNT_W'(RETRY_LIMIT)));

  // ==========================================================================
  // C21 retry count cleared by the window
  // ==========================================================================

  // Only a pair clear also empties the count, and it never falls in RUN
  c21_retry_count_window_clear :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == PAIR_RUN) && (state == PAIR_RUN) && (retry_count_q != '0)
        && (ctrl_regs_status_o.retry_count == '0));
  // verilog_format: on

endmodule

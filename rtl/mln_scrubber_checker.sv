// ============================================================================
// mln_scrubber_checker.sv : sweep order, interval, bound and event merge
// ============================================================================

// The assertions sample the reset synchronously through disable iff
/* verilator lint_off SYNCASYNCNET */
module mln_scrubber_checker
  import mln_pkg::*;
#(
  parameter bit          GOLDEN_EN   = 1'b1,
  parameter int unsigned SWEEP_ROWS  = CACHE_ROWS,
  parameter int unsigned SWEEP_WORDS = GOLDEN_WORDS
) (
  input logic                  clk_i,
  input logic                  rst_ni,
  input mln_cfg_t              cfg_i,
  input logic                  ctrl_scrub_clear_i,
  input logic                  ctrl_scrub_pause_i,
  input mln_scrub_req_t        scrub_icache_req_o,
  input logic                  icache_scrub_ack_i,
  input mln_event_t            icache_scrub_event_i,
  input mln_golden_scrub_req_t scrub_golden_req_o,
  input logic                  golden_scrub_ack_i,
  input mln_event_t            golden_scrub_event_i,
  input mln_event_t            scrub_fcu_event_o,
  input logic                  scrub_ctrl_sweep_done_o
);

  localparam int unsigned COUNT_W       = 32;
  localparam int unsigned DRAIN_CYCLES  = 5;
  localparam int unsigned GOLDEN_DELAY  = 4;
  localparam int unsigned GOLDEN_CYCLES = GOLDEN_EN ? SWEEP_WORDS + DRAIN_CYCLES : 0;

  localparam logic [       ROW_IDX_W-1:0] ROW_LAST    = ROW_IDX_W'(SWEEP_ROWS - 1);
  localparam logic [RESTORE_TARGET_W-1:0] TARGET_LAST = RESTORE_TARGET_W'(SWEEP_WORDS - 1);

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  logic row_ack;
  logic last_row_ack;
  logic golden_ack;
  logic last_ack;

  assign row_ack      = scrub_icache_req_o.valid && icache_scrub_ack_i;
  assign last_row_ack = row_ack && (scrub_icache_req_o.row == ROW_LAST);
  assign golden_ack   = scrub_golden_req_o.valid && golden_scrub_ack_i;
  assign last_ack     = GOLDEN_EN ? (golden_ack && (scrub_golden_req_o.target == TARGET_LAST)) :
      last_row_ack;

  // ==========================================================================
  // Expected order
  // ==========================================================================

  logic [       ROW_IDX_W-1:0] expected_row_q;
  logic [RESTORE_TARGET_W-1:0] expected_target_q;
  logic                        rows_swept_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_row_q <= '0;
    end else if (ctrl_scrub_clear_i) begin
      expected_row_q <= '0;
    end else if (row_ack) begin
      expected_row_q <= last_row_ack ? '0 : expected_row_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_target_q <= '0;
      rows_swept_q      <= 1'b0;
    end else if (ctrl_scrub_clear_i || last_ack) begin
      expected_target_q <= '0;
      rows_swept_q      <= 1'b0;
    end else begin
      if (last_row_ack) rows_swept_q <= 1'b1;
      if (golden_ack) expected_target_q <= expected_target_q + 1'b1;
    end
  end

  // ==========================================================================
  // Waiting time of the row request
  // ==========================================================================

  logic [COUNT_W-1:0] idle_q;
  logic [       15:0] interval_q;
  logic               forced_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= '0;
    end else if (ctrl_scrub_clear_i || row_ack || !scrub_icache_req_o.valid) begin
      idle_q <= '0;
    end else begin
      idle_q <= idle_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      interval_q <= SCRUB_INTERVAL_RESET;
      forced_q   <= 1'b0;
    end else begin
      interval_q <= cfg_i.scrub_interval;
      forced_q   <= scrub_icache_req_o.valid && scrub_icache_req_o.forced && !row_ack &&
                    !ctrl_scrub_clear_i;
    end
  end

  // ==========================================================================
  // Golden scan
  // ==========================================================================

  // The scan opens in the cycle after the first cycle without a cache event,
  // from the fifth after the last row's acknowledge on
  logic [2:0] scan_wait_q;
  logic       scan_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_wait_q <= '0;
      scan_q      <= 1'b0;
    end else if (ctrl_scrub_clear_i || last_ack) begin
      scan_wait_q <= '0;
      scan_q      <= 1'b0;
    end else if (GOLDEN_EN && last_row_ack) begin
      scan_wait_q <= 3'd1;
    end else if ((scan_wait_q == 3'(DRAIN_CYCLES)) && !icache_scrub_event_i.valid) begin
      scan_wait_q <= '0;
      scan_q      <= 1'b1;
    end else if ((scan_wait_q != '0) && (scan_wait_q != 3'(DRAIN_CYCLES))) begin
      scan_wait_q <= scan_wait_q + 1'b1;
    end
  end

  // ==========================================================================
  // Sweep time and its allowance
  // ==========================================================================

  // Cycles with a cache event, and cycles of the golden scan without an
  // acknowledge (pauses included), may each delay the sweep by one cycle
  logic [COUNT_W-1:0] sweep_cycles_q;
  logic [COUNT_W-1:0] slack_q;
  logic [       15:0] interval_max_q;
  logic [COUNT_W-1:0] sweep_bound;
  logic               delay_cycle;

  assign delay_cycle = icache_scrub_event_i.valid || (scan_q && !golden_ack);

  assign sweep_bound = SWEEP_ROWS * (COUNT_W'(interval_max_q) + 1) + GOLDEN_CYCLES + slack_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_cycles_q <= '0;
      slack_q        <= '0;
      interval_max_q <= '0;
    end else if (ctrl_scrub_clear_i) begin
      sweep_cycles_q <= '0;
      slack_q        <= '0;
      interval_max_q <= '0;
    end else if (scrub_ctrl_sweep_done_o) begin
      sweep_cycles_q <= 1;
      slack_q        <= COUNT_W'(delay_cycle);
      interval_max_q <= cfg_i.scrub_interval;
    end else begin
      sweep_cycles_q <= sweep_cycles_q + 1'b1;
      slack_q        <= slack_q + COUNT_W'(delay_cycle);
      if (cfg_i.scrub_interval > interval_max_q) interval_max_q <= cfg_i.scrub_interval;
    end
  end

  // ==========================================================================
  // Golden acknowledge history
  // ==========================================================================

  logic [GOLDEN_DELAY-1:0] golden_ack_history_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) golden_ack_history_q <= '0;
    else golden_ack_history_q <= {golden_ack_history_q[GOLDEN_DELAY-2:0], golden_ack};
  end

  // ==========================================================================
  // Requests
  // ==========================================================================

  a_rows_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    row_ack |-> scrub_icache_req_o.row == expected_row_q)
  else $error("row %0d read, row %0d expected", scrub_icache_req_o.row, expected_row_q);

  a_row_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (scrub_icache_req_o.valid && !icache_scrub_ack_i && !ctrl_scrub_clear_i) |=>
      (scrub_icache_req_o.valid && (scrub_icache_req_o.row == $past(scrub_icache_req_o.row))))
  else $error("row request withdrawn or changed before its acknowledge");

  a_forced_after_interval :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (scrub_icache_req_o.valid && scrub_icache_req_o.forced && !forced_q) |->
      (idle_q >= COUNT_W'(interval_q)))
  else $error("forced read after %0d idle cycles, interval %0d", idle_q, interval_q);

  a_forced_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (scrub_icache_req_o.valid && !scrub_icache_req_o.forced) |->
      (idle_q < COUNT_W'(interval_q)))
  else $error("read not forced after %0d idle cycles, interval %0d", idle_q, interval_q);

  a_golden_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    golden_ack |-> rows_swept_q && (scrub_golden_req_o.target == expected_target_q))
  else $error("golden target %0d read, target %0d expected after all rows",
              scrub_golden_req_o.target, expected_target_q);

  a_golden_target_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    scrub_golden_req_o.valid |-> scrub_golden_req_o.target < RESTORE_TARGET_W'(SWEEP_WORDS))
  else $error("golden target %0d out of range", scrub_golden_req_o.target);

  a_golden_only_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    GOLDEN_EN || !scrub_golden_req_o.valid)
  else $error("golden request without the golden file");

  a_golden_scan_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    scrub_golden_req_o.valid == (scan_q && !ctrl_scrub_pause_i))
  else $error("golden request %0s the scan", scrub_golden_req_o.valid ? "outside" : "missing in");

  a_golden_paused :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ctrl_scrub_pause_i |-> !scrub_golden_req_o.valid)
  else $error("golden request during a restore");

  a_one_target :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(scrub_icache_req_o.valid && scrub_golden_req_o.valid))
  else $error("cache and golden requests in one cycle");

  // ==========================================================================
  // Sweep
  // ==========================================================================

  // The cache refuses a forced read only while its event queue is full, so
  // an event follows. The sweep bound rests on this, and the proof assumes it.
  a_forced_refusal_paid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (scrub_icache_req_o.valid && scrub_icache_req_o.forced && !icache_scrub_ack_i) |=>
      icache_scrub_event_i.valid)
  else $error("forced read refused without a cache event in the next cycle");

  a_sweep_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    scrub_ctrl_sweep_done_o == $past(last_ack))
  else $error("sweep done pulse not in the cycle after the last read");

  a_sweep_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sweep_cycles_q <= sweep_bound)
  else $error("sweep running for %0d cycles, bound %0d", sweep_cycles_q, sweep_bound);

  // ==========================================================================
  // Events
  // ==========================================================================

  a_findings_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(GOLDEN_EN && icache_scrub_event_i.valid && golden_scrub_event_i.valid))
  else $error("cache and golden findings in one cycle, one is lost");

  a_cache_finding_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    icache_scrub_event_i.valid |-> scrub_fcu_event_o == icache_scrub_event_i)
  else $error("cache finding not forwarded");

  a_no_event_invented :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    scrub_fcu_event_o.valid |->
      (icache_scrub_event_i.valid || (GOLDEN_EN && golden_scrub_event_i.valid)))
  else $error("event raised without a finding");

  if (GOLDEN_EN) begin : g_golden_rules
    a_golden_finding_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (golden_scrub_event_i.valid && !icache_scrub_event_i.valid) |->
        scrub_fcu_event_o == golden_scrub_event_i)
    else $error("golden finding not forwarded");

    a_golden_finding_timing :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      golden_scrub_event_i.valid |-> (golden_ack_history_q != '0))
    else $error("golden finding more than %0d cycles after its read", GOLDEN_DELAY);
  end

endmodule

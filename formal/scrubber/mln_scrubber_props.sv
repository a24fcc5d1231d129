// ============================================================================
// mln_scrubber_props.sv : scrubber sweep bound properties for the proof
// ============================================================================

module mln_scrubber_props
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
  input logic                  scrub_ctrl_sweep_done_o,
  input logic [          15:0] wait_count_q,
  input logic [           2:0] drain_count_q,
  input mln_golden_scrub_req_t golden_req_q
);

  localparam int unsigned COUNT_W       = 32;
  localparam int unsigned DRAIN_CYCLES  = 5;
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
  logic refused;

  assign row_ack      = scrub_icache_req_o.valid && icache_scrub_ack_i;
  assign last_row_ack = row_ack && (scrub_icache_req_o.row == ROW_LAST);
  assign golden_ack   = scrub_golden_req_o.valid && golden_scrub_ack_i;
  assign last_ack     = GOLDEN_EN ? (golden_ack && (scrub_golden_req_o.target == TARGET_LAST)) :
      last_row_ack;
  assign refused      = scrub_icache_req_o.valid && scrub_icache_req_o.forced && !icache_scrub_ack_i;

  // ==========================================================================
  // Golden scan
  // ==========================================================================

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
  // Sweep time less its delay cycles
  // ==========================================================================

  // The checker compares the sweep time with the bound plus the delay
  // cycles. Here the cycles without delay are counted instead, which stays
  // small, so no counter can wrap in the induction.
  logic               delay_cycle;
  logic [COUNT_W-1:0] work_q;
  logic [       15:0] interval_max_q;
  logic               refused_q;
  logic [COUNT_W-1:0] sweep_bound;
  logic [COUNT_W-1:0] interval_cost;

  assign delay_cycle   = icache_scrub_event_i.valid || (scan_q && !golden_ack);
  assign interval_cost = COUNT_W'(interval_max_q) + 1;
  assign sweep_bound   = SWEEP_ROWS * interval_cost + GOLDEN_CYCLES;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      work_q         <= '0;
      interval_max_q <= '0;
      refused_q      <= 1'b0;
    end else begin
      refused_q <= refused && !ctrl_scrub_clear_i;
      if (ctrl_scrub_clear_i) begin
        work_q         <= '0;
        interval_max_q <= '0;
      end else if (scrub_ctrl_sweep_done_o) begin
        work_q         <= COUNT_W'(!delay_cycle);
        interval_max_q <= cfg_i.scrub_interval;
      end else begin
        work_q <= work_q + COUNT_W'(!delay_cycle);
        if (cfg_i.scrub_interval > interval_max_q) interval_max_q <= cfg_i.scrub_interval;
      end
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================

  // The register refuses an interval of 0, and the cache refuses a forced
  // read only with an event to follow
  always_comb begin
    if (rst_ni) begin
      assume (cfg_i.scrub_interval != '0);
      if (refused_q) assume (icache_scrub_event_i.valid);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic draining;
  logic [COUNT_W-1:0] row_work;

  assign draining = drain_count_q != '0;
  assign row_work = COUNT_W'(scrub_icache_req_o.row) * interval_cost + COUNT_W'(wait_count_q)
      + COUNT_W'(refused_q);

  always_comb begin
    if (rst_ni) begin
      // Sweep bound
      assert (work_q <= sweep_bound);

      // The golden request is raised exactly in the scan
      assert (scrub_golden_req_o.valid == (scan_q && !ctrl_scrub_pause_i));

      // Phases of the sweep
      assert (scrub_icache_req_o.row <= ROW_LAST);
      assert (golden_req_q.target <= TARGET_LAST);
      assert (drain_count_q <= 3'(DRAIN_CYCLES));
      assert (scan_wait_q == drain_count_q);
      assert (scan_q == golden_req_q.valid);
      if (GOLDEN_EN) begin
        assert (2'(scrub_icache_req_o.valid) + 2'(draining) + 2'(golden_req_q.valid) == 2'd1);
      end else begin
        assert (scrub_icache_req_o.valid && !draining && !golden_req_q.valid);
      end
      if (!scrub_icache_req_o.valid) begin
        assert ((wait_count_q == '0) && !scrub_icache_req_o.forced && !refused_q);
      end
      if (draining || golden_req_q.valid) begin
        assert (scrub_icache_req_o.row == '0);
      end

      // Waiting time of the row request against the largest interval seen
      if (scrub_icache_req_o.valid) begin
        assert (wait_count_q <= interval_max_q);
        if (!scrub_icache_req_o.forced && (wait_count_q != '0)) begin
          assert (wait_count_q < interval_max_q);
        end
      end
      if (refused_q) begin
        assert (scrub_icache_req_o.valid && scrub_icache_req_o.forced);
      end

      // Work done so far in each phase
      if (scrub_ctrl_sweep_done_o) begin
        assert (scrub_icache_req_o.valid && (scrub_icache_req_o.row == '0) && (wait_count_q == '0)
            && !scrub_icache_req_o.forced && !refused_q);
      end else if (scrub_icache_req_o.valid) begin
        assert (work_q <= row_work);
      end else if (draining) begin
        assert (work_q <= SWEEP_ROWS * interval_cost + COUNT_W'(drain_count_q) - 1);
      end else begin
        assert (work_q <= SWEEP_ROWS * interval_cost + DRAIN_CYCLES + COUNT_W'(golden_req_q.target));
      end
    end
  end

endmodule

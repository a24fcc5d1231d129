// ============================================================================
// mln_scrubber.sv : background scrubber of cache rows and golden words
// ============================================================================

module mln_scrubber
  import mln_pkg::*;
#(
  parameter bit          GOLDEN_EN   = 1'b1,
  // Sweep size, reduced only by the proof
  parameter int unsigned SWEEP_ROWS  = CACHE_ROWS,
  parameter int unsigned SWEEP_WORDS = GOLDEN_WORDS
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  mln_cfg_t              cfg_i,

  // Pair control
  input  logic                  ctrl_scrub_clear_i,
  // The pause and the golden inputs are not read when GOLDEN_EN is 0, and
  // the pair then ties them to zero
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic                  ctrl_scrub_pause_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // Cache scrub port
  output mln_scrub_req_t        scrub_icache_req_o,
  input  logic                  icache_scrub_ack_i,
  input  mln_event_t            icache_scrub_event_i,

  // Golden file
  output mln_golden_scrub_req_t scrub_golden_req_o,
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic                  golden_scrub_ack_i,
  input  mln_event_t            golden_scrub_event_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // Findings and progress
  output mln_event_t            scrub_fcu_event_o,
  output logic                  scrub_ctrl_sweep_done_o
);

  localparam int unsigned                 INTERVAL_W  = 16;
  localparam logic [ROW_IDX_W-1:0]        ROW_LAST    = ROW_IDX_W'(SWEEP_ROWS - 1);
  localparam logic [RESTORE_TARGET_W-1:0] TARGET_LAST = RESTORE_TARGET_W'(SWEEP_WORDS - 1);

  // A cache read acknowledged in cycle a shows its first event in a+5 at the
  // latest, when the read is held behind a fill row. An idle event input from
  // that cycle on means the cache has nothing more to report.
  localparam int unsigned                 DRAIN_W      = 3;
  localparam logic [DRAIN_W-1:0]          DRAIN_CYCLES = DRAIN_W'(5);

  // ==========================================================================
  // Declarations
  // ==========================================================================

  mln_scrub_req_t        row_req_q;
  logic [INTERVAL_W-1:0] wait_count_q;
  logic                  wait_over;
  logic                  row_ack;
  logic                  rows_done;

  logic [DRAIN_W-1:0]    drain_count_q;
  logic                  draining;
  logic                  drain_done;

  mln_golden_scrub_req_t golden_req_q;
  logic                  golden_ack;
  logic                  golden_done;

  logic                  sweep_end;
  logic                  sweep_done_q;

  // ==========================================================================
  // Cache rows
  // ==========================================================================

  assign row_ack   = row_req_q.valid && icache_scrub_ack_i;
  assign rows_done = row_ack && (row_req_q.row == ROW_LAST);

  // The request turns forced in its (N+1)-th cycle
  assign wait_over = ({1'b0, wait_count_q} + (INTERVAL_W + 1)'(1'b1)) >=
                     {1'b0, cfg_i.scrub_interval};

  // The request stays in flops, because the cache misses its period on a
  // path that starts at this port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_req_q <= '{valid: 1'b1, forced: 1'b0, row: '0};
    end else if (ctrl_scrub_clear_i) begin
      row_req_q <= '{valid: 1'b1, forced: 1'b0, row: '0};
    end else if (row_ack) begin
      row_req_q.valid  <= !(GOLDEN_EN && rows_done);
      row_req_q.forced <= 1'b0;
      row_req_q.row    <= rows_done ? '0 : row_req_q.row + 1'b1;
    end else if (row_req_q.valid) begin
      row_req_q.forced <= row_req_q.forced || wait_over;
    end else if (golden_done) begin
      row_req_q.valid <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_count_q <= '0;
    end else if (ctrl_scrub_clear_i || row_ack) begin
      wait_count_q <= '0;
    end else if (row_req_q.valid && !row_req_q.forced) begin
      wait_count_q <= wait_count_q + 1'b1;
    end
  end

  // ==========================================================================
  // Cache drain
  // ==========================================================================

  assign draining   = drain_count_q != '0;
  assign drain_done = (drain_count_q == DRAIN_CYCLES) && !icache_scrub_event_i.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_count_q <= '0;
    end else if (ctrl_scrub_clear_i || drain_done) begin
      drain_count_q <= '0;
    end else if (GOLDEN_EN && rows_done) begin
      drain_count_q <= DRAIN_W'(1);
    end else if (draining && (drain_count_q != DRAIN_CYCLES)) begin
      drain_count_q <= drain_count_q + 1'b1;
    end
  end

  // ==========================================================================
  // Golden words
  // ==========================================================================

  assign golden_ack  = GOLDEN_EN && golden_req_q.valid && !ctrl_scrub_pause_i && golden_scrub_ack_i;
  assign golden_done = golden_ack && (golden_req_q.target == TARGET_LAST);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      golden_req_q <= '0;
    end else if (ctrl_scrub_clear_i) begin
      golden_req_q <= '0;
    end else if (drain_done) begin
      golden_req_q <= '{valid: 1'b1, target: '0};
    end else if (golden_done) begin
      golden_req_q <= '0;
    end else if (golden_ack) begin
      golden_req_q.target <= golden_req_q.target + 1'b1;
    end
  end

  // ==========================================================================
  // Sweep end
  // ==========================================================================

  assign sweep_end = GOLDEN_EN ? golden_done : rows_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) sweep_done_q <= 1'b0;
    else sweep_done_q <= sweep_end;
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign scrub_icache_req_o = row_req_q;

  // The pause gates the flop so no golden read is offered in the first cycle
  // of a restore
  always_comb begin
    scrub_golden_req_o       = golden_req_q;
    scrub_golden_req_o.valid = GOLDEN_EN && golden_req_q.valid && !ctrl_scrub_pause_i;
  end

  // Cache and golden findings never meet in one cycle, because the golden
  // scan starts only after the cache has drained and the next sweep's first
  // cache event comes after the last golden one
  always_comb begin
    scrub_fcu_event_o = '0;
    if (icache_scrub_event_i.valid) begin
      scrub_fcu_event_o = icache_scrub_event_i;
    end else if (GOLDEN_EN && golden_scrub_event_i.valid) begin
      scrub_fcu_event_o = golden_scrub_event_i;
    end
  end

  assign scrub_ctrl_sweep_done_o = sweep_done_q;

endmodule

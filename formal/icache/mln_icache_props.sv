// ============================================================================
// mln_icache_props.sv : instruction cache properties for the proof
// ============================================================================

module mln_icache_props
  import mln_pkg::*;
  import mln_icache_pkg::*;
(
    input logic                                                    clk_i,
    input logic                                                    rst_ni,
    input logic                                                    ctrl_icache_flush_i,
    input logic                                                    ctrl_icache_clear_i,
    input mln_fetch_rsp_t                                          icache_core_rsp_o,
    input logic                                                    pipe_f3_fetch,
    input logic                                                    pipe_f3_hit,
    input logic                  [ ECC_CODE_W-1:0]                 pipe_f3_code,
    input logic                                                    pipe_f2_fetch,
    input logic                                                    fwd_valid,
    input mln_icache_wait_e                                        replay_wait,
    input logic                  [TRACK_PTR_W-1:0]                 replay_count,
    input logic                  [TRACK_PTR_W-1:0]                 replay_issued,
    input logic                                                    pipe_f3_lookup,
    input logic                  [      SET_W-1:0]                 pipe_f3_set,
    input logic                  [ CACHE_WAYS-1:0]                 pipe_f3_valid,
    input logic                  [     PLRU_W-1:0]                 pipe_f3_plru,
    input logic                  [ CACHE_SETS-1:0][CACHE_WAYS-1:0] valid_q,
    input logic                  [ CACHE_SETS-1:0][    PLRU_W-1:0] plru_q,
    input mln_icache_valid_upd_t                                   valid_upd_q,
    input mln_icache_valid_upd_t                                   scrub_upd_q,
    input mln_icache_plru_upd_t                                    plru_upd_q,
    input mln_icache_valid_upd_t [ FILL_SLOTS-1:0]                 fill_valid_upd,
    input mln_icache_valid_upd_t [ FILL_SLOTS-1:0]                 fill_upd_q,
    input logic                                                    scrub_overflow,
    input logic                                                    scrub_held_q,
    input logic                                                    scrub_ready_q,
    input logic                  [ FIND_CNT_W-1:0]                 scrub_count_q,
    input logic                                                    scrub_queued_q,
    input logic                                                    scrub_full_q,
    input logic                                                    scrub_f2_valid_q,
    input logic                                                    scrub_f3_valid_q,
    input logic                                                    scrub_f4_valid_q
);

  logic                   kill;
  logic [       XLEN-1:0] reference_data;
  logic [ECC_CHECK_W-1:0] reference_syndrome;
  logic                   reference_single;
  logic                   reference_double;
  logic                   f3_bad_q;

  assign kill = ctrl_icache_flush_i || ctrl_icache_clear_i;

  mln_secded_dec u_reference_dec (
      .code_i        (pipe_f3_code),
      .data_o        (reference_data),
      .syndrome_o    (reference_syndrome),
      .single_error_o(reference_single),
      .double_error_o(reference_double)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) f3_bad_q <= 1'b0;
    else
      f3_bad_q <= pipe_f3_fetch && !kill && pipe_f3_hit && (reference_single || reference_double);
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // No word read with a nonzero syndrome is answered as good
  a_no_good_from_bad_line :
  assert property (@(posedge clk_i)
    !(rst_ni && f3_bad_q && icache_core_rsp_o.valid && !icache_core_rsp_o.error));

  // Valid and PLRU bits read in F2 match the arrays when the lookup is in F3,
  // counting the registered pipe update as written
  logic [CACHE_WAYS-1:0] f3_valid_seen;
  logic [    PLRU_W-1:0] f3_plru_seen;

  always_comb begin
    f3_valid_seen = valid_q[pipe_f3_set] & ~upd_ways(valid_upd_q, pipe_f3_set);
    f3_valid_seen &= ~upd_ways(scrub_upd_q, pipe_f3_set);
    for (int unsigned s = 0; s < FILL_SLOTS; s++) begin
      f3_valid_seen |= upd_ways(fill_upd_q[s], pipe_f3_set);
    end
  end

  assign f3_plru_seen  = (plru_upd_q.valid && plru_upd_q.set == pipe_f3_set) ?
      plru_upd_q.bits : plru_q[pipe_f3_set];

  a_f3_set_state :
  assert property (@(posedge clk_i)
    !rst_ni || !pipe_f3_lookup || (pipe_f3_valid == f3_valid_seen && pipe_f3_plru == f3_plru_seen));

  // A line completed by a fill is valid in the next cycle, whatever else clears the set
  for (genvar s = 0; s < FILL_SLOTS; s++) begin : g_slot
    logic                  line_done_q;
    logic [     SET_W-1:0] line_set_q;
    logic [CACHE_WAYS-1:0] line_way_q;
    logic [CACHE_WAYS-1:0] line_set_valid;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        line_done_q <= 1'b0;
        line_set_q  <= '0;
        line_way_q  <= '0;
      end else begin
        line_done_q <= fill_valid_upd[s].valid && !ctrl_icache_clear_i;
        line_set_q  <= fill_valid_upd[s].set;
        line_way_q  <= fill_valid_upd[s].ways;
      end
    end

    always_comb begin
      line_set_valid = valid_q[line_set_q] & ~upd_ways(valid_upd_q, line_set_q);
      line_set_valid &= ~upd_ways(scrub_upd_q, line_set_q);
      for (int unsigned k = 0; k < FILL_SLOTS; k++) begin
        line_set_valid |= upd_ways(fill_upd_q[k], line_set_q);
      end
    end

    a_line_valid_after_fill :
    assert property (@(posedge clk_i)
      !rst_ni || !line_done_q || (line_set_valid & line_way_q) == line_way_q);
  end

  // Every finding of a scrubber read has room in the event queue
  a_scrub_events_kept :
  assert property (@(posedge clk_i) !(rst_ni && scrub_overflow));

  // ==========================================================================
  // Induction helpers
  // ==========================================================================

  // Fetches in F2 and F3 are exactly the issued and unanswered queue entries
  logic [TRACK_PTR_W-1:0] in_flight;

  assign in_flight = TRACK_PTR_W'(pipe_f2_fetch) + TRACK_PTR_W'(pipe_f3_fetch);

  a_queue_order :
  assert property (@(posedge clk_i)
    !rst_ni || (replay_issued <= replay_count && replay_count <= TRACK_PTR_W'(TRACK_DEPTH)));

  a_in_flight :
  assert property (@(posedge clk_i) !rst_ni || replay_issued == in_flight);

  // The oldest fetch waits with nothing issued behind it
  a_wait_holds_oldest :
  assert property (@(posedge clk_i)
    !rst_ni || replay_wait == WAIT_NONE || (replay_issued == '0 && replay_count != '0));

  // Scrub findings: the queue flags follow the count, and a read is taken
  // only with room for it and every read ahead of it
  a_scrub_queue_flags :
  assert property (@(posedge clk_i)
    !rst_ni || (scrub_count_q <= FIND_CNT_W'(FIND_DEPTH) && scrub_queued_q == (scrub_count_q != '0)
        && scrub_full_q == (scrub_count_q == FIND_CNT_W'(FIND_DEPTH))));

  logic [FIND_CNT_W:0] scrub_claimed;

  assign scrub_claimed = (FIND_CNT_W + 1)'(scrub_count_q) + (FIND_CNT_W + 1)'(scrub_f2_valid_q) +
      (FIND_CNT_W + 1)'(scrub_f3_valid_q) + (FIND_CNT_W + 1)'(scrub_f4_valid_q) +
      (FIND_CNT_W + 1)'(scrub_held_q);

  a_scrub_read_room :
  assert property (@(posedge clk_i)
    !rst_ni || !scrub_ready_q || scrub_claimed < (FIND_CNT_W + 1)'(FIND_DEPTH));

  a_forward_while_waiting :
  assert property (@(posedge clk_i) !(rst_ni && fwd_valid && replay_wait != WAIT_SLOT));

endmodule

// ============================================================================
// mln_icache_checker.sv : instruction cache order and integrity rules
// ============================================================================

// The checker reads only the fields that each rule needs
/* verilator lint_off UNUSEDSIGNAL */
module mln_icache_checker
  import mln_pkg::*;
  import mln_icache_pkg::*;
(
    input logic                                                      clk_i,
    input logic                                                      rst_ni,
    input logic                                                      ctrl_icache_run_i,
    input logic                                                      ctrl_icache_block_i,
    input logic                                                      ctrl_icache_flush_i,
    input logic                                                      ctrl_icache_clear_i,
    input logic                                                      icache_ctrl_busy_o,
    input mln_cfg_t                                                  cfg_i,
    input mln_fetch_req_t                                            core_icache_req_i,
    input logic                                                      icache_core_ready_o,
    input mln_fetch_rsp_t                                            icache_core_rsp_o,
    input mln_rd_req_t             [ FILL_SLOTS-1:0]                 icache_arb_rd_req_o,
    input logic                    [ FILL_SLOTS-1:0]                 arb_icache_grant_i,
    input mln_rd_rsp_t                                               axi_icache_rd_rsp_i,
    input logic                                                      pipe_f2_lookup,
    input logic                                                      pipe_f2_fetch,
    input logic                    [ CACHE_WAYS-1:0]                 pipe_f2_match,
    input logic                    [ CACHE_WAYS-1:0]                 pipe_f2_parity,
    input logic                                                      pipe_f3_lookup,
    input logic                                                      pipe_f3_fetch,
    input logic                    [TRACK_IDX_W-1:0]                 pipe_f3_idx,
    input logic                    [     ADDR_W-1:0]                 pipe_f3_addr,
    input logic                    [      SET_W-1:0]                 pipe_f3_set,
    input logic                                                      pipe_f3_hit,
    input logic                    [ ECC_CODE_W-1:0]                 pipe_f3_code,
    input logic                    [ CACHE_WAYS-1:0]                 pipe_f3_parity,
    input logic                    [ CACHE_WAYS-1:0]                 pipe_f3_valid,
    input logic                    [     PLRU_W-1:0]                 pipe_f3_plru,
    input logic                                                      pipe_deliver,
    input logic                                                      fwd_valid,
    input logic                    [TRACK_IDX_W-1:0]                 replay_head_idx,
    input mln_icache_entry_t                                         replay_head_entry,
    input logic                    [TRACK_PTR_W-1:0]                 replay_count,
    input logic                    [TRACK_PTR_W-1:0]                 replay_issued,
    input mln_icache_wait_e                                          replay_wait,
    input mln_icache_slot_status_t [ FILL_SLOTS-1:0]                 slot_status,
    input logic                    [ FILL_SLOTS-1:0]                 slot_write_go,
    input mln_icache_row_write_t   [ FILL_SLOTS-1:0]                 slot_row_write,
    input mln_icache_valid_upd_t   [ FILL_SLOTS-1:0]                 fill_valid_upd,
    input mln_icache_valid_upd_t   [ FILL_SLOTS-1:0]                 fill_upd_q,
    input logic                    [ CACHE_SETS-1:0][CACHE_WAYS-1:0] valid_q,
    input logic                    [ CACHE_SETS-1:0][    PLRU_W-1:0] plru_q,
    input mln_icache_valid_upd_t                                     valid_upd_q,
    input mln_icache_valid_upd_t                                     scrub_upd_q,
    input mln_icache_plru_upd_t                                      plru_upd_q,
    input mln_scrub_req_t                                            scrub_icache_req_i,
    input logic                                                      icache_scrub_ack_o,
    input logic                                                      scrub_ready,
    input logic                                                      scrub_overflow,
    input logic                                                      scrub_held_q,
    input logic                    [ FIND_CNT_W-1:0]                 scrub_count_q,
    input logic                                                      scrub_queued_q,
    input logic                                                      scrub_full_q,
    input logic                                                      scrub_f2_valid_q,
    input logic                                                      scrub_f3_valid_q,
    input logic                                                      scrub_f4_valid_q,
    input mln_event_t                                                icache_fcu_fetch_event_o,
    input logic                    [            1:0]                 icache_arb_token_take_o
);

  logic kill;

  assign kill = ctrl_icache_flush_i || ctrl_icache_clear_i;

  // ==========================================================================
  // Response order
  // ==========================================================================

  // Own copy of the accepted fetches, answered strictly from the oldest
  localparam int unsigned MODEL_DEPTH = 8;
  localparam int unsigned MODEL_IDX_W = $clog2(MODEL_DEPTH);

  logic [MODEL_DEPTH-1:0][ADDR_W-1:0] model_addr_q;
  logic [MODEL_IDX_W-1:0]             model_head_q;
  logic [MODEL_IDX_W-1:0]             model_tail_q;
  logic [  MODEL_IDX_W:0]             model_count_q;
  logic                               accept;
  logic                               answer;
  logic [     ADDR_W-1:0]             answer_addr;

  assign accept      = core_icache_req_i.valid && icache_core_ready_o;
  assign answer      = !kill && (pipe_deliver || fwd_valid);
  assign answer_addr = pipe_deliver ? pipe_f3_addr : replay_head_entry.addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_head_q  <= '0;
      model_tail_q  <= '0;
      model_count_q <= '0;
    end else if (kill) begin
      model_head_q  <= '0;
      model_tail_q  <= '0;
      model_count_q <= '0;
    end else begin
      if (accept) begin
        model_addr_q[model_tail_q] <= core_icache_req_i.addr;
        model_tail_q               <= model_tail_q + 1'b1;
      end
      if (answer) model_head_q <= model_head_q + 1'b1;
      model_count_q <= model_count_q + (MODEL_IDX_W + 1)'(accept) - (MODEL_IDX_W + 1)'(answer);
    end
  end

  a_answer_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) answer |-> model_count_q != 0)
  else $error("fetch response without an accepted fetch");

  a_answer_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    answer |-> answer_addr == model_addr_q[model_head_q])
  else
    $error("fetch answered out of order: %h, oldest %h", answer_addr, model_addr_q[model_head_q]);

  a_single_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(pipe_deliver && fwd_valid))
  else $error("pipeline and forward answer in one cycle");

  a_f3_is_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (pipe_f3_fetch && !kill) |-> (pipe_f3_idx == replay_head_idx) && (replay_wait == WAIT_NONE))
  else $error("F3 holds a fetch that is not the oldest or while the oldest waits");

  // Issued entries are exactly the fetches in F2 and F3, and a waiting fetch has
  // nothing issued behind it, as in the proof
  logic [TRACK_PTR_W-1:0] in_flight;

  assign in_flight = TRACK_PTR_W'(pipe_f2_fetch) + TRACK_PTR_W'(pipe_f3_fetch);

  a_queue_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (replay_issued <= replay_count) && (replay_count <= TRACK_PTR_W'(TRACK_DEPTH)))
  else $error("replay queue pointers out of order or above %0d entries", TRACK_DEPTH);

  a_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) replay_issued == in_flight)
  else $error("%0d fetches issued, %0d in F2 and F3", replay_issued, in_flight);

  a_wait_holds_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (replay_wait != WAIT_NONE) |-> (replay_issued == '0) && (replay_count != '0))
  else $error("fetches issued while the oldest waits");

  // ==========================================================================
  // Data integrity
  // ==========================================================================

  logic [       XLEN-1:0] reference_data;
  logic [ECC_CHECK_W-1:0] reference_syndrome;
  logic                   reference_single;
  logic                   reference_double;
  logic                   f3_bad;
  logic                   f3_bad_q;

  mln_secded_dec u_reference_dec (
      .code_i        (pipe_f3_code),
      .data_o        (reference_data),
      .syndrome_o    (reference_syndrome),
      .single_error_o(reference_single),
      .double_error_o(reference_double)
  );

  assign f3_bad = pipe_f3_fetch && !kill && pipe_f3_hit && (reference_single || reference_double);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) f3_bad_q <= 1'b0;
    else f3_bad_q <= f3_bad;
  end

  // Same rule as the proof, which takes one clocked expression
  a_no_good_from_bad_line :
  assert property (@(posedge clk_i)
    !(rst_ni && f3_bad_q && icache_core_rsp_o.valid && !icache_core_rsp_o.error))
  else $error("word with a nonzero syndrome delivered as good");

  a_bad_squashed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) f3_bad |-> !pipe_deliver)
  else $error("F3 delivers a hit with syndrome %h", reference_syndrome);

  // A tag with bad parity can equal the tag of another way. The parity error
  // then drops the whole set, so only ways with good parity must hit alone.
  a_one_hot_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pipe_f2_lookup |-> $onehot0(
      pipe_f2_match & ~pipe_f2_parity
  ))
  else $error("line valid in more than one way");

  // The set state read in F2 must match the arrays one cycle later, counting
  // the registered pipe update as written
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
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pipe_f3_lookup |-> (pipe_f3_valid == f3_valid_seen) && (pipe_f3_plru == f3_plru_seen))
  else $error("F3 valid or PLRU bits differ from set %0d", $sampled(pipe_f3_set));

  // Set invalidation after a tag parity error of a fetch or a probe, except
  // a way a fill finishes
  logic                  parity_q;
  logic                  probe_parity_q;
  logic [    ADDR_W-1:0] parity_addr_q;
  logic [CACHE_WAYS-1:0] parity_ways_q;
  logic [     SET_W-1:0] parity_set_q;
  logic [CACHE_WAYS-1:0] parity_keep_q;
  logic [CACHE_WAYS-1:0] parity_keep;
  logic [CACHE_WAYS-1:0] parity_set_valid;

  always_comb begin
    parity_keep = '0;
    for (int unsigned s = 0; s < FILL_SLOTS; s++) begin
      if (fill_valid_upd[s].valid && fill_valid_upd[s].set == pipe_f3_set) begin
        parity_keep |= fill_valid_upd[s].ways;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parity_q       <= 1'b0;
      probe_parity_q <= 1'b0;
      parity_set_q   <= '0;
      parity_addr_q  <= '0;
      parity_ways_q  <= '0;
      parity_keep_q  <= '0;
    end else begin
      parity_q       <= pipe_f3_lookup && !kill && (|pipe_f3_parity);
      probe_parity_q <= pipe_f3_lookup && !pipe_f3_fetch && !kill && (|pipe_f3_parity);
      parity_set_q   <= pipe_f3_set;
      parity_addr_q  <= pipe_f3_addr;
      parity_ways_q  <= pipe_f3_parity;
      parity_keep_q  <= parity_keep;
    end
  end

  always_comb begin
    parity_set_valid = valid_q[parity_set_q] & ~upd_ways(valid_upd_q, parity_set_q);
    parity_set_valid &= ~upd_ways(scrub_upd_q, parity_set_q);
    for (int unsigned s = 0; s < FILL_SLOTS; s++) begin
      parity_set_valid |= upd_ways(fill_upd_q[s], parity_set_q);
    end
  end

  a_parity_invalidates_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    parity_q |-> (parity_set_valid & ~parity_keep_q) == '0)
  else $error("set %0d still valid after a tag parity error", parity_set_q);

  // Probe parity event
  a_probe_parity_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    probe_parity_q |-> icache_fcu_fetch_event_o.valid
        && icache_fcu_fetch_event_o.kind == EVT_TAG_PARITY
        && icache_fcu_fetch_event_o.syndrome == 8'(parity_ways_q)
        && icache_fcu_fetch_event_o.set == parity_set_q
        && icache_fcu_fetch_event_o.addr == parity_addr_q
        && !icache_arb_token_take_o[0])
  else $error("probe of %h with bad parity: no event or a token", parity_addr_q);

  // ==========================================================================
  // Fill slots
  // ==========================================================================

  for (genvar s = 0; s < FILL_SLOTS; s++) begin : g_slot
    localparam int unsigned SLOT = s;

    // A completed line is valid in the next cycle, whatever else clears the set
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
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      line_done_q |-> (line_set_valid & line_way_q) == line_way_q)
    else $error("slot %0d completed a line in set %0d that is not valid", s, line_set_q);

    a_rows_while_filling :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_row_write[s].valid |-> slot_status[s].state == SLOT_FILL)
    else $error("slot %0d holds a row outside a fill", s);

    a_request_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (icache_arb_rd_req_o[s].valid && !arb_icache_grant_i[s] && !kill)
      |=> icache_arb_rd_req_o[s].valid && $stable(
        icache_arb_rd_req_o[s]
    ))
    else $error("slot %0d request changed before its grant", s);

    a_request_outside_device :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
        icache_arb_rd_req_o[s].valid
    ) |-> !in_device_region(
        icache_arb_rd_req_o[s].addr, cfg_i.device_base, cfg_i.device_mask
    ))
    else $error("slot %0d requests %h in the device region", s, icache_arb_rd_req_o[s].addr);

    // Input contracts of the arbiter and the AXI master
    a_grant_with_request :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      arb_icache_grant_i[s] |-> icache_arb_rd_req_o[s].valid || kill)
    else $error("grant of slot %0d without a request", s);

    a_beat_for_granted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (axi_icache_rd_rsp_i.valid && axi_icache_rd_rsp_i.kind == AXI_KIND_W'(SLOT))
      |-> slot_status[s].state == SLOT_FILL)
    else $error("R beat for slot %0d without a granted burst", s);
  end

  a_one_writer_per_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (slot_write_go[0] && slot_write_go[1]) |-> (slot_row_write[0].way != slot_row_write[1].way))
  else $error("both slots write way %0d in one cycle", slot_row_write[0].way);

  a_slots_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (slot_status[0].state != SLOT_IDLE && slot_status[1].state != SLOT_IDLE)
    |-> (slot_status[0].line != slot_status[1].line)
        && !(line_set(
      slot_status[0].line
  ) == line_set(
      slot_status[1].line
  ) && slot_status[0].way == slot_status[1].way))
  else $error("both slots hold one line or one way");

  // ==========================================================================
  // Scrubber port
  // ==========================================================================

  a_forced_scrub_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (scrub_icache_req_i.valid && scrub_icache_req_i.forced && scrub_ready) |-> icache_scrub_ack_o)
  else $error("forced scrubber read of row %0d not taken", scrub_icache_req_i.row);

  a_scrub_ack_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    icache_scrub_ack_o |-> scrub_icache_req_i.valid && scrub_ready)
  else $error("scrubber read taken without a request or without event queue room");

  a_scrub_events_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !scrub_overflow)
  else $error("scrubber finding pushed into a full event queue");

  // Same rules as the induction helpers of the proof
  logic [FIND_CNT_W:0] scrub_claimed;

  assign scrub_claimed = (FIND_CNT_W + 1)'(scrub_count_q) + (FIND_CNT_W + 1)'(scrub_f2_valid_q) +
      (FIND_CNT_W + 1)'(scrub_f3_valid_q) + (FIND_CNT_W + 1)'(scrub_f4_valid_q) +
      (FIND_CNT_W + 1)'(scrub_held_q);

  a_scrub_queue_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    scrub_count_q <= FIND_CNT_W'(FIND_DEPTH) && scrub_queued_q == (scrub_count_q != '0)
        && scrub_full_q == (scrub_count_q == FIND_CNT_W'(FIND_DEPTH)))
  else $error("scrub queue flags differ from the count %0d", scrub_count_q);

  a_scrub_read_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    scrub_ready |-> scrub_claimed < (FIND_CNT_W + 1)'(FIND_DEPTH))
  else $error("scrub read room offered with %0d findings claimed", scrub_claimed);

  // ==========================================================================
  // Control inputs
  // ==========================================================================

  a_ready_when_stopped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ctrl_icache_block_i || !ctrl_icache_run_i || kill) |-> !icache_core_ready_o)
  else $error("fetch ready while blocked, stopped or flushed");

  a_clear_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ctrl_icache_clear_i |-> !icache_ctrl_busy_o)
  else $error("pair clear while a granted fill is in progress");

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind mln_icache mln_icache_checker u_icache_checker (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .ctrl_icache_run_i       (ctrl_icache_run_i),
    .ctrl_icache_block_i     (ctrl_icache_block_i),
    .ctrl_icache_flush_i     (ctrl_icache_flush_i),
    .ctrl_icache_clear_i     (ctrl_icache_clear_i),
    .icache_ctrl_busy_o      (icache_ctrl_busy_o),
    .cfg_i                   (cfg_i),
    .core_icache_req_i       (core_icache_req_i),
    .icache_core_ready_o     (icache_core_ready_o),
    .icache_core_rsp_o       (icache_core_rsp_o),
    .icache_arb_rd_req_o     (icache_arb_rd_req_o),
    .arb_icache_grant_i      (arb_icache_grant_i),
    .axi_icache_rd_rsp_i     (axi_icache_rd_rsp_i),
    .pipe_f2_lookup          (pipe_f2_lookup),
    .pipe_f2_fetch           (pipe_f2_fetch),
    .pipe_f2_match           (pipe_f2_match),
    .pipe_f2_parity          (pipe_f2_parity),
    .pipe_f3_lookup          (pipe_f3_lookup),
    .pipe_f3_fetch           (pipe_f3_fetch),
    .pipe_f3_idx             (pipe_f3_idx),
    .pipe_f3_addr            (pipe_f3_addr),
    .pipe_f3_set             (pipe_f3_set),
    .pipe_f3_hit             (pipe_f3_hit),
    .pipe_f3_code            (pipe_f3_code),
    .pipe_f3_parity          (pipe_f3_parity),
    .pipe_f3_valid           (pipe_f3_valid),
    .pipe_f3_plru            (pipe_f3_plru),
    .pipe_deliver            (pipe_deliver),
    .fwd_valid               (fwd_valid),
    .replay_head_idx         (replay_head_idx),
    .replay_head_entry       (replay_head_entry),
    .replay_count            (replay_count),
    .replay_issued           (replay_issued),
    .replay_wait             (replay_wait),
    .slot_status             (slot_status),
    .slot_write_go           (slot_write_go),
    .slot_row_write          (slot_row_write),
    .fill_valid_upd          (fill_valid_upd),
    .fill_upd_q              (fill_upd_q),
    .valid_q                 (valid_q),
    .plru_q                  (plru_q),
    .valid_upd_q             (valid_upd_q),
    .scrub_upd_q             (scrub_upd_q),
    .plru_upd_q              (plru_upd_q),
    .scrub_icache_req_i      (scrub_icache_req_i),
    .icache_scrub_ack_o      (icache_scrub_ack_o),
    .scrub_ready             (scrub_ready),
    .scrub_overflow          (scrub_overflow),
    .scrub_held_q            (scrub_held_q),
    .scrub_count_q           (u_scrub.count_q),
    .scrub_queued_q          (u_scrub.queued_q),
    .scrub_full_q            (u_scrub.full_q),
    .scrub_f2_valid_q        (u_scrub.f2_valid_q),
    .scrub_f3_valid_q        (u_scrub.f3_valid_q),
    .scrub_f4_valid_q        (u_scrub.f4_valid_q),
    .icache_fcu_fetch_event_o(icache_fcu_fetch_event_o),
    .icache_arb_token_take_o (icache_arb_token_take_o)
);

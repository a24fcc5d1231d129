// ============================================================================
// mln_icache_pipe.sv : fetch pipeline stages F2 and F3
// ============================================================================

module mln_icache_pipe
  import mln_pkg::*;
  import mln_icache_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              kill_i,
    input logic [ADDR_W-1:0] device_base_i,
    input logic [ADDR_W-1:0] device_mask_i,

    // F1 operation
    input mln_icache_op_e                   f1_op_i,
    input logic           [     ADDR_W-1:0] f1_addr_i,
    input logic           [TRACK_IDX_W-1:0] f1_idx_i,
    input logic           [ CACHE_WAYS-1:0] f1_valid_i,

    // Arrays
    input  logic                  [CACHE_WAYS-1:0][TAG_ENTRY_W-1:0] tag_rdata_i,
    input  logic                  [CACHE_WAYS-1:0][   ROW_BITS-1:0] data_rdata_i,
    output logic                  [     SET_W-1:0]                  f2_set_o,
    input  logic                  [CACHE_WAYS-1:0]                  f2_fill_ways_i,
    input  logic                  [    PLRU_W-1:0]                  f2_plru_next_i,
    output logic                  [     SET_W-1:0]                  f3_set_o,
    input  mln_icache_valid_upd_t                                   last_valid_upd_i,
    input  mln_icache_valid_upd_t                                   last_scrub_upd_i,
    input  mln_icache_plru_upd_t                                    last_plru_upd_i,

    // Fill slots and oldest fetch
    input mln_icache_slot_status_t [FILL_SLOTS-1:0] slot_i,
    input logic                                     head_refetch_i,
    input logic                                     head_hint_valid_i,
    input logic                    [     WAY_W-1:0] head_hint_way_i,

    // F3 decision
    output logic                               deliver_o,
    output logic                               deliver_error_o,
    output logic                  [  XLEN-1:0] deliver_data_o,
    output logic                               squash_o,
    output mln_icache_wait_e                   wait_o,
    output logic                  [SLOT_W-1:0] wait_slot_o,
    output logic                               wait_owner_o,
    output logic                               mark_o,
    output logic                               mark_hint_valid_o,
    output logic                  [ WAY_W-1:0] mark_hint_way_o,
    output mln_icache_alloc_t                  alloc_o,
    output logic                               token_o,
    output mln_icache_valid_upd_t              valid_upd_o,
    output mln_icache_plru_upd_t               plru_upd_o,
    output logic                               probe_o,
    output logic                  [LINE_W-1:0] probe_line_o,
    output mln_event_t                         event_o,

    // Stage state for the checker
    output logic                   f2_lookup_o,
    output logic                   f2_fetch_o,
    output logic [ CACHE_WAYS-1:0] f2_match_o,
    output logic [ CACHE_WAYS-1:0] f2_parity_o,
    output logic                   f3_lookup_o,
    output logic                   f3_fetch_o,
    output logic [TRACK_IDX_W-1:0] f3_idx_o,
    output logic [     ADDR_W-1:0] f3_addr_o,
    output logic                   f3_hit_o,
    output logic [ ECC_CODE_W-1:0] f3_code_o,
    output logic [ CACHE_WAYS-1:0] f3_parity_o,
    output logic [ CACHE_WAYS-1:0] f3_valid_o,
    output logic [     PLRU_W-1:0] f3_plru_o
);

  // ==========================================================================
  // F2 tag compare and way select
  // ==========================================================================

  mln_icache_op_e                   f2_op_q;
  logic           [     ADDR_W-1:0] f2_addr_q;
  logic           [TRACK_IDX_W-1:0] f2_idx_q;
  logic           [ CACHE_WAYS-1:0] f2_valid_q;
  logic           [      SET_W-1:0] f3_set;
  logic                             probe_drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) f2_op_q <= OP_NONE;
    else if (kill_i || (squash_o && f1_op_i == OP_FETCH)) f2_op_q <= OP_NONE;
    else f2_op_q <= f1_op_i;
  end

  // The address loads in every cycle and is used only with a lookup in F2.
  // An enable from the F1 operation would bring the kill to 42 flops.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f2_addr_q  <= '0;
      f2_idx_q   <= '0;
      f2_valid_q <= '0;
    end else begin
      f2_addr_q  <= f1_addr_i;
      f2_idx_q   <= f1_idx_i;
      f2_valid_q <= f1_valid_i;
    end
  end

  assign f2_set_o = set_of(f2_addr_q);

  logic [CACHE_WAYS-1:0]                 f2_parity;
  logic [CACHE_WAYS-1:0]                 f2_select;
  logic [CACHE_WAYS-1:0]                 f2_match;
  logic [CACHE_WAYS-1:0][ECC_CODE_W-1:0] f2_word;
  logic [ECC_CODE_W-1:0]                 f2_code;
  logic [     WAY_W-1:0]                 f2_way;
  logic [WORD_SEL_W-1:0]                 f2_word_sel;

  assign f2_word_sel = f2_addr_q[WORD_OFFSET+:WORD_SEL_W];

  // Valid bits of the set
  // The updates decided while the lookup was in F1 wait in their registers
  // and are taken out here, so no way being invalidated can hit. A probe
  // that finds bad parity in F3 drops its set in this cycle, and a lookup
  // of the same set in F2 is masked too, so it neither hits a way being
  // dropped nor reports the same fault again.
  logic                  f2_probe_drop;
  logic [CACHE_WAYS-1:0] f2_valid_kept;
  logic [CACHE_WAYS-1:0] f2_valid;

  always_comb begin
    f2_valid_kept = f2_valid_q & ~upd_ways(last_valid_upd_i, f2_set_o);
    f2_valid_kept &= ~upd_ways(last_scrub_upd_i, f2_set_o);
  end

  assign f2_probe_drop = probe_drop && (f3_set == f2_set_o);
  assign f2_valid      = f2_valid_kept & ~{CACHE_WAYS{f2_probe_drop}};

  for (genvar w = 0; w < CACHE_WAYS; w++) begin : g_compare
    logic tag_parity;

    mln_tag_parity u_tag_parity (
        .tag_i   (tag_rdata_i[w][TAG_W-1:0]),
        .parity_o(tag_parity)
    );

    assign f2_parity[w] = f2_valid[w] && (tag_parity ^ tag_rdata_i[w][TAG_W]);
    assign f2_select[w] = f2_valid_kept[w] && (tag_rdata_i[w][TAG_W-1:0] == tag_of(f2_addr_q));
    assign f2_match[w]  = f2_select[w] && !f2_probe_drop;
    assign f2_word[w]   = data_rdata_i[w][ECC_CODE_W*32'(f2_word_sel)+:ECC_CODE_W];
  end

  // The word and way are selected without the probe drop, which comes late
  // from F3. They are read only with a hit, and a dropped set has none.
  always_comb begin
    f2_code = '0;
    f2_way  = '0;
    for (int unsigned w = 0; w < CACHE_WAYS; w++) begin
      f2_code |= f2_word[w] & {ECC_CODE_W{f2_select[w]}};
      f2_way |= WAY_W'(w) & {WAY_W{f2_select[w]}};
    end
  end

  assign f2_lookup_o = (f2_op_q != OP_NONE);
  assign f2_fetch_o  = (f2_op_q == OP_FETCH);
  assign f2_match_o  = f2_match;
  assign f2_parity_o = f2_parity;

  // ==========================================================================
  // F3 syndrome and decision
  // ==========================================================================

  mln_icache_op_e                   f3_op_q;
  logic           [     ADDR_W-1:0] f3_addr_q;
  logic           [TRACK_IDX_W-1:0] f3_idx_q;
  logic                             f3_hit_q;
  logic           [      WAY_W-1:0] f3_way_q;
  logic           [ CACHE_WAYS-1:0] f3_parity_q;
  logic           [ CACHE_WAYS-1:0] f3_valid_q;
  logic           [     PLRU_W-1:0] f3_plru_q;
  logic           [ LINE_LOW_W-1:0] f3_next_low_q;
  logic           [LINE_HIGH_W-1:0] f3_next_high_q;
  logic                             f3_low_carry_q;
  logic           [ ECC_CODE_W-1:0] f3_code_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) f3_op_q <= OP_NONE;
    else if (kill_i || (squash_o && f2_op_q == OP_FETCH)) f3_op_q <= OP_NONE;
    else f3_op_q <= f2_op_q;
  end

  // Valid and PLRU bits of the set are read before F3, so F3 never indexes
  // the arrays. The two halves of the next line are formed here, each with
  // its own carry chain, and F3 only selects the high half.
  // The stage loads in every cycle and is read only with a lookup in F3.
  logic [LINE_W-1:0] f2_line;

  assign f2_line = f2_addr_q[ADDR_W-1:LINE_OFFSET_W];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f3_addr_q      <= '0;
      f3_idx_q       <= '0;
      f3_hit_q       <= 1'b0;
      f3_way_q       <= '0;
      f3_parity_q    <= '0;
      f3_valid_q     <= '0;
      f3_plru_q      <= '0;
      f3_next_low_q  <= '0;
      f3_next_high_q <= '0;
      f3_low_carry_q <= 1'b0;
    end else begin
      f3_addr_q      <= f2_addr_q;
      f3_idx_q       <= f2_idx_q;
      f3_hit_q       <= |f2_match;
      f3_way_q       <= f2_way;
      f3_parity_q    <= f2_parity;
      f3_valid_q     <= f2_valid_kept | f2_fill_ways_i;
      f3_plru_q      <= f2_plru_next_i;
      f3_next_low_q  <= f2_line[LINE_LOW_W-1:0] + 1'b1;
      f3_next_high_q <= f2_line[LINE_W-1:LINE_LOW_W] + 1'b1;
      f3_low_carry_q <= &f2_line[LINE_LOW_W-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    f3_code_q <= f2_code;
  end

  // The cache never corrects in place, so the corrected word is not used.
  // Any nonzero syndrome is an error, which keeps the column compares of the
  // double flag off the decision.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [       XLEN-1:0] f3_data_unused;
  logic                   f3_double_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ECC_CHECK_W-1:0] f3_syndrome;
  logic                   f3_single;

  mln_secded_dec u_secded_dec (
      .code_i        (f3_code_q),
      .data_o        (f3_data_unused),
      .syndrome_o    (f3_syndrome),
      .single_error_o(f3_single),
      .double_error_o(f3_double_unused)
  );

  // Lookup result
  logic                  f3_hit;
  logic [CACHE_WAYS-1:0] f3_parity;
  logic [    LINE_W-1:0] f3_line;
  logic                  fetch_active;
  logic                  probe_active;
  logic [CACHE_WAYS-1:0] held;
  logic                  parity_error;
  logic                  data_error;
  logic                  device;
  logic [FILL_SLOTS-1:0] slot_idle;
  logic [FILL_SLOTS-1:0] slot_match;
  logic [    SLOT_W-1:0] free_slot;
  logic [    SLOT_W-1:0] match_slot;
  logic                  any_idle;
  logic                  both_idle;
  logic                  refetch_direct;

  assign f3_set       = set_of(f3_addr_q);
  assign f3_line      = f3_addr_q[ADDR_W-1:LINE_OFFSET_W];
  assign f3_set_o     = f3_set;
  assign fetch_active = (f3_op_q == OP_FETCH) && !kill_i;
  assign probe_active = (f3_op_q == OP_PROBE) && !kill_i;

  always_comb begin
    held       = '0;
    slot_idle  = '0;
    slot_match = '0;
    for (int unsigned s = 0; s < FILL_SLOTS; s++) begin
      slot_idle[s]  = (slot_i[s].state == SLOT_IDLE);
      slot_match[s] = !slot_idle[s] && (slot_i[s].line == f3_line);
      if (!slot_idle[s] && line_set(slot_i[s].line) == f3_set) held[slot_i[s].way] = 1'b1;
    end
  end

  // A way that the scrubber invalidated while the lookup was in F2 is
  // dropped from the hit and the parity flags. The scrubber reports its
  // fault, and the lookup misses as if the way had been invalid.
  logic [CACHE_WAYS-1:0] f3_scrub_clear;

  assign f3_scrub_clear = upd_ways(last_scrub_upd_i, f3_set);
  assign f3_hit         = f3_hit_q && !f3_scrub_clear[f3_way_q];
  assign f3_parity      = f3_parity_q & ~f3_scrub_clear;
  assign parity_error   = |f3_parity;
  assign probe_drop     = (f3_op_q == OP_PROBE) && parity_error;
  assign data_error     = f3_hit && (f3_syndrome != '0);
  assign device         = line_in_device(f3_line, device_base_i, device_mask_i);
  assign any_idle       = |slot_idle;
  assign both_idle      = &slot_idle;
  assign free_slot      = slot_idle[0] ? 1'b0 : 1'b1;
  assign match_slot     = slot_match[0] ? 1'b0 : 1'b1;

  // Refetch into the hit way needs a free slot and the way still unclaimed
  assign refetch_direct = any_idle && !device && !held[f3_way_q];

  // The update decided by the lookup ahead reaches the arrays in this cycle
  logic [CACHE_WAYS-1:0] f3_valid;
  logic [    PLRU_W-1:0] f3_plru;

  always_comb begin
    f3_valid = f3_valid_q & ~upd_ways(last_valid_upd_i, f3_set) & ~f3_scrub_clear;
    f3_plru  = f3_plru_q;
    if (last_plru_upd_i.valid && last_plru_upd_i.set == f3_set) f3_plru = last_plru_upd_i.bits;
  end

  // Victim is the hinted way, an invalid way or the pseudo-LRU way, never a held one
  logic [CACHE_WAYS-1:0] invalid_ways;
  logic [     WAY_W-1:0] victim;
  logic [     WAY_W-1:0] lru_way;
  logic                  hint_usable;

  assign invalid_ways = ~f3_valid & ~held;
  assign lru_way      = plru_victim(f3_plru);
  assign hint_usable  = (f3_op_q == OP_FETCH) && head_hint_valid_i && invalid_ways[head_hint_way_i];

  always_comb begin
    logic found;
    victim = held[lru_way] ? (lru_way ^ WAY_W'(1'b1)) : lru_way;
    found  = 1'b0;
    for (int unsigned w = 0; w < CACHE_WAYS; w++) begin
      if (invalid_ways[w] && !found) begin
        victim = WAY_W'(w);
        found  = 1'b1;
      end
    end
    if (hint_usable) victim = head_hint_way_i;
  end

  // ==========================================================================
  // F3 decision
  // ==========================================================================

  always_comb begin
    deliver_o         = 1'b0;
    deliver_error_o   = 1'b0;
    deliver_data_o    = f3_code_q[XLEN-1:0];
    squash_o          = 1'b0;
    wait_o            = WAIT_NONE;
    wait_slot_o       = '0;
    wait_owner_o      = 1'b0;
    mark_o            = 1'b0;
    mark_hint_valid_o = 1'b0;
    mark_hint_way_o   = '0;
    token_o           = 1'b0;
    valid_upd_o       = '0;
    valid_upd_o.set   = f3_set;
    plru_upd_o        = '0;
    plru_upd_o.set    = f3_set;
    event_o           = '0;
    event_o.set       = f3_set;
    event_o.addr      = f3_addr_q;

    if (fetch_active) begin
      if (parity_error) begin
        // A tag parity error drops the set and replays, so the next miss is a refetch
        squash_o          = 1'b1;
        mark_o            = 1'b1;
        valid_upd_o.valid = 1'b1;
        valid_upd_o.ways  = '1;
        event_o.valid     = 1'b1;
        event_o.kind      = EVT_TAG_PARITY;
        event_o.syndrome  = 8'(f3_parity);
      end else if (data_error) begin
        squash_o          = 1'b1;
        valid_upd_o.valid = 1'b1;
        valid_upd_o.ways  = CACHE_WAYS'(1'b1) << f3_way_q;
        event_o.valid     = 1'b1;
        event_o.kind      = f3_single ? EVT_DATA_SINGLE : EVT_DATA_DOUBLE;
        event_o.syndrome  = f3_syndrome;
        event_o.way       = f3_way_q;
        if (refetch_direct) begin
          token_o      = 1'b1;
          wait_o       = WAIT_SLOT;
          wait_slot_o  = free_slot;
          wait_owner_o = 1'b1;
        end else begin
          mark_o            = 1'b1;
          mark_hint_valid_o = 1'b1;
          mark_hint_way_o   = f3_way_q;
          wait_o            = (any_idle || device) ? WAIT_NONE : WAIT_FREE;
        end
      end else if (f3_hit) begin
        deliver_o        = 1'b1;
        plru_upd_o.valid = 1'b1;
        plru_upd_o.bits  = plru_touch(f3_plru, f3_way_q);
      end else if (device) begin
        deliver_o       = 1'b1;
        deliver_error_o = 1'b1;
        event_o.valid   = 1'b1;
        event_o.kind    = EVT_DEVICE_FETCH;
      end else if (|slot_match) begin
        squash_o    = 1'b1;
        wait_o      = WAIT_SLOT;
        wait_slot_o = match_slot;
      end else if (any_idle) begin
        squash_o          = 1'b1;
        wait_o            = WAIT_SLOT;
        wait_slot_o       = free_slot;
        wait_owner_o      = 1'b1;
        token_o           = head_refetch_i;
        valid_upd_o.valid = 1'b1;
        valid_upd_o.ways  = CACHE_WAYS'(1'b1) << victim;
        plru_upd_o.valid  = 1'b1;
        plru_upd_o.bits   = plru_touch(f3_plru, victim);
      end else begin
        squash_o = 1'b1;
        wait_o   = WAIT_FREE;
      end
    end

    // Probe with bad parity drops the set, without refetch or token
    if (probe_active && parity_error) begin
      valid_upd_o.valid = 1'b1;
      valid_upd_o.ways  = '1;
      event_o.valid     = 1'b1;
      event_o.kind      = EVT_TAG_PARITY;
      event_o.syndrome  = 8'(f3_parity);
    end

    // A probed line is filled only when absent, clean and outside the device region
    if (probe_active && !parity_error && !f3_hit && !device && !(|slot_match) && any_idle) begin
      valid_upd_o.valid = 1'b1;
      valid_upd_o.ways  = CACHE_WAYS'(1'b1) << victim;
      plru_upd_o.valid  = 1'b1;
      plru_upd_o.bits   = plru_touch(f3_plru, victim);
    end
  end

  // ==========================================================================
  // Slot allocation and next-line probe
  // ==========================================================================

  // Same conditions as the decision above, without the kill. The kill comes
  // late through a wide buffer tree, so the fill slot and the probe register
  // apply it to their state and the wide fields load earlier in the cycle.
  // A slot is allocated after a hit only to refetch a bad word, so the fields
  // test the hit and not the syndrome.
  logic alloc_fetch;
  logic alloc_probe;
  logic line_absent;

  assign line_absent = !f3_hit && !device && !(|slot_match) && any_idle;
  assign alloc_fetch = (f3_op_q == OP_FETCH) && !parity_error &&
      (data_error ? refetch_direct : line_absent);
  assign alloc_probe = (f3_op_q == OP_PROBE) && !parity_error && line_absent;
  assign probe_o     = (f3_op_q == OP_FETCH) && !parity_error && line_absent &&
      !head_refetch_i && both_idle;

  always_comb begin
    alloc_o       = '0;
    alloc_o.valid = alloc_fetch || alloc_probe;
    alloc_o.slot  = free_slot;
    alloc_o.line  = f3_line;
    alloc_o.half  = f3_addr_q[HALF_OFFSET] && !alloc_probe;
    alloc_o.way   = f3_hit ? f3_way_q : victim;
    if (alloc_probe) alloc_o.cls = RD_CLASS_PREFETCH;
    else if (f3_hit || head_refetch_i) alloc_o.cls = RD_CLASS_REFETCH;
    else alloc_o.cls = RD_CLASS_DEMAND;
  end

  logic [LINE_HIGH_W-1:0] next_high;

  assign next_high    = f3_low_carry_q ? f3_next_high_q : f3_line[LINE_W-1:LINE_LOW_W];
  assign probe_line_o = {next_high, f3_next_low_q};

  assign f3_lookup_o = (f3_op_q != OP_NONE);
  assign f3_fetch_o  = (f3_op_q == OP_FETCH);
  assign f3_idx_o    = f3_idx_q;
  assign f3_addr_o   = f3_addr_q;
  assign f3_hit_o    = f3_hit;
  assign f3_code_o   = f3_code_q;
  assign f3_parity_o = f3_parity;
  assign f3_valid_o  = f3_valid;
  assign f3_plru_o   = f3_plru;

endmodule

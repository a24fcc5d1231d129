// ============================================================================
// mln_icache_scrub.sv : check of scrubber array reads
// ============================================================================

module mln_icache_scrub
  import mln_pkg::*;
  import mln_icache_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Read taken in F1, and a forced read held for the next cycle
    input logic                 go_i,
    input logic [ROW_IDX_W-1:0] row_i,
    input logic                 hold_i,

    // Arrays
    input  logic [CACHE_WAYS-1:0][TAG_ENTRY_W-1:0] tag_rdata_i,
    input  logic [CACHE_WAYS-1:0][   ROW_BITS-1:0] data_rdata_i,
    output logic [     SET_W-1:0]                  f2_set_o,
    output logic [     SET_W-1:0]                  f3_set_o,
    input  logic [CACHE_WAYS-1:0]                  f3_line_valid_i,

    input mln_icache_slot_status_t [FILL_SLOTS-1:0] slot_i,

    output logic                  ready_o,
    output mln_icache_valid_upd_t valid_upd_o,
    output mln_event_t            event_o,
    output logic                  overflow_o
);

  // ==========================================================================
  // F2 parity and syndromes of every way
  // ==========================================================================

  logic                 f2_valid_q;
  logic [ROW_IDX_W-1:0] f2_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f2_valid_q <= 1'b0;
      f2_row_q   <= '0;
    end else begin
      f2_valid_q <= go_i;
      if (go_i) f2_row_q <= row_i;
    end
  end

  assign f2_set_o = f2_row_q[ROW_IDX_W-1:1];

  logic [CACHE_WAYS-1:0]                                 f2_parity;
  logic [CACHE_WAYS-1:0][ROW_WORDS-1:0][ECC_CHECK_W-1:0] f2_syndrome;

  // Only the syndromes are formed here. The error flags and the choice of
  // the first bad word wait for F3, which keeps F2 to the macro read and
  // the check trees.
  for (genvar w = 0; w < CACHE_WAYS; w++) begin : g_way_check
    logic tag_parity;

    mln_tag_parity u_tag_parity (
        .tag_i   (tag_rdata_i[w][TAG_W-1:0]),
        .parity_o(tag_parity)
    );

    assign f2_parity[w] = tag_parity ^ tag_rdata_i[w][TAG_W];

    for (genvar k = 0; k < ROW_WORDS; k++) begin : g_word
      logic [XLEN-1:0] data_unused;
      logic            single_unused;
      logic            double_unused;

      mln_secded_dec u_secded_dec (
          .code_i        (data_rdata_i[w][k*ECC_CODE_W+:ECC_CODE_W]),
          .data_o        (data_unused),
          .syndrome_o    (f2_syndrome[w][k]),
          .single_error_o(single_unused),
          .double_error_o(double_unused)
      );
    end
  end

  // ==========================================================================
  // F3 action on ways still current
  // ==========================================================================

  logic                                                  f3_valid_q;
  logic [ ROW_IDX_W-1:0]                                 f3_row_q;
  logic [     SET_W-1:0]                                 f3_set;
  logic [CACHE_WAYS-1:0]                                 f3_parity_q;
  logic [CACHE_WAYS-1:0][ROW_WORDS-1:0][ECC_CHECK_W-1:0] f3_word_syndrome_q;
  logic [CACHE_WAYS-1:0][    TAG_W-1:0]                  f3_tags_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f3_valid_q  <= 1'b0;
      f3_row_q    <= '0;
      f3_parity_q <= '0;
    end else begin
      f3_valid_q <= f2_valid_q;
      if (f2_valid_q) begin
        f3_row_q    <= f2_row_q;
        f3_parity_q <= f2_parity;
      end
    end
  end

  // Syndromes and tags load in every cycle and are read only with a valid F3
  always_ff @(posedge clk_i) begin
    f3_word_syndrome_q <= f2_syndrome;
    for (int unsigned w = 0; w < CACHE_WAYS; w++) f3_tags_q[w] <= tag_rdata_i[w][TAG_W-1:0];
  end

  // First bad word of each way
  logic [CACHE_WAYS-1:0]                  f3_data_error;
  logic [CACHE_WAYS-1:0][ECC_CHECK_W-1:0] f3_syndrome;

  always_comb begin
    for (int unsigned w = 0; w < CACHE_WAYS; w++) begin
      f3_data_error[w] = 1'b0;
      f3_syndrome[w]   = '0;
      for (int unsigned k = 0; k < ROW_WORDS; k++) begin
        if (f3_word_syndrome_q[w][k] != '0 && !f3_data_error[w]) begin
          f3_data_error[w] = 1'b1;
          f3_syndrome[w]   = f3_word_syndrome_q[w][k];
        end
      end
    end
  end

  assign f3_set = f3_row_q[ROW_IDX_W-1:1];

  logic [CACHE_WAYS-1:0] held;
  logic [CACHE_WAYS-1:0] tag_flags;
  logic [CACHE_WAYS-1:0] data_flags;

  assign f3_set_o = f3_set;

  always_comb begin
    held = '0;
    for (int unsigned s = 0; s < FILL_SLOTS; s++) begin
      if (slot_i[s].state != SLOT_IDLE && line_set(slot_i[s].line) == f3_set) begin
        held[slot_i[s].way] = 1'b1;
      end
    end
  end

  // A way held by a fill slot is skipped. This covers every row written
  // since the read, because a slot holds its way until the cycle after its
  // last row write. Ways cleared since the read are already out of the
  // valid bits.
  assign tag_flags  = f3_parity_q & f3_line_valid_i & ~held;
  assign data_flags = f3_data_error & f3_line_valid_i & ~held;

  // A tag error drops the whole set, and data errors of the same read go with it
  mln_icache_finding_t finding;
  logic                finding_valid;

  always_comb begin
    finding     = '0;
    finding.row = f3_row_q;
    if (|tag_flags) begin
      finding.tag  = 1'b1;
      finding.ways = tag_flags;
    end else begin
      finding.ways     = data_flags;
      finding.syndrome = f3_syndrome;
      finding.tags     = f3_tags_q;
    end
  end

  assign finding_valid = f3_valid_q && (|finding.ways);

  // A tag finding clears every way of the set but those held by a fill slot.
  // A held way is either still filling, so already invalid, or was filled
  // after the read.
  always_comb begin
    valid_upd_o       = '0;
    valid_upd_o.valid = finding_valid;
    valid_upd_o.set   = f3_set;
    valid_upd_o.ways  = finding.tag ? ~held : finding.ways;
  end

  // ==========================================================================
  // F4 finding register
  // ==========================================================================

  // The finding is registered before it enters the event queue, so the slot
  // compare of F3 and the queue's write select are not timed in one cycle.
  // It loads in every cycle and is read only with its valid bit.
  mln_icache_finding_t f4_finding_q;
  logic                f4_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) f4_valid_q <= 1'b0;
    else f4_valid_q <= finding_valid;
  end

  always_ff @(posedge clk_i) begin
    f4_finding_q <= finding;
  end

  // ==========================================================================
  // Event queue
  // ==========================================================================

  // Every flagged way of a data finding raises its own event, one per cycle.
  // A finding goes out directly when nothing older waits, and whatever it
  // cannot raise in that cycle is queued behind the older ones.
  //
  // The queue is a ring with one-hot pointers. The F4 finding is written at
  // the write pointer in every cycle it is valid, and the pointer moves only
  // if the finding is kept, so the wide entries have enables from flops and
  // only the ways of the entries follow the late raise decision.
  logic [FIND_DEPTH-1:0][ ROW_IDX_W-1:0]                  entry_row_q;
  logic [FIND_DEPTH-1:0][CACHE_WAYS-1:0][ECC_CHECK_W-1:0] entry_syndrome_q;
  logic [FIND_DEPTH-1:0][CACHE_WAYS-1:0][      TAG_W-1:0] entry_tags_q;
  logic [FIND_DEPTH-1:0]                                  entry_tag_q;
  logic [FIND_DEPTH-1:0][CACHE_WAYS-1:0]                  entry_ways_q;
  logic [FIND_DEPTH-1:0]                                  read_q;
  logic [FIND_DEPTH-1:0]                                  read_next;
  logic [FIND_DEPTH-1:0]                                  write_q;
  logic [FIND_CNT_W-1:0]                                  count_q;
  logic [FIND_CNT_W-1:0]                                  count_next;
  logic [FIND_CNT_W-1:0]                                  count_kept;
  logic                                                   queued_q;
  logic                                                   full_q;
  logic                                                   pop;
  logic                                                   push;
  logic                                                   head_valid;
  logic                                                   head_tag;
  logic [CACHE_WAYS-1:0]                                  head_ways;
  logic [     WAY_W-1:0]                                  head_way;
  logic [CACHE_WAYS-1:0]                                  head_rest;
  logic                                                   head_done;

  // Lowest flagged way
  function automatic logic [WAY_W-1:0] first_way(input logic [CACHE_WAYS-1:0] ways);
    logic found;
    first_way = '0;
    found     = 1'b0;
    for (int unsigned w = 0; w < CACHE_WAYS; w++) begin
      if (ways[w] && !found) begin
        first_way = WAY_W'(w);
        found     = 1'b1;
      end
    end
  endfunction

  // Head control
  always_comb begin
    head_tag  = f4_finding_q.tag;
    head_ways = f4_finding_q.ways;
    for (int unsigned i = 0; i < FIND_DEPTH; i++) begin
      if (queued_q && read_q[i]) begin
        head_tag  = entry_tag_q[i];
        head_ways = entry_ways_q[i];
      end
    end
  end

  assign head_valid = queued_q || f4_valid_q;
  assign head_rest  = head_ways & ~(CACHE_WAYS'(1'b1) << head_way);
  assign head_done  = head_tag || (head_rest == '0);
  assign pop        = queued_q && head_done;
  assign push       = f4_valid_q && (queued_q || !head_done);
  assign count_kept = pop ? count_q - 1'b1 : count_q;

  assign head_way = first_way(head_ways);

  // Head fields
  // The wide fields are selected by copies of the head pointer and the
  // queued flag, so the control flops above keep a small load. Each entry
  // and the F4 finding first pick the syndrome and tag of their own first
  // flagged way, from their own flops, so the head way only labels the
  // event and selects no wide field.
  logic [FIND_DEPTH-1:0]                  read_copy_q;
  logic                                   queued_copy_q;
  logic [FIND_DEPTH-1:0][ECC_CHECK_W-1:0] entry_first_syndrome;
  logic [FIND_DEPTH-1:0][      TAG_W-1:0] entry_first_tag;
  logic [ECC_CHECK_W-1:0]                 f4_first_syndrome;
  logic [      TAG_W-1:0]                 f4_first_tag;
  logic [ ROW_IDX_W-1:0]                  head_row;
  logic [ECC_CHECK_W-1:0]                 head_syndrome;
  logic [      TAG_W-1:0]                 head_tag_word;

  always_comb begin
    for (int unsigned i = 0; i < FIND_DEPTH; i++) begin
      entry_first_syndrome[i] = entry_syndrome_q[i][first_way(entry_ways_q[i])];
      entry_first_tag[i]      = entry_tags_q[i][first_way(entry_ways_q[i])];
    end
    f4_first_syndrome = f4_finding_q.syndrome[first_way(f4_finding_q.ways)];
    f4_first_tag      = f4_finding_q.tags[first_way(f4_finding_q.ways)];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_copy_q   <= FIND_DEPTH'(1'b1);
      queued_copy_q <= 1'b0;
    end else begin
      read_copy_q   <= read_next;
      queued_copy_q <= count_next != '0;
    end
  end

  always_comb begin
    head_row      = f4_finding_q.row;
    head_syndrome = f4_first_syndrome;
    head_tag_word = f4_first_tag;
    for (int unsigned i = 0; i < FIND_DEPTH; i++) begin
      if (queued_copy_q && read_copy_q[i]) begin
        head_row      = entry_row_q[i];
        head_syndrome = entry_first_syndrome[i];
        head_tag_word = entry_first_tag[i];
      end
    end
  end

  always_comb begin
    event_o       = '0;
    event_o.valid = head_valid;
    event_o.set   = head_row[ROW_IDX_W-1:1];
    if (head_tag) begin
      // The tags of the set cannot be trusted, so only the row is given
      event_o.kind     = EVT_SCRUB_TAG;
      event_o.syndrome = 8'(head_ways);
      event_o.addr     = {{TAG_W{1'b0}}, head_row, {HALF_OFFSET{1'b0}}};
    end else begin
      event_o.kind     = EVT_SCRUB_DATA;
      event_o.syndrome = head_syndrome;
      event_o.way      = head_way;
      event_o.addr     = {head_tag_word, head_row, {HALF_OFFSET{1'b0}}};
    end
    if (!head_valid) event_o = '0;
  end

  // Entries
  // A full ring takes no finding, even in a cycle that frees its head, so
  // the head is never overwritten and the write enable stays off the raise
  // decision. The read room below keeps the ring from filling up. A finding
  // raised directly is kept with the ways it still has to raise.
  logic [FIND_DEPTH-1:0] entry_write;

  assign entry_write = write_q & {FIND_DEPTH{f4_valid_q && !full_q}};

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < FIND_DEPTH; i++) begin
      if (entry_write[i]) begin
        entry_row_q[i]      <= f4_finding_q.row;
        entry_syndrome_q[i] <= f4_finding_q.syndrome;
        entry_tags_q[i]     <= f4_finding_q.tags;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_tag_q  <= '0;
      entry_ways_q <= '0;
    end else begin
      for (int unsigned i = 0; i < FIND_DEPTH; i++) begin
        if (entry_write[i]) begin
          entry_tag_q[i]  <= f4_finding_q.tag;
          entry_ways_q[i] <= queued_q ? f4_finding_q.ways : head_rest;
        end else if (read_q[i] && queued_q) begin
          entry_ways_q[i] <= head_rest;
        end
      end
    end
  end

  // Pointers and count
  assign read_next = pop ? {read_q[FIND_DEPTH-2:0], read_q[FIND_DEPTH-1]} : read_q;

  always_comb begin
    count_next = count_kept;
    if (push && !full_q) count_next = count_kept + 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q   <= FIND_DEPTH'(1'b1);
      write_q  <= FIND_DEPTH'(1'b1);
      count_q  <= '0;
      queued_q <= 1'b0;
      full_q   <= 1'b0;
    end else begin
      read_q <= read_next;
      if (push && !full_q) write_q <= {write_q[FIND_DEPTH-2:0], write_q[FIND_DEPTH-1]};
      count_q  <= count_next;
      queued_q <= count_next != '0;
      full_q   <= count_next == FIND_CNT_W'(FIND_DEPTH);
    end
  end

  // Read room
  // Each read in flight or held may add one finding, so a read is taken only
  // while the queue has room for it and for every read ahead of it. The sum
  // is formed for the next cycle and registered, because the ready output
  // reaches the array enables and the valid bit writes. A read leaving F3 is
  // counted whether or not it found a fault, since its finding depends on
  // the row writes of the same cycle.
  //
  // The sum is formed from flops twice, for a head that is raised in full
  // and for one that is kept. The raise decision, the read taken and the
  // forced read held in this cycle come late and only select the compare.
  logic [FIND_CNT_W:0] claim_kept;
  logic [FIND_CNT_W:0] claim_done;
  logic [         2:0] room_kept;
  logic [         2:0] room_done;
  logic [         2:0] room;
  logic                ready_next;
  logic                ready_q;

  always_comb begin
    claim_kept = (FIND_CNT_W + 1)'(count_q) + (FIND_CNT_W + 1)'(f2_valid_q) +
        (FIND_CNT_W + 1)'(f3_valid_q) + (FIND_CNT_W + 1)'(f4_valid_q && !full_q);
    claim_done = (FIND_CNT_W + 1)'(count_q) + (FIND_CNT_W + 1)'(f2_valid_q) +
        (FIND_CNT_W + 1)'(f3_valid_q) + (FIND_CNT_W + 1)'(f4_valid_q && queued_q && !full_q) -
        (FIND_CNT_W + 1)'(queued_q);
    for (int unsigned n = 0; n < 3; n++) begin
      room_kept[n] = claim_kept < (FIND_CNT_W + 1)'(FIND_DEPTH - n);
      room_done[n] = claim_done < (FIND_CNT_W + 1)'(FIND_DEPTH - n);
    end
  end

  assign room = head_done ? room_done : room_kept;

  always_comb begin
    if (go_i && hold_i) ready_next = room[2];
    else if (go_i || hold_i) ready_next = room[1];
    else ready_next = room[0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ready_q <= 1'b1;
    else ready_q <= ready_next;
  end

  assign ready_o    = ready_q;
  assign overflow_o = push && full_q;

endmodule

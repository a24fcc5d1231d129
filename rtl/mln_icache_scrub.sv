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
    input logic                 held_read_i,

    // Arrays
    input  logic [CACHE_WAYS-1:0][TAG_ENTRY_W-1:0] tag_rdata_i,
    input  logic [CACHE_WAYS-1:0][   ROW_BITS-1:0] data_rdata_i,
    output logic [     SET_W-1:0]                  f2_set_o,
    output logic [     SET_W-1:0]                  f3_set_o,
    input  logic [CACHE_WAYS-1:0]                  f2_touch_i,
    input  logic [CACHE_WAYS-1:0]                  f3_touch_i,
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

  logic [CACHE_WAYS-1:0]                  f2_parity;
  logic [CACHE_WAYS-1:0]                  f2_data_error;
  logic [CACHE_WAYS-1:0][ECC_CHECK_W-1:0] f2_syndrome;

  for (genvar w = 0; w < CACHE_WAYS; w++) begin : g_way_check
    logic                                  tag_parity;
    logic [ROW_WORDS-1:0][ECC_CHECK_W-1:0] word_syndrome;
    logic [ROW_WORDS-1:0]                  word_error;

    mln_tag_parity u_tag_parity (
        .tag_i   (tag_rdata_i[w][TAG_W-1:0]),
        .parity_o(tag_parity)
    );

    assign f2_parity[w] = tag_parity ^ tag_rdata_i[w][TAG_W];

    for (genvar k = 0; k < ROW_WORDS; k++) begin : g_word
      logic [XLEN-1:0] data_unused;
      logic            single_error;
      logic            double_error;

      mln_secded_dec u_secded_dec (
          .code_i        (data_rdata_i[w][k*ECC_CODE_W+:ECC_CODE_W]),
          .data_o        (data_unused),
          .syndrome_o    (word_syndrome[k]),
          .single_error_o(single_error),
          .double_error_o(double_error)
      );

      assign word_error[k] = single_error || double_error;
    end

    assign f2_data_error[w] = |word_error;

    always_comb begin
      f2_syndrome[w] = '0;
      for (int unsigned k = 0; k < ROW_WORDS; k++) begin
        if (word_error[k] && f2_syndrome[w] == '0) f2_syndrome[w] = word_syndrome[k];
      end
    end
  end

  // ==========================================================================
  // F3 action on ways still current
  // ==========================================================================

  logic                                   f3_valid_q;
  logic [ ROW_IDX_W-1:0]                  f3_row_q;
  logic [     SET_W-1:0]                  f3_set;
  logic [CACHE_WAYS-1:0]                  f3_parity_q;
  logic [CACHE_WAYS-1:0]                  f3_data_error_q;
  logic [CACHE_WAYS-1:0][ECC_CHECK_W-1:0] f3_syndrome_q;
  logic [CACHE_WAYS-1:0][      TAG_W-1:0] f3_tags_q;
  logic [CACHE_WAYS-1:0]                  f3_touch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f3_valid_q      <= 1'b0;
      f3_row_q        <= '0;
      f3_parity_q     <= '0;
      f3_data_error_q <= '0;
      f3_touch_q      <= '0;
    end else begin
      f3_valid_q <= f2_valid_q;
      if (f2_valid_q) begin
        f3_row_q        <= f2_row_q;
        f3_parity_q     <= f2_parity;
        f3_data_error_q <= f2_data_error;
        f3_touch_q      <= f2_touch_i;
      end
    end
  end

  // Tags as read, for the address of data findings
  always_ff @(posedge clk_i) begin
    if (f2_valid_q) begin
      f3_syndrome_q <= f2_syndrome;
      for (int unsigned w = 0; w < CACHE_WAYS; w++) f3_tags_q[w] <= tag_rdata_i[w][TAG_W-1:0];
    end
  end

  assign f3_set = f3_row_q[ROW_IDX_W-1:1];

  logic [CACHE_WAYS-1:0] held;
  logic [CACHE_WAYS-1:0] skip;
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

  // Ways written, filled or invalidated since the read are skipped
  assign skip       = held | f3_touch_q | f3_touch_i;
  assign tag_flags  = f3_parity_q & f3_line_valid_i & ~skip;
  assign data_flags = f3_data_error_q & f3_line_valid_i & ~skip;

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
      finding.syndrome = f3_syndrome_q;
      finding.tags     = f3_tags_q;
    end
  end

  assign finding_valid = f3_valid_q && (|finding.ways);

  always_comb begin
    valid_upd_o       = '0;
    valid_upd_o.valid = finding_valid;
    valid_upd_o.set   = f3_set;
    valid_upd_o.ways  = finding.tag ? '1 : finding.ways;
  end

  // ==========================================================================
  // F4 finding register
  // ==========================================================================

  // The finding is registered before it enters the event queue, so the slot
  // compare of F3 and the queue's write select are not timed in one cycle.
  // The valid bits are still cleared from F3.
  mln_icache_finding_t f4_finding_q;
  logic                f4_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) f4_valid_q <= 1'b0;
    else f4_valid_q <= finding_valid;
  end

  always_ff @(posedge clk_i) begin
    if (finding_valid) f4_finding_q <= finding;
  end

  // ==========================================================================
  // Event queue
  // ==========================================================================

  // Every flagged way of a data finding raises its own event, one per cycle.
  // A finding goes out directly when nothing older waits, and whatever it
  // cannot raise in that cycle is queued behind the older ones.
  mln_icache_finding_t [FIND_DEPTH-1:0] queue_q;
  mln_icache_finding_t [FIND_DEPTH-1:0] queue_next;
  logic                [FIND_CNT_W-1:0] count_q;
  logic                [FIND_CNT_W-1:0] count_next;
  logic                [FIND_CNT_W-1:0] count_kept;
  logic                                 queued;
  logic                                 queued_q;
  logic                [  FIND_DEPTH:0] tail_q;
  logic                [  FIND_DEPTH:0] tail_next;
  logic                                 pop;
  logic                [FIND_DEPTH-1:0] write_entry;
  mln_icache_finding_t                  head;
  logic                                 head_valid;
  logic                [     WAY_W-1:0] head_way;
  logic                [CACHE_WAYS-1:0] head_rest;
  logic                                 head_done;
  logic                                 push;

  // The occupancy is also kept as a flag and a one-hot tail, so the write
  // select of the wide queue entries needs no compare or decode of the count
  assign queued     = queued_q;
  assign head       = queued ? queue_q[0] : f4_finding_q;
  assign head_valid = queued || f4_valid_q;
  assign head_rest  = head.ways & ~(CACHE_WAYS'(1'b1) << head_way);
  assign head_done  = head.tag || (head_rest == '0);
  assign pop        = queued && head_done;
  assign push       = f4_valid_q && (queued || !head_done);
  assign count_kept = pop ? count_q - 1'b1 : count_q;

  for (genvar i = 0; i < FIND_DEPTH; i++) begin : g_write_entry
    assign write_entry[i] = push && (pop ? tail_q[i+1] : tail_q[i]);
  end

  always_comb begin
    logic found;
    head_way = '0;
    found    = 1'b0;
    for (int unsigned w = 0; w < CACHE_WAYS; w++) begin
      if (head.ways[w] && !found) begin
        head_way = WAY_W'(w);
        found    = 1'b1;
      end
    end
  end

  always_comb begin
    event_o       = '0;
    event_o.valid = head_valid;
    event_o.set   = head.row[ROW_IDX_W-1:1];
    if (head.tag) begin
      // The tags of the set cannot be trusted, so only the row is given
      event_o.kind     = EVT_SCRUB_TAG;
      event_o.syndrome = 8'(head.ways);
      event_o.addr     = {{TAG_W{1'b0}}, head.row, {HALF_OFFSET{1'b0}}};
    end else begin
      event_o.kind     = EVT_SCRUB_DATA;
      event_o.syndrome = head.syndrome[head_way];
      event_o.way      = head_way;
      event_o.addr     = {head.tags[head_way], head.row, {HALF_OFFSET{1'b0}}};
    end
    if (!head_valid) event_o = '0;
  end

  always_comb begin
    queue_next = queue_q;
    if (pop) begin
      for (int unsigned i = 0; i + 1 < FIND_DEPTH; i++) begin
        queue_next[i] = queue_q[i+1];
      end
      queue_next[FIND_DEPTH-1] = '0;
    end else if (queued) begin
      queue_next[0].ways = head_rest;
    end
    for (int unsigned i = 0; i < FIND_DEPTH; i++) begin
      if (write_entry[i]) begin
        queue_next[i] = f4_finding_q;
        if (!queued) queue_next[i].ways = head_rest;
      end
    end
  end

  always_comb begin
    count_next = count_kept;
    if (push && count_kept < FIND_CNT_W'(FIND_DEPTH)) count_next = count_kept + 1'b1;
    tail_next = '0;
    tail_next[count_next] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_q  <= '0;
      count_q  <= '0;
      queued_q <= 1'b0;
      tail_q   <= (FIND_DEPTH + 1)'(1'b1);
    end else begin
      queue_q  <= queue_next;
      count_q  <= count_next;
      queued_q <= count_next != '0;
      tail_q   <= tail_next;
    end
  end

  // Each read in flight or held may add one finding, so a read is taken only
  // while the queue has room for it and for every read ahead of it. The
  // queued findings and the reads in F3 and F4 are summed a cycle ahead,
  // because the acknowledge that depends on the sum reaches the array enables.
  // A read leaving F3 is counted whether or not it found a fault, since its
  // finding depends on the row writes of the same cycle and is too late here.
  logic [FIND_CNT_W:0] claimed;
  logic [FIND_CNT_W:0] claim_next;
  logic [FIND_CNT_W:0] claim_q;

  assign claim_next = (FIND_CNT_W + 1)'(count_next) + (FIND_CNT_W + 1)'(f2_valid_q) +
      (FIND_CNT_W + 1)'(f3_valid_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) claim_q <= '0;
    else claim_q <= claim_next;
  end

  assign claimed = claim_q + (FIND_CNT_W + 1)'(held_read_i) + (FIND_CNT_W + 1)'(f2_valid_q);

  assign ready_o = claimed < (FIND_CNT_W + 1)'(FIND_DEPTH);
  assign overflow_o = push && (count_kept == FIND_CNT_W'(FIND_DEPTH));

endmodule

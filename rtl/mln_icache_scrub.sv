// ============================================================================
// mln_icache_scrub.sv : check of scrubber array reads
// ============================================================================

module mln_icache_scrub
  import mln_pkg::*;
  import mln_icache_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Read taken in F1
    input logic             go_i,
    input logic [SET_W-1:0] set_i,

    // Arrays
    input  logic [CACHE_WAYS-1:0][TAG_ENTRY_W-1:0] tag_rdata_i,
    input  logic [CACHE_WAYS-1:0][   ROW_BITS-1:0] data_rdata_i,
    output logic [     SET_W-1:0]                  f2_set_o,
    output logic [     SET_W-1:0]                  f3_set_o,
    input  logic [CACHE_WAYS-1:0]                  f2_touch_i,
    input  logic [CACHE_WAYS-1:0]                  f3_touch_i,
    input  logic [CACHE_WAYS-1:0]                  f3_line_valid_i,

    input mln_icache_slot_status_t [FILL_SLOTS-1:0] slot_i,

    output mln_icache_valid_upd_t valid_upd_o,
    output mln_event_t            event_o
);

  // ==========================================================================
  // F2 parity and syndromes of every way
  // ==========================================================================

  logic             f2_valid_q;
  logic [SET_W-1:0] f2_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f2_valid_q <= 1'b0;
      f2_set_q   <= '0;
    end else begin
      f2_valid_q <= go_i;
      if (go_i) f2_set_q <= set_i;
    end
  end

  assign f2_set_o = f2_set_q;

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
  logic [     SET_W-1:0]                  f3_set_q;
  logic [CACHE_WAYS-1:0]                  f3_parity_q;
  logic [CACHE_WAYS-1:0]                  f3_data_error_q;
  logic [CACHE_WAYS-1:0][ECC_CHECK_W-1:0] f3_syndrome_q;
  logic [CACHE_WAYS-1:0]                  f3_touch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f3_valid_q      <= 1'b0;
      f3_set_q        <= '0;
      f3_parity_q     <= '0;
      f3_data_error_q <= '0;
      f3_touch_q      <= '0;
    end else begin
      f3_valid_q <= f2_valid_q;
      if (f2_valid_q) begin
        f3_set_q        <= f2_set_q;
        f3_parity_q     <= f2_parity;
        f3_data_error_q <= f2_data_error;
        f3_touch_q      <= f2_touch_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (f2_valid_q) f3_syndrome_q <= f2_syndrome;
  end

  logic [CACHE_WAYS-1:0] held;
  logic [CACHE_WAYS-1:0] skip;
  logic [CACHE_WAYS-1:0] tag_flags;
  logic [CACHE_WAYS-1:0] data_flags;
  logic [     WAY_W-1:0] report_way;

  assign f3_set_o = f3_set_q;

  always_comb begin
    held = '0;
    for (int unsigned s = 0; s < FILL_SLOTS; s++) begin
      if (slot_i[s].state != SLOT_IDLE && line_set(slot_i[s].line) == f3_set_q) begin
        held[slot_i[s].way] = 1'b1;
      end
    end
  end

  // Ways written, filled or invalidated since the read are skipped
  assign skip       = held | f3_touch_q | f3_touch_i;
  assign tag_flags  = f3_parity_q & f3_line_valid_i & ~skip;
  assign data_flags = f3_data_error_q & f3_line_valid_i & ~skip;

  always_comb begin
    logic found;
    report_way = '0;
    found      = 1'b0;
    for (int unsigned w = 0; w < CACHE_WAYS; w++) begin
      if (data_flags[w] && !found) begin
        report_way = WAY_W'(w);
        found      = 1'b1;
      end
    end
  end

  always_comb begin
    valid_upd_o     = '0;
    valid_upd_o.set = f3_set_q;
    event_o         = '0;
    event_o.set     = f3_set_q;

    if (f3_valid_q && (|tag_flags)) begin
      valid_upd_o.valid = 1'b1;
      valid_upd_o.ways  = '1;
      event_o.valid     = 1'b1;
      event_o.kind      = EVT_SCRUB_TAG;
      event_o.syndrome  = 8'(tag_flags);
    end else if (f3_valid_q && (|data_flags)) begin
      valid_upd_o.valid = 1'b1;
      valid_upd_o.ways  = data_flags;
      event_o.valid     = 1'b1;
      event_o.kind      = EVT_SCRUB_DATA;
      event_o.syndrome  = f3_syndrome_q[report_way];
      event_o.way       = report_way;
    end
  end

endmodule

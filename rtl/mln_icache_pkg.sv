// ============================================================================
// mln_icache_pkg.sv : instruction cache internal types
// ============================================================================

package mln_icache_pkg;

  import mln_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  // verilog_format: off
  localparam int unsigned LINE_W      = ADDR_W - LINE_OFFSET_W;
  localparam int unsigned LINE_LOW_W  = LINE_W / 2;
  localparam int unsigned LINE_HIGH_W = LINE_W - LINE_LOW_W;
  localparam int unsigned HALF_OFFSET = LINE_OFFSET_W - 1;
  localparam int unsigned WORD_OFFSET = 3;
  localparam int unsigned SLOT_W      = $clog2(FILL_SLOTS);
  localparam int unsigned BEAT_CNT_W  = $clog2(FILL_BEATS);
  localparam int unsigned BEAT_WORDS  = AXI_DATA_W / XLEN;
  localparam int unsigned LINE_ROWS   = FILL_BEATS / 2;
  localparam int unsigned TRACK_DEPTH = 4;
  localparam int unsigned TRACK_IDX_W = $clog2(TRACK_DEPTH);
  localparam int unsigned TRACK_PTR_W = TRACK_IDX_W + 1;
  localparam int unsigned FIND_DEPTH  = 4;
  localparam int unsigned FIND_CNT_W  = $clog2(FIND_DEPTH + 1);
  // verilog_format: on

  // ==========================================================================
  // Enums
  // ==========================================================================

  // Lookup carried down the fetch pipeline
  typedef enum logic [1:0] {
    OP_NONE  = 2'd0,
    OP_FETCH = 2'd1,
    OP_PROBE = 2'd2
  } mln_icache_op_e;

  // Gray code, with FILL all ones for the grant step of the fill slot
  typedef enum logic [1:0] {
    SLOT_IDLE   = 2'b00,
    SLOT_REQ    = 2'b01,
    SLOT_FILL   = 2'b11,
    SLOT_LINGER = 2'b10
  } mln_icache_slot_state_e;

  // What the oldest unanswered fetch waits for
  typedef enum logic [1:0] {
    WAIT_NONE = 2'd0,
    WAIT_SLOT = 2'd1,
    WAIT_FREE = 2'd2
  } mln_icache_wait_e;

  // ==========================================================================
  // Structs
  // ==========================================================================

  // Fill slot as seen by the pipeline and the replay queue
  typedef struct packed {
    mln_icache_slot_state_e state;
    logic [LINE_W-1:0]      line;
    logic                   half;
    logic [WAY_W-1:0]       way;
    mln_rd_class_e          cls;
    logic [BEAT_CNT_W-1:0]  beat_count;
  } mln_icache_slot_status_t;

  // Slot allocation decided in F3
  typedef struct packed {
    logic              valid;
    logic [SLOT_W-1:0] slot;
    mln_rd_class_e     cls;
    logic [LINE_W-1:0] line;
    logic              half;
    logic [WAY_W-1:0]  way;
  } mln_icache_alloc_t;

  // Replay queue entry
  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic              refetch;
    logic              hint_valid;
    logic [WAY_W-1:0]  hint_way;
  } mln_icache_entry_t;

  // Valid-bit update of one set
  typedef struct packed {
    logic                  valid;
    logic [SET_W-1:0]      set;
    logic [CACHE_WAYS-1:0] ways;
  } mln_icache_valid_upd_t;

  // Pseudo-LRU update of one set
  typedef struct packed {
    logic              valid;
    logic [SET_W-1:0]  set;
    logic [PLRU_W-1:0] bits;
  } mln_icache_plru_upd_t;

  // Row write held by a fill slot
  typedef struct packed {
    logic                   valid;
    logic                   waited;
    logic [ROW_IDX_W-1:0]   row;
    logic [WAY_W-1:0]       way;
    logic                   tag_write;
    logic                   last;
    logic [TAG_ENTRY_W-1:0] tag_entry;
    logic [ROW_BITS-1:0]    data;
  } mln_icache_row_write_t;

  // Copy of the row write state that selects the write data
  typedef struct packed {
    logic             valid;
    logic             waited;
    logic [WAY_W-1:0] way;
  } mln_icache_write_copy_t;

  // Scrubber finding whose events are still to be raised
  typedef struct packed {
    logic                                   tag;
    logic [ROW_IDX_W-1:0]                   row;
    logic [CACHE_WAYS-1:0]                  ways;
    logic [CACHE_WAYS-1:0][ECC_CHECK_W-1:0] syndrome;
    logic [CACHE_WAYS-1:0][TAG_W-1:0]       tags;
  } mln_icache_finding_t;

  // R beat for one slot
  typedef struct packed {
    logic                  valid;
    logic                  error;
    logic [AXI_DATA_W-1:0] data;
  } mln_icache_beat_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // Tree pseudo-LRU, bit 0 picks the half, bit 1 a way of 0 and 1, bit 2 of 2 and 3
  function automatic logic [WAY_W-1:0] plru_victim(input logic [PLRU_W-1:0] bits);
    return bits[0] ? {1'b1, bits[2]} : {1'b0, bits[1]};
  endfunction

  function automatic logic [PLRU_W-1:0] plru_touch(input logic [PLRU_W-1:0] bits,
                                                   input logic [WAY_W-1:0] way);
    logic [PLRU_W-1:0] next;
    next    = bits;
    next[0] = ~way[1];
    if (way[1]) next[2] = ~way[0];
    else next[1] = ~way[0];
    return next;
  endfunction

  // Ways that a valid-bit update clears or sets in one set
  function automatic logic [CACHE_WAYS-1:0] upd_ways(input mln_icache_valid_upd_t upd,
                                                     input logic [SET_W-1:0] set);
    return (upd.valid && upd.set == set) ? upd.ways : '0;
  endfunction

  // Field helpers read part of their argument
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SET_W-1:0] line_set(input logic [LINE_W-1:0] line);
    return line[SET_W-1:0];
  endfunction

  function automatic logic [TAG_W-1:0] line_tag(input logic [LINE_W-1:0] line);
    return line[LINE_W-1:SET_W];
  endfunction

  // Offsets inside the line are ignored, so any overlap with the region counts
  function automatic logic line_in_device(
      input logic [LINE_W-1:0] line, input logic [ADDR_W-1:0] base, input logic [ADDR_W-1:0] mask);
    logic [ADDR_W-1:0] line_mask;
    line_mask = {mask[ADDR_W-1:LINE_OFFSET_W], {LINE_OFFSET_W{1'b0}}};
    return in_device_region({line, {LINE_OFFSET_W{1'b0}}}, base, line_mask);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage

// ============================================================================
// mln_icache_fill.sv : one instruction cache fill slot
// ============================================================================

module mln_icache_fill
  import mln_pkg::*;
  import mln_icache_pkg::*;
#(
    parameter int unsigned SLOT = 0
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    flush_i,
    input  logic                    clear_i,
    input  mln_icache_alloc_t       alloc_i,
    input  logic                    grant_i,
    input  mln_icache_beat_t        beat_i,
    input  logic                    write_go_i,
    output mln_rd_req_t             rd_req_o,
    output mln_icache_slot_status_t status_o,
    output mln_icache_row_write_t   row_write_o,
    output mln_icache_write_copy_t  write_copy_o,
    output logic                    error_first_o,
    output logic                    busy_o
);

  // ==========================================================================
  // State
  // ==========================================================================

  mln_icache_slot_state_e                  state_q;
  mln_icache_slot_state_e                  state;
  mln_icache_slot_state_e                  state_next;
  logic                                    grant_q;
  logic                                    grant_ready_q;
  logic                   [    LINE_W-1:0] line_q;
  logic                                    half_q;
  logic                   [     WAY_W-1:0] way_q;
  mln_rd_class_e                           cls_q;
  logic                                    error_q;
  logic                                    error_next;
  logic                   [BEAT_CNT_W-1:0] beat_count_q;
  logic                   [BEAT_CNT_W-1:0] beat_count_next;
  logic                   [ LINE_ROWS-1:0] row_pending_q;
  logic                   [ LINE_ROWS-1:0] row_pending_next;
  logic                                    row_waited_q;
  logic                   [AXI_DATA_W-1:0] first_data_q     [LINE_ROWS];
  logic                   [AXI_DATA_W-1:0] second_data_q    [LINE_ROWS];
  logic                                    tag_parity;

  logic                                    alloc_take;
  logic                                    beat_take;
  logic                                    beat_last;
  logic                                    row_done;
  logic                                    done_row;
  logic                                    write_sel;
  logic                                    row_written;

  assign alloc_take  = alloc_i.valid && (alloc_i.slot == SLOT_W'(SLOT)) && (state == SLOT_IDLE);
  assign beat_take   = beat_i.valid && (state == SLOT_FILL);
  assign beat_last   = beat_take && (beat_count_q == BEAT_CNT_W'(FILL_BEATS - 1));
  assign row_done    = beat_take && beat_count_q[0] && !beat_i.error && !error_q;
  assign done_row    = beat_count_q[1];
  assign write_sel   = !row_pending_q[0];
  assign row_written = write_go_i && (|row_pending_q);

  assign error_first_o = beat_take && beat_i.error && !error_q;

  if (2'(SLOT_FILL) != 2'b11) begin : g_state_code_check
    $error("mln_icache_fill: the grant step needs FILL as 11");
  end

  // ==========================================================================
  // Slot sequence
  // ==========================================================================

  // Grant step
  // The grant arrives late in the cycle and is registered as it comes. The
  // slot state is the state flops with FILL, which is all ones, ORed in when
  // the grant of the last cycle met the slot in REQ without a clear. This
  // keeps every gate off the grant, whose window between setup and hold is
  // narrow in the unit layout. A grant in the flush cycle still issues the
  // read, and its beats must be taken.
  assign state = mln_icache_slot_state_e'(2'(state_q) | {2{grant_q && grant_ready_q}});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q       <= 1'b0;
      grant_ready_q <= 1'b0;
    end else begin
      grant_q       <= grant_i;
      grant_ready_q <= (state == SLOT_REQ) && !clear_i;
    end
  end

  // The allocation comes without the kill, so a flush keeps an idle slot here
  always_comb begin
    state_next = state;
    case (state)
      SLOT_IDLE: begin
        if (alloc_take && !flush_i) state_next = SLOT_REQ;
      end
      SLOT_REQ: begin
        if (flush_i) state_next = SLOT_IDLE;
      end
      SLOT_FILL: begin
        if (beat_last && (beat_i.error || error_q)) state_next = SLOT_LINGER;
        else if (row_written && write_sel) state_next = SLOT_LINGER;
      end
      SLOT_LINGER: begin
        state_next = SLOT_IDLE;
      end
      default: state_next = SLOT_IDLE;
    endcase
    if (clear_i) state_next = SLOT_IDLE;
  end

  // The error flag and the beat count are read only while the slot fills,
  // so they clear in every idle cycle instead of on the allocation, which
  // keeps the F3 decision off these flops
  always_comb begin
    error_next = error_q;
    if (state == SLOT_IDLE) error_next = 1'b0;
    else if (error_first_o) error_next = 1'b1;
  end

  always_comb begin
    beat_count_next = beat_count_q;
    if (state == SLOT_IDLE) beat_count_next = '0;
    else if (beat_take) beat_count_next = beat_count_q + 1'b1;
  end

  // Rows are written in burst order. An error beat drops every row still
  // pending, so the line never turns valid. Rows are pending only while the
  // slot fills, so the allocation is left out, which keeps the F3 decision
  // off these flops.
  always_comb begin
    row_pending_next = row_pending_q;
    if (row_written) row_pending_next[write_sel] = 1'b0;
    if (row_done) row_pending_next[done_row] = 1'b1;
    if (error_first_o || clear_i) row_pending_next = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= SLOT_IDLE;
      error_q       <= 1'b0;
      beat_count_q  <= '0;
      row_pending_q <= '0;
    end else begin
      state_q       <= state_next;
      error_q       <= error_next;
      beat_count_q  <= beat_count_next;
      row_pending_q <= row_pending_next;
    end
  end

  // Request fields
  // They follow the allocation port while the slot is idle and are read only
  // after it leaves idle, which keeps the late allocation decision off their
  // enables.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q <= '0;
      half_q <= 1'b0;
      way_q  <= '0;
      cls_q  <= RD_CLASS_DEMAND;
    end else if (state == SLOT_IDLE) begin
      line_q <= alloc_i.line;
      half_q <= alloc_i.half;
      way_q  <= alloc_i.way;
      cls_q  <= alloc_i.cls;
    end
  end

  // ==========================================================================
  // Beat and row buffers
  // ==========================================================================

  // Both rows of the line have their own buffers, so a row can wait behind
  // forced scrubber reads and the other slot for as long as it takes. Each
  // buffer loads in every cycle that waits for its beat, which keeps the R
  // handshake off the wide enables, and a row that meets an error is never
  // written.
  for (genvar r = 0; r < LINE_ROWS; r++) begin : g_row
    localparam int unsigned ROW = r;

    always_ff @(posedge clk_i) begin
      if (state == SLOT_FILL && beat_count_q == BEAT_CNT_W'(2 * ROW)) begin
        first_data_q[r] <= beat_i.data;
      end
    end

    always_ff @(posedge clk_i) begin
      if (state == SLOT_FILL && beat_count_q == BEAT_CNT_W'(2 * ROW + 1)) begin
        second_data_q[r] <= beat_i.data;
      end
    end
  end

  // Set when the row on offer was already pending in the cycle before
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) row_waited_q <= 1'b0;
    else row_waited_q <= |(row_pending_q & row_pending_next);
  end

  // Copies for the write data
  // The wide data muxes of the slot and of the ways are selected by copies
  // of the row state, so the flops that schedule the write and address the
  // macros keep a small load. The row select has one copy for each 16 bits
  // of a word, which drives its mux cells with no buffer tree in front of
  // the encoders.
  localparam int unsigned ROW_PIECES = 4;
  localparam int unsigned PIECE_W    = XLEN / ROW_PIECES;

  logic                   [ROW_WORDS-1:0][ROW_PIECES-1:0] data_row_q;
  mln_icache_write_copy_t                                 write_copy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_row_q   <= '1;
      write_copy_q <= '0;
    end else begin
      data_row_q          <= '{default: {ROW_PIECES{!row_pending_next[0]}}};
      write_copy_q.valid  <= |row_pending_next;
      write_copy_q.waited <= |(row_pending_q & row_pending_next);
      if (state == SLOT_IDLE) write_copy_q.way <= alloc_i.way;
    end
  end

  // Row encode
  // The beats are kept as they arrive and the row on offer is encoded on its
  // way to the macros, which keeps the encoders off the R data input path.
  logic [ROW_BITS-1:0] row_code;

  for (genvar k = 0; k < ROW_WORDS; k++) begin : g_row_enc
    localparam int unsigned BEAT = k / BEAT_WORDS;
    localparam int unsigned PART = k % BEAT_WORDS;

    logic [XLEN-1:0] word;

    for (genvar q = 0; q < ROW_PIECES; q++) begin : g_piece
      localparam int unsigned LOW = PART * XLEN + q * PIECE_W;

      assign word[q*PIECE_W+:PIECE_W] = BEAT == 0 ?
          first_data_q[data_row_q[k][q]][LOW+:PIECE_W] :
          second_data_q[data_row_q[k][q]][LOW+:PIECE_W];
    end

    mln_secded_enc u_secded_enc (
        .data_i(word),
        .code_o(row_code[k*ECC_CODE_W+:ECC_CODE_W])
    );
  end

  mln_tag_parity u_tag_parity (
      .tag_i   (line_tag(line_q)),
      .parity_o(tag_parity)
  );

  // ==========================================================================
  // Outputs
  // ==========================================================================

  always_comb begin
    rd_req_o       = '0;
    rd_req_o.valid = (state == SLOT_REQ);
    rd_req_o.cls   = cls_q;
    rd_req_o.size  = SIZE_8;
    rd_req_o.addr  = {line_q, half_q, {HALF_OFFSET{1'b0}}};
  end

  always_comb begin
    status_o            = '0;
    status_o.state      = state;
    status_o.line       = line_q;
    status_o.half       = half_q;
    status_o.way        = way_q;
    status_o.cls        = cls_q;
    status_o.beat_count = beat_count_q;
  end

  always_comb begin
    row_write_o           = '0;
    row_write_o.valid     = |row_pending_q;
    row_write_o.waited    = row_waited_q;
    row_write_o.row       = {line_set(line_q), half_q ^ write_sel};
    row_write_o.way       = way_q;
    row_write_o.tag_write = !write_sel;
    row_write_o.last      = write_sel;
    row_write_o.tag_entry = {tag_parity, line_tag(line_q)};
    row_write_o.data      = row_code;
  end

  assign write_copy_o = write_copy_q;

  assign busy_o = (state == SLOT_FILL);

endmodule

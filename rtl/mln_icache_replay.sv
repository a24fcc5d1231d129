// ============================================================================
// mln_icache_replay.sv : replay queue of unanswered fetches
// ============================================================================

module mln_icache_replay
  import mln_pkg::*;
  import mln_icache_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Fetch accepted from the core
    input  logic                   push_i,
    input  logic [     ADDR_W-1:0] push_addr_i,
    output logic [TRACK_IDX_W-1:0] tail_idx_o,
    output logic                   accept_ok_o,

    // Replay issue
    output logic                   issue_valid_o,
    output logic                   issue_pick_o,
    output logic [TRACK_IDX_W-1:0] issue_idx_o,
    output logic [     ADDR_W-1:0] issue_addr_o,
    input  logic                   issue_i,

    // Oldest fetch, decided in F3
    output logic              [TRACK_IDX_W-1:0] head_idx_o,
    output mln_icache_entry_t                   head_entry_o,
    input  logic                                deliver_i,
    input  logic                                squash_i,
    input  mln_icache_wait_e                    wait_i,
    input  logic              [     SLOT_W-1:0] wait_slot_i,
    input  logic                                wait_owner_i,
    input  logic                                mark_i,
    input  logic                                mark_hint_valid_i,
    input  logic              [      WAY_W-1:0] mark_hint_way_i,

    // Critical word forwarding
    input  mln_icache_slot_state_e [FILL_SLOTS-1:0]                 slot_state_i,
    input  logic                   [FILL_SLOTS-1:0]                 slot_half_i,
    input  logic                   [FILL_SLOTS-1:0][BEAT_CNT_W-1:0] slot_beat_count_i,
    input  logic                                                    beat_valid_i,
    input  logic                   [    SLOT_W-1:0]                 beat_slot_i,
    input  logic                                                    beat_error_i,
    input  logic                   [AXI_DATA_W-1:0]                 beat_data_i,
    output logic                                                    fwd_valid_o,
    output logic                                                    fwd_error_o,
    output logic                   [      XLEN-1:0]                 fwd_data_o,

    output mln_icache_wait_e                   wait_o,
    output logic             [TRACK_PTR_W-1:0] count_o,
    output logic             [TRACK_PTR_W-1:0] issued_o
);

  // ==========================================================================
  // Entries and pointers
  // ==========================================================================

  logic             [     ADDR_W-1:0]            entry_addr_q       [TRACK_DEPTH];
  logic             [TRACK_DEPTH-1:0]            entry_refetch_q;
  logic             [TRACK_DEPTH-1:0]            entry_hint_valid_q;
  logic             [TRACK_DEPTH-1:0][WAY_W-1:0] entry_hint_way_q;
  logic             [TRACK_PTR_W-1:0]            head_q;
  logic             [TRACK_PTR_W-1:0]            issue_q;
  logic             [TRACK_PTR_W-1:0]            tail_q;
  logic             [TRACK_PTR_W-1:0]            head_next;
  logic             [TRACK_PTR_W-1:0]            issue_next;
  logic             [TRACK_PTR_W-1:0]            tail_next;
  mln_icache_wait_e                              wait_q;
  mln_icache_wait_e                              wait_next;
  logic             [     SLOT_W-1:0]            wait_slot_q;
  logic                                          wait_owner_q;

  logic             [TRACK_IDX_W-1:0]            head_idx;
  logic             [TRACK_IDX_W-1:0]            tail_idx;
  logic             [TRACK_IDX_W-1:0]            issue_idx;

  assign head_idx      = head_q[TRACK_IDX_W-1:0];
  assign tail_idx      = tail_q[TRACK_IDX_W-1:0];
  assign issue_idx     = issue_q[TRACK_IDX_W-1:0];

  assign count_o       = tail_q - head_q;
  assign issued_o      = issue_q - head_q;
  assign accept_ok_o   = (issue_q == tail_q) && (count_o != TRACK_PTR_W'(TRACK_DEPTH));
  assign issue_valid_o = (wait_q == WAIT_NONE) && (issue_q != tail_q);
  assign issue_idx_o   = issue_idx;
  assign issue_addr_o  = entry_addr_q[issue_idx];
  assign tail_idx_o    = tail_idx;
  assign head_idx_o    = head_idx;
  assign wait_o        = wait_q;

  always_comb begin
    head_entry_o            = '0;
    head_entry_o.addr       = entry_addr_q[head_idx];
    head_entry_o.refetch    = entry_refetch_q[head_idx];
    head_entry_o.hint_valid = entry_hint_valid_q[head_idx];
    head_entry_o.hint_way   = entry_hint_way_q[head_idx];
  end

  // Entry writes
  always_ff @(posedge clk_i) begin
    if (push_i) entry_addr_q[tail_idx] <= push_addr_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_refetch_q    <= '0;
      entry_hint_valid_q <= '0;
      entry_hint_way_q   <= '0;
    end else begin
      if (push_i) begin
        entry_refetch_q[tail_idx]    <= 1'b0;
        entry_hint_valid_q[tail_idx] <= 1'b0;
      end
      if (mark_i) begin
        entry_refetch_q[head_idx]    <= 1'b1;
        entry_hint_valid_q[head_idx] <= mark_hint_valid_i;
        entry_hint_way_q[head_idx]   <= mark_hint_way_i;
      end
    end
  end

  // ==========================================================================
  // Forwarding and release
  // ==========================================================================

  // Only the fetch that started a fill is forwarded its word or its error. A
  // fetch that joined a fill waits for the line and is replayed.
  logic [BEAT_CNT_W-1:0] wait_beat;
  logic                  beat_mine;
  logic                  word_here;
  logic                  release_wait;

  assign wait_beat = slot_beat_count_i[wait_slot_q];
  assign beat_mine = beat_valid_i && (beat_slot_i == wait_slot_q) && wait_owner_q
                     && (slot_state_i[wait_slot_q] == SLOT_FILL);

  // Beat k holds words {k[0], 0} and {k[0], 1} of half line (critical half ^ k[1])
  assign word_here = beat_mine
      && (wait_beat[1] == (head_entry_o.addr[HALF_OFFSET] ^ slot_half_i[wait_slot_q]))
      && (wait_beat[0] == head_entry_o.addr[WORD_OFFSET+1]);

  assign fwd_error_o = beat_mine && beat_error_i;
  assign fwd_valid_o = !flush_i && (wait_q == WAIT_SLOT) && (fwd_error_o || word_here);
  assign fwd_data_o  = head_entry_o.addr[WORD_OFFSET] ? beat_data_i[AXI_DATA_W-1:XLEN]
                                                      : beat_data_i[XLEN-1:0];

  always_comb begin
    release_wait = 1'b0;
    case (wait_q)
      WAIT_NONE: release_wait = 1'b0;
      WAIT_SLOT: release_wait = (slot_state_i[wait_slot_q] inside {SLOT_IDLE, SLOT_LINGER});
      WAIT_FREE: begin
        for (int unsigned s = 0; s < FILL_SLOTS; s++) begin
          release_wait |= (slot_state_i[s] == SLOT_IDLE);
        end
      end
      default:   release_wait = 1'b0;
    endcase
  end

  // ==========================================================================
  // Pointer and wait update
  // ==========================================================================

  always_comb begin
    head_next  = head_q;
    tail_next  = tail_q;
    issue_next = issue_q;
    wait_next  = wait_q;

    if (deliver_i || fwd_valid_o) head_next = head_q + 1'b1;
    if (push_i) tail_next = tail_q + 1'b1;
    if (push_i || issue_i) issue_next = issue_q + 1'b1;

    // A forwarded fetch is answered while the issue pointer still points at it
    if (squash_i) begin
      issue_next = head_q;
      wait_next  = wait_i;
    end else if (fwd_valid_o) begin
      issue_next = head_q + 1'b1;
      wait_next  = WAIT_NONE;
    end else if (release_wait) begin
      wait_next = WAIT_NONE;
    end

    if (flush_i) begin
      head_next  = '0;
      tail_next  = '0;
      issue_next = '0;
      wait_next  = WAIT_NONE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      issue_q <= '0;
      wait_q  <= WAIT_NONE;
    end else begin
      head_q  <= head_next;
      tail_q  <= tail_next;
      issue_q <= issue_next;
      wait_q  <= wait_next;
    end
  end

  // Issue flag for the F1 address select, from copies of the pointers and
  // the wait state, so the wide mux does not load the flops that drive the
  // array schedule
  logic [TRACK_PTR_W-1:0] issue_copy_q;
  logic [TRACK_PTR_W-1:0] tail_copy_q;
  logic                   wait_none_copy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_copy_q     <= '0;
      tail_copy_q      <= '0;
      wait_none_copy_q <= 1'b1;
    end else begin
      issue_copy_q     <= issue_next;
      tail_copy_q      <= tail_next;
      wait_none_copy_q <= wait_next == WAIT_NONE;
    end
  end

  assign issue_pick_o = wait_none_copy_q && (issue_copy_q != tail_copy_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_slot_q  <= '0;
      wait_owner_q <= 1'b0;
    end else if (squash_i) begin
      wait_slot_q  <= wait_slot_i;
      wait_owner_q <= wait_owner_i;
    end
  end

endmodule

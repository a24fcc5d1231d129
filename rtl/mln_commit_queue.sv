// ============================================================================
// mln_commit_queue.sv : holds compared retire records until commit
// ============================================================================

module mln_commit_queue
  import mln_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Pair control
  input logic ctrl_cq_drop_i,
  input logic ctrl_cq_clear_i,

  // Compared records in, committed records out
  input  mln_retire_t cmp_cq_record_i,
  output mln_retire_t cq_commit_o,
  output logic        cq_empty_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  // One instruction has at most four records and the head drains one record
  // a cycle, so four entries never overflow.
  localparam int unsigned CQ_DEPTH = 4;
  localparam int unsigned CQ_IDX_W = $clog2(CQ_DEPTH);
  localparam int unsigned CQ_PTR_W = CQ_IDX_W + 1;

  // ==========================================================================
  // Pointers
  // ==========================================================================

  logic [CQ_PTR_W-1:0] head_q;
  logic [CQ_PTR_W-1:0] commit_q;
  logic [CQ_PTR_W-1:0] tail_q;
  logic [CQ_PTR_W-1:0] head_d;
  logic [CQ_PTR_W-1:0] commit_d;
  logic [CQ_PTR_W-1:0] tail_d;
  logic                release_q;
  logic                push;

  // The tail slot can take a record unless it holds one that stays, which
  // is only when the queue is full and the head does not leave
  logic [CQ_DEPTH-1:0] write_slot_q;
  logic [CQ_DEPTH-1:0] write_slot_d;
  logic                room;

  assign room = write_slot_q != '0;
  assign push = cmp_cq_record_i.valid && room && !ctrl_cq_drop_i;

  always_comb begin
    head_d   = head_q + CQ_PTR_W'(release_q);
    commit_d = commit_q;
    tail_d   = tail_q;

    // Records of an instruction cut off before its final record
    if (ctrl_cq_drop_i) begin
      tail_d = commit_q;
    end else if (push) begin
      tail_d = tail_q + 1'b1;
      if (cmp_cq_record_i.last) begin
        commit_d = tail_q + 1'b1;
      end
    end

    if (ctrl_cq_clear_i) begin
      head_d   = '0;
      commit_d = '0;
      tail_d   = '0;
    end
  end

  // The release flag and the write slot are worked out a cycle ahead, so the
  // commit port and the enables of the record flops start at flops
  always_comb begin
    write_slot_d = '0;
    if (((tail_d - head_d) != CQ_PTR_W'(CQ_DEPTH)) || (commit_d != head_d)) begin
      write_slot_d[tail_d[CQ_IDX_W-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q       <= '0;
      commit_q     <= '0;
      tail_q       <= '0;
      release_q    <= 1'b0;
      write_slot_q <= CQ_DEPTH'(1);
    end else begin
      head_q       <= head_d;
      commit_q     <= commit_d;
      tail_q       <= tail_d;
      release_q    <= commit_d != head_d;
      write_slot_q <= write_slot_d;
    end
  end

  // ==========================================================================
  // Records
  // ==========================================================================

  // The records hold data only and need no reset, because the pointers
  // qualify every read. A free tail slot is written in every cycle, with or
  // without a record, so the record valid stays off the enables.
  mln_retire_t [CQ_DEPTH-1:0] record_q;

  for (genvar slot = 0; slot < CQ_DEPTH; slot++) begin : g_record
    always_ff @(posedge clk_i) begin
      if (write_slot_q[slot]) begin
        record_q[slot] <= cmp_cq_record_i;
      end
    end
  end

  // ==========================================================================
  // Commit port
  // ==========================================================================

  always_comb begin
    cq_commit_o       = record_q[head_q[CQ_IDX_W-1:0]];
    cq_commit_o.valid = release_q;
  end

  assign cq_empty_o = tail_q == head_q;

endmodule

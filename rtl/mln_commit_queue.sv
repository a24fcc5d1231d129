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
  logic [CQ_PTR_W-1:0] count;
  logic                full;
  logic                release_head;
  logic                push;

  assign count        = tail_q - head_q;
  assign full         = count == CQ_PTR_W'(CQ_DEPTH);
  assign release_head = commit_q != head_q;
  assign push         = cmp_cq_record_i.valid && (!full || release_head) && !ctrl_cq_drop_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q   <= '0;
      commit_q <= '0;
      tail_q   <= '0;
    end else if (ctrl_cq_clear_i) begin
      head_q   <= '0;
      commit_q <= '0;
      tail_q   <= '0;
    end else begin
      if (release_head) begin
        head_q <= head_q + 1'b1;
      end

      // Records of an instruction cut off before its final record
      if (ctrl_cq_drop_i) begin
        tail_q <= commit_q;
      end else if (push) begin
        tail_q <= tail_q + 1'b1;
        if (cmp_cq_record_i.last) begin
          commit_q <= tail_q + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Records
  // ==========================================================================

  // The records hold data only and need no reset, because the pointers
  // qualify every read.
  mln_retire_t [CQ_DEPTH-1:0] record_q;

  always_ff @(posedge clk_i) begin
    if (push) begin
      record_q[tail_q[CQ_IDX_W-1:0]] <= cmp_cq_record_i;
    end
  end

  // ==========================================================================
  // Commit port
  // ==========================================================================

  always_comb begin
    cq_commit_o       = record_q[head_q[CQ_IDX_W-1:0]];
    cq_commit_o.valid = release_head;
  end

  assign cq_empty_o = tail_q == head_q;

endmodule

// ============================================================================
// mln_fcu_records.sv : record queue and event counters of one pair
// ============================================================================

module mln_fcu_records
  import mln_pkg::*;
#(
  parameter logic [PAIR_W-1:0] PAIR_ID = '0
) (
  input logic clk_i,
  input logic rst_ni,

  // Events of this pair, in source order
  input mln_event_t [EVT_SRC_N-1:0] pair_fcu_event_i,

  // Register commands, one-cycle pulses
  input logic regs_fcu_pop_i,
  input logic regs_fcu_clear_i,

  // Register view
  output mln_record_t                                             fcu_regs_head_o,
  output logic        [$clog2(RECORD_DEPTH+1)-1:0]                fcu_regs_count_o,
  output logic        [                       7:0]                fcu_regs_lost_o,
  output logic        [             EVT_TYPES-1:0][COUNTER_W-1:0] fcu_regs_counter_o,

  output logic fcu_irq_error_o
);

  // verilog_format: off
  localparam int unsigned COUNT_W     = $clog2(RECORD_DEPTH + 1);
  localparam int unsigned PTR_W       = $clog2(RECORD_DEPTH);
  localparam int unsigned LOST_W      = 8;
  localparam int unsigned EVT_COUNT_W = $clog2(EVT_SRC_N + 1);

  // Low bits of a count that take the added amount; the rest take its carry
  localparam int unsigned LOW_W       = EVT_COUNT_W;
  // verilog_format: on

  // ==========================================================================
  // Event qualification and ranking
  // ==========================================================================

  // Ranks are kept one-hot, so no adder sits in front of the wide payload
  // select. The last rank holds the number of events of the cycle.
  logic [EVT_SRC_N-1:0]              event_valid;
  logic [  EVT_SRC_N:0][EVT_SRC_N:0] rank_onehot;
  logic                              any_event;

  assign rank_onehot[0] = (EVT_SRC_N + 1)'(1);

  // An event of kind EVT_NONE is ignored, so counter 0 never moves
  for (genvar s = 0; s < EVT_SRC_N; s++) begin : g_rank
    assign event_valid[s]   = pair_fcu_event_i[s].valid && (pair_fcu_event_i[s].kind != EVT_NONE);
    assign rank_onehot[s+1] = event_valid[s] ? (rank_onehot[s] << 1) : rank_onehot[s];
  end

  // Raw valid, for the write enables only
  always_comb begin
    any_event = 1'b0;
    for (int unsigned s = 0; s < EVT_SRC_N; s++) begin
      any_event = any_event || pair_fcu_event_i[s].valid;
    end
  end

  // ==========================================================================
  // Record queue
  // ==========================================================================

  mln_record_t [RECORD_DEPTH-1:0] entry_q;
  logic        [       PTR_W-1:0] head_q;
  logic        [     COUNT_W-1:0] count_q;

  logic                           pop_en;
  logic        [     COUNT_W-1:0] space;
  logic        [RECORD_DEPTH-1:0] free_rank;
  logic        [       PTR_W-1:0] tail;
  logic        [   EVT_SRC_N-1:0] push;
  logic        [ EVT_COUNT_W-1:0] push_total;
  logic        [RECORD_DEPTH-1:0] entry_en;
  mln_record_t [RECORD_DEPTH-1:0] entry_d;
  logic        [       PTR_W-1:0] head_d;
  logic        [     COUNT_W-1:0] count_d;
  logic                           queue_en;

  // Pop before push, so a pop frees a place for this cycle's events
  assign pop_en = regs_fcu_pop_i && (count_q != '0);
  assign space  = COUNT_W'(RECORD_DEPTH) - count_q + COUNT_W'(pop_en);
  assign tail   = head_q + PTR_W'(count_q);

  // Ranks that find a free place
  always_comb begin
    for (int unsigned rank = 0; rank < RECORD_DEPTH; rank++) begin
      free_rank[rank] = COUNT_W'(rank) < space;
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < EVT_SRC_N; s++) begin
      push[s] = event_valid[s] && ((rank_onehot[s][RECORD_DEPTH-1:0] & free_rank) != '0);
    end
  end

  // As many events as there are free places. The pushes and the next count
  // are formed for every number of events and selected by the actual one.
  logic [EVT_SRC_N:0][EVT_COUNT_W-1:0] push_for_total;
  logic [EVT_SRC_N:0][    COUNT_W-1:0] count_for_total;

  always_comb begin
    push_total = '0;
    count_d    = '0;
    for (int unsigned total = 0; total <= EVT_SRC_N; total++) begin
      push_for_total[total]  = (total < 32'(space)) ? EVT_COUNT_W'(total) : space;
      count_for_total[total] = count_q - COUNT_W'(pop_en) + push_for_total[total];
      if (rank_onehot[EVT_SRC_N][total]) begin
        push_total = push_total | push_for_total[total];
        count_d    = count_d | count_for_total[total];
      end
    end
  end

  // Write ports. Entry i takes the event whose rank equals its distance from
  // the tail, which is decoded from flops. Every free place is written while
  // any event arrives, even one that no event falls on, so the enables do not
  // wait for the ranks. Free entries are never read.
  mln_record_t [   EVT_SRC_N-1:0]                   event_record;
  logic        [RECORD_DEPTH-1:0][RECORD_DEPTH-1:0] offset_onehot;
  logic        [RECORD_DEPTH-1:0][       PTR_W-1:0] entry_offset;

  always_comb begin
    for (int unsigned s = 0; s < EVT_SRC_N; s++) begin
      event_record[s].kind     = pair_fcu_event_i[s].kind;
      event_record[s].pair     = PAIR_ID;
      event_record[s].syndrome = pair_fcu_event_i[s].syndrome;
      event_record[s].way      = pair_fcu_event_i[s].way;
      event_record[s].set      = pair_fcu_event_i[s].set;
      event_record[s].addr     = pair_fcu_event_i[s].addr;
    end
  end

  always_comb begin
    entry_d = '0;
    for (int unsigned i = 0; i < RECORD_DEPTH; i++) begin
      entry_offset[i]                   = PTR_W'(i) - tail;
      offset_onehot[i]                  = '0;
      offset_onehot[i][entry_offset[i]] = 1'b1;
      entry_en[i]                       = any_event && free_rank[entry_offset[i]];
      for (int unsigned s = 0; s < EVT_SRC_N; s++) begin
        if (event_valid[s] && ((rank_onehot[s][RECORD_DEPTH-1:0] & offset_onehot[i]) != '0)) begin
          entry_d[i] = entry_d[i] | event_record[s];
        end
      end
    end
  end

  // Payload is not reset because every read is qualified by count_q
  for (genvar i = 0; i < RECORD_DEPTH; i++) begin : g_entry
    always_ff @(posedge clk_i) begin
      if (entry_en[i]) begin
        entry_q[i] <= entry_d[i];
      end
    end
  end

  assign head_d   = head_q + PTR_W'(pop_en);
  assign queue_en = pop_en || (push != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      count_q <= '0;
    end else if (queue_en) begin
      head_q  <= head_d;
      count_q <= count_d;
    end
  end

  // ==========================================================================
  // Lost record count
  // ==========================================================================

  // Every possible new count is formed from flops, and the number of events
  // only selects one of them, which keeps the ranking out of the adder.
  logic [EVT_SRC_N:0]             drop_onehot;
  logic [EVT_SRC_N:0][  LOST_W:0] lost_sum;
  logic [EVT_SRC_N:0][LOST_W-1:0] lost_plus;
  logic [ LOST_W-1:0]             lost_q;
  logic [ LOST_W-1:0]             lost_d;
  logic                           lost_en;

  // Events beyond the free places are lost
  always_comb begin
    drop_onehot = '0;
    for (int unsigned drops = 0; drops <= EVT_SRC_N; drops++) begin
      for (int unsigned total = 0; total <= EVT_SRC_N; total++) begin
        if (rank_onehot[EVT_SRC_N][total] &&
            ((drops == 0) ? (total <= 32'(space)) : (total == drops + 32'(space)))) begin
          drop_onehot[drops] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned drops = 0; drops <= EVT_SRC_N; drops++) begin
      lost_sum[drops]  = {1'b0, lost_q} + (LOST_W + 1)'(drops);
      lost_plus[drops] = lost_sum[drops][LOST_W] ? '1 : lost_sum[drops][LOST_W-1:0];
    end
  end

  // A clear and a drop in one cycle: the clear goes first
  always_comb begin
    lost_d = '0;
    for (int unsigned drops = 0; drops <= EVT_SRC_N; drops++) begin
      if (drop_onehot[drops]) begin
        lost_d = lost_d | (regs_fcu_clear_i ? LOST_W'(drops) : lost_plus[drops]);
      end
    end
  end

  assign lost_en = regs_fcu_clear_i || !drop_onehot[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q <= '0;
    end else if (lost_en) begin
      lost_q <= lost_d;
    end
  end

  // ==========================================================================
  // Event counters
  // ==========================================================================

  logic [EVT_TYPES-1:0][COUNTER_W-1:0] counter_value;

  assign counter_value[EVT_NONE] = '0;

  for (genvar t = 1; t < EVT_TYPES; t++) begin : g_counter
    logic [EVT_COUNT_W-1:0] hits;
    logic [  COUNTER_W-1:0] value_q;
    logic [        LOW_W:0] low_sum;
    logic [  COUNTER_W-1:0] sum;
    logic [  COUNTER_W-1:0] value_d;
    logic                   value_en;

    always_comb begin
      hits = '0;
      for (int unsigned s = 0; s < EVT_SRC_N; s++) begin
        hits = hits + EVT_COUNT_W'(pair_fcu_event_i[s].valid && (pair_fcu_event_i[s].kind == mln_event_e'(t)));
      end
    end

    // Split add, so the high increment depends on flops alone and the clear
    // selects the hits at the end instead of entering the adder
    assign low_sum = {1'b0, value_q[LOW_W-1:0]} + (LOW_W + 1)'(hits);

    always_comb begin
      if (!low_sum[LOW_W]) begin
        sum = {value_q[COUNTER_W-1:LOW_W], low_sum[LOW_W-1:0]};
      end else if (value_q[COUNTER_W-1:LOW_W] == '1) begin
        sum = '1;
      end else begin
        sum = {value_q[COUNTER_W-1:LOW_W] + 1'b1, low_sum[LOW_W-1:0]};
      end
    end

    assign value_d  = regs_fcu_clear_i ? COUNTER_W'(hits) : sum;
    assign value_en = regs_fcu_clear_i || (hits != '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        value_q <= '0;
      end else if (value_en) begin
        value_q <= value_d;
      end
    end

    assign counter_value[t] = value_q;
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  logic irq_error_q;

  // Registered from the next count, so the interrupt follows the queue
  // without lag
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_error_q <= 1'b0;
    end else begin
      irq_error_q <= (count_q != COUNT_W'(pop_en)) || (push_total != '0);
    end
  end

  assign fcu_regs_head_o    = (count_q != '0) ? entry_q[head_q] : '0;
  assign fcu_regs_count_o   = count_q;
  assign fcu_regs_lost_o    = lost_q;
  assign fcu_regs_counter_o = counter_value;
  assign fcu_irq_error_o    = irq_error_q;

endmodule

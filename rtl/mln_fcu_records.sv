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
  localparam int unsigned HIGH_W      = COUNTER_W - EVT_COUNT_W;
  // verilog_format: on

  // ==========================================================================
  // Event qualification and ranking
  // ==========================================================================

  // Ranks are kept one-hot. The last rank holds the number of events of the
  // cycle.
  logic [EVT_SRC_N-1:0]              event_valid;
  logic [  EVT_SRC_N:0][EVT_SRC_N:0] rank_onehot;

  assign rank_onehot[0] = (EVT_SRC_N + 1)'(1);

  // An event of kind EVT_NONE is ignored, so counter 0 never moves
  for (genvar s = 0; s < EVT_SRC_N; s++) begin : g_rank
    assign event_valid[s]   = pair_fcu_event_i[s].valid && (pair_fcu_event_i[s].kind != EVT_NONE);
    assign rank_onehot[s+1] = event_valid[s] ? (rank_onehot[s] << 1) : rank_onehot[s];
  end

  // ==========================================================================
  // Record queue
  // ==========================================================================

  mln_record_t [RECORD_DEPTH-1:0] entry_q;
  logic        [       PTR_W-1:0] head_q;
  logic        [     COUNT_W-1:0] count_q;
  logic        [RECORD_DEPTH-1:0] tail_q;
  logic        [RECORD_DEPTH-1:0] used_q;

  logic                           pop_en;
  logic        [     COUNT_W-1:0] space;
  logic        [RECORD_DEPTH-1:0] free_rank;
  logic        [ EVT_COUNT_W-1:0] push_total;
  logic        [RECORD_DEPTH-1:0] entry_en;
  mln_record_t [RECORD_DEPTH-1:0] entry_d;
  logic        [       PTR_W-1:0] head_d;
  logic        [     COUNT_W-1:0] count_d;
  logic        [RECORD_DEPTH-1:0] tail_d;
  logic        [RECORD_DEPTH-1:0] used_d;

  // Pop before push, so a pop frees a place for this cycle's events
  assign pop_en = regs_fcu_pop_i && (count_q != '0);
  assign space  = COUNT_W'(RECORD_DEPTH) - count_q + COUNT_W'(pop_en);

  // As many events as there are free places. The next count is formed for
  // every number of events and selected by the actual one.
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

  // The tail is kept one-hot and the used entries as a mask, beside the
  // count, so the free places and the offset of each entry from the tail
  // come from flops. Entry i lies k places past the tail when tail bit i - k
  // is set.
  logic [RECORD_DEPTH-1:0][RECORD_DEPTH-1:0] offset_onehot;
  logic [RECORD_DEPTH-1:0]                   popped;
  logic [RECORD_DEPTH-1:0]                   entry_free;
  logic [RECORD_DEPTH-1:0]                   pushed;
  logic [RECORD_DEPTH-1:0]                   tail_step;

  always_comb begin
    for (int unsigned i = 0; i < RECORD_DEPTH; i++) begin
      for (int unsigned k = 0; k < RECORD_DEPTH; k++) begin
        offset_onehot[i][k] = tail_q[(i+RECORD_DEPTH-k)%RECORD_DEPTH];
      end
    end
  end

  always_comb begin
    popped         = '0;
    popped[head_q] = pop_en;
    entry_free     = ~used_q | popped;
  end

  // Ranks that find a free place
  always_comb begin
    free_rank = '0;
    for (int unsigned k = 0; k < RECORD_DEPTH; k++) begin
      for (int unsigned i = 0; i < RECORD_DEPTH; i++) begin
        free_rank[k] = free_rank[k] || (offset_onehot[i][k] && entry_free[i]);
      end
    end
  end

  // Offsets that take an event, and the offset of the new tail. Four pushes
  // bring the tail back to offset 0.
  always_comb begin
    for (int unsigned k = 0; k < RECORD_DEPTH; k++) begin
      pushed[k] = free_rank[k] && ((rank_onehot[EVT_SRC_N] >> (k + 1)) != '0);
    end
    tail_step[0] = !pushed[0] || pushed[RECORD_DEPTH-1];
    for (int unsigned k = 1; k < RECORD_DEPTH; k++) begin
      tail_step[k] = pushed[k-1] && !pushed[k];
    end
  end

  // The popped entry is freed first, so a push can fill it again
  always_comb begin
    for (int unsigned i = 0; i < RECORD_DEPTH; i++) begin
      tail_d[i] = (offset_onehot[i] & tail_step) != '0;
      used_d[i] = (used_q[i] && !popped[i]) || ((offset_onehot[i] & pushed) != '0);
    end
  end

  // Landing stage. The fields of every source are registered with no select
  // in front, and the entries are written from the stage in the next cycle.
  // Only the map of which entry takes which source is decoded in the cycle
  // of the events, to keep the late event valids off the wide payload.
  mln_record_t [   EVT_SRC_N-1:0]                event_record;
  mln_record_t [   EVT_SRC_N-1:0]                landing_q;
  logic        [RECORD_DEPTH-1:0][EVT_SRC_N-1:0] landing_map;
  logic        [RECORD_DEPTH-1:0][EVT_SRC_N-1:0] landing_map_q;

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

  // Entry i takes the event whose rank equals its offset from the tail
  always_comb begin
    for (int unsigned i = 0; i < RECORD_DEPTH; i++) begin
      for (int unsigned s = 0; s < EVT_SRC_N; s++) begin
        landing_map[i][s] = entry_free[i] && event_valid[s]
                            && ((rank_onehot[s][RECORD_DEPTH-1:0] & offset_onehot[i]) != '0);
      end
    end
  end

  // The stage is not reset, because it is read only through the map
  always_ff @(posedge clk_i) begin
    landing_q <= event_record;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      landing_map_q <= '0;
    end else begin
      landing_map_q <= landing_map;
    end
  end

  always_comb begin
    entry_d = '0;
    for (int unsigned i = 0; i < RECORD_DEPTH; i++) begin
      entry_en[i] = landing_map_q[i] != '0;
      for (int unsigned s = 0; s < EVT_SRC_N; s++) begin
        if (landing_map_q[i][s]) begin
          entry_d[i] = entry_d[i] | landing_q[s];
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

  // A record written in the last cycle is still in the stage
  logic        [EVT_SRC_N-1:0] head_map;
  mln_record_t                 head_record;

  always_comb begin
    head_map    = landing_map_q[head_q];
    head_record = '0;
    for (int unsigned s = 0; s < EVT_SRC_N; s++) begin
      if (head_map[s]) begin
        head_record = head_record | landing_q[s];
      end
    end
    if (head_map == '0) begin
      head_record = entry_q[head_q];
    end
  end

  assign head_d = head_q + PTR_W'(pop_en);

  // No enable, because every next value equals the present one in a cycle
  // without pop or push
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      count_q <= '0;
      tail_q  <= RECORD_DEPTH'(1);
      used_q  <= '0;
    end else begin
      head_q  <= head_d;
      count_q <= count_d;
      tail_q  <= tail_d;
      used_q  <= used_d;
    end
  end

  // ==========================================================================
  // Lost record count
  // ==========================================================================

  // The events beyond the free places are registered and added to the count
  // in the next cycle, while the register view shows the sum. A drop is
  // still visible in the cycle after its event, and the adder starts at flops.
  logic [EVT_COUNT_W-1:0] drops;
  logic [EVT_COUNT_W-1:0] drops_q;
  logic [     LOST_W-1:0] lost_q;
  logic [       LOST_W:0] lost_sum;
  logic [     LOST_W-1:0] lost;
  logic                   lost_en;

  always_comb begin
    drops = '0;
    for (int unsigned total = 0; total <= EVT_SRC_N; total++) begin
      if (rank_onehot[EVT_SRC_N][total] && (total > 32'(space))) begin
        drops = drops | EVT_COUNT_W'(total - 32'(space));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drops_q <= '0;
    end else begin
      drops_q <= drops;
    end
  end

  assign lost_sum = {1'b0, lost_q} + (LOST_W + 1)'(drops_q);
  assign lost     = lost_sum[LOST_W] ? '1 : lost_sum[LOST_W-1:0];

  // A clear restarts from the drops of its cycle
  assign lost_en  = regs_fcu_clear_i || (drops_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q <= '0;
    end else if (lost_en) begin
      lost_q <= regs_fcu_clear_i ? '0 : lost;
    end
  end

  // ==========================================================================
  // Event counters
  // ==========================================================================

  logic [EVT_TYPES-1:0][COUNTER_W-1:0] counter_value;

  assign counter_value[EVT_NONE] = '0;

  // Each counter is kept as low bits, their carry and high bits. The hits of
  // a cycle go into the low bits at once and the carry reaches the high bits
  // one cycle later, so the late hits meet a 3-bit adder only. The register
  // view adds the carry still held, and a hit is visible in the cycle after
  // it. A full counter holds, and its own flop marks it.
  for (genvar t = 1; t < EVT_TYPES; t++) begin : g_counter
    logic [EVT_COUNT_W-1:0] hits;
    logic [EVT_COUNT_W-1:0] low_q;
    logic                   carry_q;
    logic [     HIGH_W-1:0] high_q;
    logic                   full_q;
    logic [  EVT_COUNT_W:0] low_sum;
    logic                   high_ends_full;
    logic                   low_en;
    logic                   high_en;

    always_comb begin
      hits = '0;
      for (int unsigned s = 0; s < EVT_SRC_N; s++) begin
        hits = hits + EVT_COUNT_W'(pair_fcu_event_i[s].valid && (pair_fcu_event_i[s].kind == mln_event_e'(t)));
      end
    end

    assign low_sum = {1'b0, low_q} + {1'b0, hits};

    // High bits that are all ones once the carry held is added
    assign high_ends_full = carry_q ? (high_q == {{(HIGH_W - 1) {1'b1}}, 1'b0}) : (high_q == '1);

    // A clear restarts from the hits of its cycle
    assign low_en = regs_fcu_clear_i || !full_q;
    assign high_en = regs_fcu_clear_i || (carry_q && (high_q != '1));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        low_q   <= '0;
        carry_q <= 1'b0;
        full_q  <= 1'b0;
      end else if (low_en) begin
        low_q   <= regs_fcu_clear_i ? hits : low_sum[EVT_COUNT_W-1:0];
        carry_q <= !regs_fcu_clear_i && low_sum[EVT_COUNT_W];
        full_q  <= !regs_fcu_clear_i && low_sum[EVT_COUNT_W] && high_ends_full;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        high_q <= '0;
      end else if (high_en) begin
        high_q <= regs_fcu_clear_i ? '0 : high_q + 1'b1;
      end
    end

    assign counter_value[t] = full_q ? '1 : {high_q + HIGH_W'(carry_q), low_q};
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

  assign fcu_regs_head_o    = (count_q != '0) ? head_record : '0;
  assign fcu_regs_count_o   = count_q;
  assign fcu_regs_lost_o    = lost;
  assign fcu_regs_counter_o = counter_value;
  assign fcu_irq_error_o    = irq_error_q;

endmodule

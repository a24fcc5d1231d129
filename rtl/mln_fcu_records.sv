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
  // verilog_format: on

  // ==========================================================================
  // Event qualification and ranking
  // ==========================================================================

  logic [  EVT_SRC_N-1:0]                  event_valid;
  logic [  EVT_SRC_N-1:0][EVT_COUNT_W-1:0] event_rank;
  logic [EVT_COUNT_W-1:0]                  event_total;

  // An event of kind EVT_NONE is ignored, so counter 0 never moves
  always_comb begin
    event_total = '0;
    for (int unsigned s = 0; s < EVT_SRC_N; s++) begin
      event_valid[s] = pair_fcu_event_i[s].valid && (pair_fcu_event_i[s].kind != EVT_NONE);
      event_rank[s]  = event_total;
      event_total    = event_total + EVT_COUNT_W'(event_valid[s]);
    end
  end

  // ==========================================================================
  // Record queue
  // ==========================================================================

  mln_record_t [RECORD_DEPTH-1:0] entry_q;
  logic        [       PTR_W-1:0] head_q;
  logic        [     COUNT_W-1:0] count_q;

  logic                                      pop_en;
  logic        [     COUNT_W-1:0]            space;
  logic        [       PTR_W-1:0]            tail;
  logic        [   EVT_SRC_N-1:0]            push;
  logic        [   EVT_SRC_N-1:0][PTR_W-1:0] push_slot;
  logic        [ EVT_COUNT_W-1:0]            push_total;
  logic        [ EVT_COUNT_W-1:0]            drop_total;
  logic        [RECORD_DEPTH-1:0]            entry_en;
  mln_record_t [RECORD_DEPTH-1:0]            entry_d;
  logic        [       PTR_W-1:0]            head_d;
  logic        [     COUNT_W-1:0]            count_d;
  logic                                      queue_en;

  // Pop before push, so a pop frees a place for this cycle's events
  assign pop_en = regs_fcu_pop_i && (count_q != '0);
  assign space  = COUNT_W'(RECORD_DEPTH) - count_q + COUNT_W'(pop_en);
  assign tail   = head_q + PTR_W'(count_q);

  always_comb begin
    push_total = '0;
    for (int unsigned s = 0; s < EVT_SRC_N; s++) begin
      push[s]      = event_valid[s] && (event_rank[s] < space);
      push_slot[s] = tail + PTR_W'(event_rank[s]);
      push_total   = push_total + EVT_COUNT_W'(push[s]);
    end
  end

  assign drop_total = event_total - push_total;

  // Write ports
  always_comb begin
    entry_en = '0;
    entry_d  = '0;
    for (int unsigned i = 0; i < RECORD_DEPTH; i++) begin
      for (int unsigned s = 0; s < EVT_SRC_N; s++) begin
        if (push[s] && (push_slot[s] == PTR_W'(i))) begin
          entry_en[i]         = 1'b1;
          entry_d[i].kind     = pair_fcu_event_i[s].kind;
          entry_d[i].pair     = PAIR_ID;
          entry_d[i].syndrome = pair_fcu_event_i[s].syndrome;
          entry_d[i].way      = pair_fcu_event_i[s].way;
          entry_d[i].set      = pair_fcu_event_i[s].set;
          entry_d[i].addr     = pair_fcu_event_i[s].addr;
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
  assign count_d  = count_q - COUNT_W'(pop_en) + push_total;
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

  logic [LOST_W-1:0] lost_q;
  logic [LOST_W-1:0] lost_base;
  logic [  LOST_W:0] lost_sum;
  logic [LOST_W-1:0] lost_d;
  logic              lost_en;

  // A clear and a drop in one cycle: the clear goes first
  assign lost_base = regs_fcu_clear_i ? '0 : lost_q;
  assign lost_sum  = {1'b0, lost_base} + (LOST_W + 1)'(drop_total);
  assign lost_d    = lost_sum[LOST_W] ? '1 : lost_sum[LOST_W-1:0];
  assign lost_en   = regs_fcu_clear_i || (drop_total != '0);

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
    logic [  COUNTER_W-1:0] base;
    logic [    COUNTER_W:0] sum;
    logic [  COUNTER_W-1:0] value_d;
    logic                   value_en;

    always_comb begin
      hits = '0;
      for (int unsigned s = 0; s < EVT_SRC_N; s++) begin
        hits = hits + EVT_COUNT_W'(event_valid[s] && (pair_fcu_event_i[s].kind == mln_event_e'(t)));
      end
    end

    assign base     = regs_fcu_clear_i ? '0 : value_q;
    assign sum      = {1'b0, base} + (COUNTER_W + 1)'(hits);
    assign value_d  = sum[COUNTER_W] ? '1 : sum[COUNTER_W-1:0];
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

  // Registered from count_d, so the interrupt follows the queue without lag
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_error_q <= 1'b0;
    end else begin
      irq_error_q <= (count_d != '0);
    end
  end

  assign fcu_regs_head_o    = (count_q != '0) ? entry_q[head_q] : '0;
  assign fcu_regs_count_o   = count_q;
  assign fcu_regs_lost_o    = lost_q;
  assign fcu_regs_counter_o = counter_value;
  assign fcu_irq_error_o    = irq_error_q;

endmodule

// ============================================================================
// mln_fcu_records_checker.sv : record queue and counter assertions
// ============================================================================

module mln_fcu_records_checker
  import mln_pkg::*;
(
  input logic                                                    clk_i,
  input logic                                                    rst_ni,
  input logic        [$clog2(RECORD_DEPTH+1)-1:0]                count_q,
  input logic        [  $clog2(RECORD_DEPTH)-1:0]                head_q,
  input logic        [          RECORD_DEPTH-1:0]                tail_q,
  input logic        [          RECORD_DEPTH-1:0]                used_q,
  input logic        [          RECORD_DEPTH-1:0][EVT_SRC_N-1:0] landing_map_q,
  input logic                                                    pop_en,
  input logic        [          RECORD_DEPTH-1:0]                pushed,
  input logic        [   $clog2(EVT_SRC_N+1)-1:0]                push_total,
  input logic        [$clog2(RECORD_DEPTH+1)-1:0]                space,
  input logic                                                    regs_fcu_clear_i,
  input logic        [                       7:0]                lost,
  input logic        [             EVT_TYPES-1:0][COUNTER_W-1:0] counter_value,
  input mln_record_t                                             fcu_regs_head_o,
  input logic                                                    fcu_irq_error_o
);

  // Properties are laid out by hand
  // verilog_format: off

  localparam int unsigned COUNT_W = $clog2(RECORD_DEPTH + 1);

  logic [COUNT_W-1:0] count_next;

  assign count_next = count_q - COUNT_W'(pop_en) + COUNT_W'(push_total);

  // ==========================================================================
  // Queue
  // ==========================================================================

  a_count_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_q <= COUNT_W'(RECORD_DEPTH));

  a_no_push_when_full : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (count_q == COUNT_W'(RECORD_DEPTH)) && !pop_en |-> (pushed == '0));

  a_push_within_space : assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_total <= space);

  // The offsets that take an event agree with the number of pushes and
  // start at offset 0
  a_pushed_matches_total : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ($countones(pushed) == int'(push_total))
    && ((pushed & (pushed + RECORD_DEPTH'(1))) == '0));

  a_count_step : assert property (@(posedge clk_i) disable iff (!rst_ni)
    1'b1 |=> count_q == $past(count_next));

  // The one-hot tail and the used mask follow the head and the count
  logic [RECORD_DEPTH-1:0] tail_expected;
  logic [RECORD_DEPTH-1:0] used_expected;

  always_comb begin
    tail_expected = '0;
    used_expected = '0;
    tail_expected[(int'(head_q) + int'(count_q)) % RECORD_DEPTH] = 1'b1;
    for (int unsigned k = 0; k < RECORD_DEPTH; k++) begin
      if (k < count_q) used_expected[(int'(head_q) + k) % RECORD_DEPTH] = 1'b1;
    end
  end

  a_tail_matches : assert property (@(posedge clk_i) disable iff (!rst_ni)
    tail_q == tail_expected);

  a_used_matches : assert property (@(posedge clk_i) disable iff (!rst_ni)
    used_q == used_expected);

  // An entry still in the landing stage takes one source and is used
  for (genvar i = 0; i < RECORD_DEPTH; i++) begin : g_landing
    a_landing_one_source : assert property (@(posedge clk_i) disable iff (!rst_ni)
      $onehot0(landing_map_q[i]));

    a_landing_entry_used : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (landing_map_q[i] != '0) |-> used_q[i]);
  end

  a_head_zero_when_empty : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (count_q == '0) |-> (fcu_regs_head_o == '0));

  a_irq_error_level : assert property (@(posedge clk_i) disable iff (!rst_ni)
    fcu_irq_error_o == (count_q != '0));

  // ==========================================================================
  // Counters
  // ==========================================================================

  a_lost_no_wrap : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !regs_fcu_clear_i |=> lost >= $past(lost));

  a_none_counter_zero : assert property (@(posedge clk_i) disable iff (!rst_ni)
    counter_value[EVT_NONE] == '0);

  for (genvar t = 1; t < EVT_TYPES; t++) begin : g_counter
    a_counter_no_wrap : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !regs_fcu_clear_i |=> counter_value[t] >= $past(counter_value[t]));
  end

  // verilog_format: on

endmodule

// ============================================================================
// mln_fcu_records_checker.sv : record queue and counter assertions
// ============================================================================

module mln_fcu_records_checker
  import mln_pkg::*;
(
  input logic                                                    clk_i,
  input logic                                                    rst_ni,
  input logic        [$clog2(RECORD_DEPTH+1)-1:0]                count_q,
  input logic                                                    pop_en,
  input logic        [             EVT_SRC_N-1:0]                push,
  input logic        [   $clog2(EVT_SRC_N+1)-1:0]                push_total,
  input logic        [$clog2(RECORD_DEPTH+1)-1:0]                space,
  input logic                                                    regs_fcu_clear_i,
  input logic        [                       7:0]                lost_q,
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
    (count_q == COUNT_W'(RECORD_DEPTH)) && !pop_en |-> (push == '0));

  a_push_within_space : assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_total <= space);

  a_count_step : assert property (@(posedge clk_i) disable iff (!rst_ni)
    1'b1 |=> count_q == $past(count_next));

  a_head_zero_when_empty : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (count_q == '0) |-> (fcu_regs_head_o == '0));

  a_irq_error_level : assert property (@(posedge clk_i) disable iff (!rst_ni)
    fcu_irq_error_o == (count_q != '0));

  // ==========================================================================
  // Counters
  // ==========================================================================

  a_lost_no_wrap : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !regs_fcu_clear_i |=> lost_q >= $past(lost_q));

  a_none_counter_zero : assert property (@(posedge clk_i) disable iff (!rst_ni)
    counter_value[EVT_NONE] == '0);

  for (genvar t = 1; t < EVT_TYPES; t++) begin : g_counter
    a_counter_no_wrap : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !regs_fcu_clear_i |=> counter_value[t] >= $past(counter_value[t]));
  end

  // verilog_format: on

endmodule

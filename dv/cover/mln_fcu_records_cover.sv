// ============================================================================
// mln_fcu_records_cover.sv : record queue and counter cover points
// ============================================================================

// The cover module reads only the fields that each point needs
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module mln_fcu_records_cover
  import mln_pkg::*;
(
    input logic                                                   clk_i,
    input logic                                                   rst_ni,
    input mln_event_t [             EVT_SRC_N-1:0]                pair_fcu_event_i,
    input logic                                                   regs_fcu_pop_i,
    input logic                                                   regs_fcu_clear_i,
    input logic       [$clog2(RECORD_DEPTH+1)-1:0]                fcu_regs_count_o,
    input logic       [                       7:0]                fcu_regs_lost_o,
    input logic       [             EVT_TYPES-1:0][COUNTER_W-1:0] fcu_regs_counter_o
);

  localparam int unsigned COUNT_W = $clog2(RECORD_DEPTH + 1);

  logic [COUNT_W-1:0] pushes;
  logic               full;
  logic               saturated_hit;

  // Events that make a record, and events that meet a saturated counter
  always_comb begin
    pushes        = '0;
    saturated_hit = 1'b0;
    for (int unsigned s = 0; s < EVT_SRC_N; s++) begin
      if (pair_fcu_event_i[s].valid && (pair_fcu_event_i[s].kind != EVT_NONE)) begin
        pushes += COUNT_W'(1);
        if (fcu_regs_counter_o[pair_fcu_event_i[s].kind] == '1) saturated_hit = 1'b1;
      end
    end
  end

  assign full = fcu_regs_count_o == COUNT_W'(RECORD_DEPTH);

  // ==========================================================================
  // C13 record queue and counters
  // ==========================================================================

  // verilog_format: off
  c13_queue_full_record_lost :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    full && (pushes != '0) && !regs_fcu_pop_i && !regs_fcu_clear_i ##1
    fcu_regs_lost_o != $past(fcu_regs_lost_o));

  c13_five_events_one_cycle :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pushes == COUNT_W'(EVT_SRC_N));

  c13_pop_and_push :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    regs_fcu_pop_i && (fcu_regs_count_o != '0) && (pushes != '0));

  c13_pop_and_push_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) regs_fcu_pop_i && full && (pushes != '0));

  c13_counter_saturated :
  cover property (@(posedge clk_i) disable iff (!rst_ni) saturated_hit && !regs_fcu_clear_i);
  // verilog_format: on

endmodule

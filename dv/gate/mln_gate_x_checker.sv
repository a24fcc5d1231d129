// ============================================================================
// mln_gate_x_checker.sv : known control outputs after reset
// ============================================================================

module mln_gate_x_checker
  import mln_pkg::*;
(
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input mln_core_in_t  [NUM_PAIRS-1:0][NUM_ROLES-1:0] dcls_core_o,
    input mln_retire_t   [NUM_PAIRS-1:0]                dcls_trace_o,
    input mln_axi_ax_t                                 axi_aw_o,
    input mln_axi_w_t                                  axi_w_o,
    input logic                                        axi_b_ready_o,
    input mln_axi_ax_t                                 axi_ar_o,
    input logic                                        axi_r_ready_o,
    input logic                                        apb_pready_o,
    input logic                                        apb_pslverr_o,
    input logic          [NUM_PAIRS-1:0]                irq_error_o,
    input logic          [NUM_PAIRS-1:0]                irq_fatal_o
);

  // A test that never leaves reset checks nothing, so it fails at the end
  localparam int unsigned MIN_CHECKED_CYCLES = 100;

  logic        out_of_reset = 1'b0;
  int unsigned checked_cycles = 0;
  int unsigned x_reports = 0;

  // Control outputs, by name
  function automatic string unknown_outputs();
    string names;
    names = "";
    for (int p = 0; p < int'(NUM_PAIRS); p++) begin
      for (int r = 0; r < int'(NUM_ROLES); r++) begin
        if ($isunknown(dcls_core_o[p][r].rst_n)) names = {names, $sformatf(" core[%0d][%0d].rst_n", p, r)};
        if ($isunknown(dcls_core_o[p][r].fetch_ready)) begin
          names = {names, $sformatf(" core[%0d][%0d].fetch_ready", p, r)};
        end
        if ($isunknown(dcls_core_o[p][r].fetch_rsp.valid)) begin
          names = {names, $sformatf(" core[%0d][%0d].fetch_rsp.valid", p, r)};
        end
        if ($isunknown(dcls_core_o[p][r].data_ready)) begin
          names = {names, $sformatf(" core[%0d][%0d].data_ready", p, r)};
        end
        if ($isunknown(dcls_core_o[p][r].load_rsp.valid)) begin
          names = {names, $sformatf(" core[%0d][%0d].load_rsp.valid", p, r)};
        end
        if ($isunknown(dcls_core_o[p][r].restore.valid)) begin
          names = {names, $sformatf(" core[%0d][%0d].restore.valid", p, r)};
        end
        if ($isunknown(dcls_core_o[p][r].irq_defer)) begin
          names = {names, $sformatf(" core[%0d][%0d].irq_defer", p, r)};
        end
      end
      if ($isunknown(dcls_trace_o[p].valid)) names = {names, $sformatf(" trace[%0d].valid", p)};
      if ($isunknown(irq_error_o[p])) names = {names, $sformatf(" irq_error[%0d]", p)};
      if ($isunknown(irq_fatal_o[p])) names = {names, $sformatf(" irq_fatal[%0d]", p)};
    end
    if ($isunknown(axi_aw_o.valid)) names = {names, " aw.valid"};
    if ($isunknown(axi_w_o.valid)) names = {names, " w.valid"};
    if ($isunknown(axi_b_ready_o)) names = {names, " b_ready"};
    if ($isunknown(axi_ar_o.valid)) names = {names, " ar.valid"};
    if ($isunknown(axi_r_ready_o)) names = {names, " r_ready"};
    if ($isunknown(apb_pready_o)) names = {names, " pready"};
    if ($isunknown(apb_pslverr_o)) names = {names, " pslverr"};
    return names;
  endfunction

  // Reset ends at the first rising edge with rst_ni high
  always @(posedge clk_i) begin
    if (rst_ni !== 1'b1) begin
      out_of_reset <= 1'b0;
    end else begin
      out_of_reset <= 1'b1;
    end
  end

  // Checked on the falling edge, half a cycle after the outputs change
  always @(negedge clk_i) begin
    if (out_of_reset && rst_ni === 1'b1) begin
      string names;
      checked_cycles++;
      names = unknown_outputs();
      if (names != "") begin
        x_reports++;
        if (x_reports <= 10) $error("unknown control output after reset:%s", names);
      end
    end
  end

  final begin
    $display("x check: %0d cycles checked, %0d with an unknown control output", checked_cycles,
             x_reports);
    if (checked_cycles < MIN_CHECKED_CYCLES) begin
      $error("x check: only %0d cycles out of reset", checked_cycles);
    end
  end

endmodule

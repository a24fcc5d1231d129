// ============================================================================
// mln_apb_regs_checker.sv : APB4 protocol and register assertions
// ============================================================================

module mln_apb_regs_checker
  import mln_pkg::*;
(
  input logic                                                clk_i,
  input logic                                                rst_ni,
  input logic                                                apb_psel_i,
  input logic                                                apb_penable_i,
  input logic                                                apb_pwrite_i,
  input logic             [  APB_ADDR_W-1:0]                 apb_paddr_i,
  input logic             [  APB_DATA_W-1:0]                 apb_pwdata_i,
  input logic             [APB_DATA_W/8-1:0]                 apb_pstrb_i,
  input logic             [             2:0]                 apb_pprot_i,
  input logic             [  APB_DATA_W-1:0]                 apb_prdata_o,
  input logic                                                apb_pready_o,
  input logic                                                apb_pslverr_o,
  input mln_cfg_t                                            regs_cfg_o,
  input mln_pair_ctrl_t   [   NUM_PAIRS-1:0]                 regs_pair_ctrl_o,
  input mln_pair_status_t [   NUM_PAIRS-1:0]                 pair_regs_status_i,
  input logic             [   NUM_PAIRS-1:0]                 clear_q,
  input logic             [   NUM_PAIRS-1:0][APB_DATA_W-1:0] recovery_q
);

  // Properties are laid out by hand
  // verilog_format: off

  logic access;

  assign access = apb_psel_i && apb_penable_i && apb_pready_o;

  // ==========================================================================
  // Requester protocol
  // ==========================================================================

  a_penable_with_psel : assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_penable_i |-> apb_psel_i);

  a_setup_then_access : assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_psel_i && !apb_penable_i |=> apb_psel_i && apb_penable_i);

  a_access_after_setup : assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_psel_i && apb_penable_i |-> $past(apb_psel_i && (!apb_penable_i || !apb_pready_o)));

  a_access_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_psel_i && apb_penable_i |-> $stable(apb_paddr_i) && $stable(apb_pwrite_i)
                                    && $stable(apb_pstrb_i) && $stable(apb_pprot_i));

  a_write_data_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_psel_i && apb_penable_i && apb_pwrite_i |-> $stable(apb_pwdata_i));

  a_access_ends : assert property (@(posedge clk_i) disable iff (!rst_ni)
    access |=> !apb_penable_i);

  // ==========================================================================
  // Completer responses
  // ==========================================================================

  // Checked without disable, since it must hold through reset
  a_pready_low_in_reset : assert property (@(posedge clk_i)
    !rst_ni |-> !apb_pready_o);

  a_zero_wait_states : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $past(rst_ni) && apb_psel_i && apb_penable_i |-> apb_pready_o);

  a_pslverr_in_access : assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_pslverr_o |-> access);

  a_prdata_zero_idle : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(access && !apb_pwrite_i) |-> (apb_prdata_o == '0));

  a_error_writes_nothing : assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_pslverr_o |=> $stable(regs_cfg_o));

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_pair
    a_reset_req_pulse : assert property (@(posedge clk_i) disable iff (!rst_ni)
      regs_pair_ctrl_o[p].reset_req |=> !regs_pair_ctrl_o[p].reset_req);

    a_reset_req_after_write : assert property (@(posedge clk_i) disable iff (!rst_ni)
      regs_pair_ctrl_o[p].reset_req |-> $past(access && apb_pwrite_i && !apb_pslverr_o));
  end

  // ==========================================================================
  // Recovery counters
  // ==========================================================================

  // The expected counts sit outside the generate loop, because Verilator 5.052
  // reports false failures when $past reads a variable declared inside it.
  logic [NUM_PAIRS-1:0][APB_DATA_W-1:0] recovery_expected;

  // Clear first, then one saturating step per field
  always_comb begin
    for (int unsigned p = 0; p < NUM_PAIRS; p++) begin
      recovery_expected[p] = clear_q[p] ? '0 : recovery_q[p];
      if (pair_regs_status_i[p].rollback_started && (recovery_expected[p][7:0] != '1)) begin
        recovery_expected[p][7:0] = recovery_expected[p][7:0] + 8'd1;
      end
      if (pair_regs_status_i[p].restore_done && (recovery_expected[p][15:8] != '1)) begin
        recovery_expected[p][15:8] = recovery_expected[p][15:8] + 8'd1;
      end
      if (pair_regs_status_i[p].sweep_done && (recovery_expected[p][31:16] != '1)) begin
        recovery_expected[p][31:16] = recovery_expected[p][31:16] + 16'd1;
      end
    end
  end

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_recovery
    a_recovery_step : assert property (@(posedge clk_i) disable iff (!rst_ni)
      1'b1 |=> recovery_q[p] == $past(recovery_expected[p]));

    a_recovery_clear_first : assert property (@(posedge clk_i) disable iff (!rst_ni)
      clear_q[p] |=> recovery_q[p] == {15'd0, $past(pair_regs_status_i[p].sweep_done),
                                       7'd0, $past(pair_regs_status_i[p].restore_done),
                                       7'd0, $past(pair_regs_status_i[p].rollback_started)});
  end

  // verilog_format: on

endmodule

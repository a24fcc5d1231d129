// ============================================================================
// mln_dcls_top_netlist.sv : top wrapper around the synthesized netlist
// ============================================================================

// The netlist module is renamed mln_dcls_top_gates when it is copied into the
// build, so this wrapper takes the RTL top's name and parameters and the
// testbench of dv/top instantiates it unchanged.

module mln_dcls_top
  import mln_pkg::*;
#(
  parameter bit ROLLBACK_EN = 1'b1,
  parameter bit SCRUBBER_EN = 1'b1
) (
  input  logic                                        clk_i,
  input  logic                                        rst_ni,
  input  logic          [NUM_PAIRS-1:0][XLEN-1:0]      boot_addr_i,
  input  mln_core_out_t [NUM_PAIRS-1:0][NUM_ROLES-1:0] core_dcls_i,
  output mln_core_in_t  [NUM_PAIRS-1:0][NUM_ROLES-1:0] dcls_core_o,
  output mln_retire_t   [NUM_PAIRS-1:0]                dcls_trace_o,
  output mln_axi_ax_t                                 axi_aw_o,
  input  logic                                        axi_aw_ready_i,
  output mln_axi_w_t                                  axi_w_o,
  input  logic                                        axi_w_ready_i,
  input  mln_axi_b_t                                  axi_b_i,
  output logic                                        axi_b_ready_o,
  output mln_axi_ax_t                                 axi_ar_o,
  input  logic                                        axi_ar_ready_i,
  input  mln_axi_r_t                                  axi_r_i,
  output logic                                        axi_r_ready_o,
  input  logic                                        apb_psel_i,
  input  logic                                        apb_penable_i,
  input  logic                                        apb_pwrite_i,
  input  logic [APB_ADDR_W-1:0]                       apb_paddr_i,
  input  logic [APB_DATA_W-1:0]                       apb_pwdata_i,
  input  logic [APB_DATA_W/8-1:0]                     apb_pstrb_i,
  input  logic [2:0]                                  apb_pprot_i,
  output logic [APB_DATA_W-1:0]                       apb_prdata_o,
  output logic                                        apb_pready_o,
  output logic                                        apb_pslverr_o,
  output logic [NUM_PAIRS-1:0]                        irq_error_o,
  output logic [NUM_PAIRS-1:0]                        irq_fatal_o
);

  // Netlist of the full build only
  initial begin
    if (!ROLLBACK_EN || !SCRUBBER_EN) begin
      $fatal(1, "netlist test: the netlist is the full build, not ROLLBACK_EN=%0d SCRUBBER_EN=%0d",
             ROLLBACK_EN, SCRUBBER_EN);
    end
  end

  // ==========================================================================
  // Reset of the netlist
  // ==========================================================================

  // +GATE_NO_RESET keeps the netlist's reset released from time zero, so the
  // flops stay unknown and the check below must report them.
  logic netlist_rst_n;
  bit   no_reset;

  initial no_reset = $test$plusargs("GATE_NO_RESET");

  assign netlist_rst_n = no_reset ? 1'b1 : rst_ni;

  // ==========================================================================
  // Netlist
  // ==========================================================================

  mln_dcls_top_gates u_gates (
    .clk_i         (clk_i),
    .rst_ni        (netlist_rst_n),
    .boot_addr_i   (boot_addr_i),
    .core_dcls_i   (core_dcls_i),
    .dcls_core_o   (dcls_core_o),
    .dcls_trace_o  (dcls_trace_o),
    .axi_aw_o      (axi_aw_o),
    .axi_aw_ready_i(axi_aw_ready_i),
    .axi_w_o       (axi_w_o),
    .axi_w_ready_i (axi_w_ready_i),
    .axi_b_i       (axi_b_i),
    .axi_b_ready_o (axi_b_ready_o),
    .axi_ar_o      (axi_ar_o),
    .axi_ar_ready_i(axi_ar_ready_i),
    .axi_r_i       (axi_r_i),
    .axi_r_ready_o (axi_r_ready_o),
    .apb_psel_i    (apb_psel_i),
    .apb_penable_i (apb_penable_i),
    .apb_pwrite_i  (apb_pwrite_i),
    .apb_paddr_i   (apb_paddr_i),
    .apb_pwdata_i  (apb_pwdata_i),
    .apb_pstrb_i   (apb_pstrb_i),
    .apb_pprot_i   (apb_pprot_i),
    .apb_prdata_o  (apb_prdata_o),
    .apb_pready_o  (apb_pready_o),
    .apb_pslverr_o (apb_pslverr_o),
    .irq_error_o   (irq_error_o),
    .irq_fatal_o   (irq_fatal_o)
  );

  // ==========================================================================
  // Known control outputs
  // ==========================================================================

  mln_gate_x_checker u_x_checker (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .dcls_core_o  (dcls_core_o),
    .dcls_trace_o (dcls_trace_o),
    .axi_aw_o     (axi_aw_o),
    .axi_w_o      (axi_w_o),
    .axi_b_ready_o(axi_b_ready_o),
    .axi_ar_o     (axi_ar_o),
    .axi_r_ready_o(axi_r_ready_o),
    .apb_pready_o (apb_pready_o),
    .apb_pslverr_o(apb_pslverr_o),
    .irq_error_o  (irq_error_o),
    .irq_fatal_o  (irq_fatal_o)
  );

endmodule

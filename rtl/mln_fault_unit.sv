// ============================================================================
// mln_fault_unit.sv : fault records, counters, registers and interrupts
// ============================================================================

module mln_fault_unit
  import mln_pkg::*;
#(
  parameter bit ROLLBACK_EN = 1'b0,
  parameter bit SCRUBBER_EN = 1'b0
) (
  input logic clk_i,
  input logic rst_ni,
  input logic reset_regs_ready_i,

  // Pairs and arbiter
  input  mln_event_t       [NUM_PAIRS-1:0][EVT_SRC_N-1:0] pair_fcu_event_i,
  input  mln_pair_status_t [NUM_PAIRS-1:0]                pair_regs_status_i,
  input  logic             [NUM_PAIRS-1:0]                arb_regs_demoted_i,
  input  logic             [NUM_PAIRS-1:0][          3:0] arb_regs_tokens_i,
  output mln_cfg_t                                        regs_cfg_o,
  output mln_pair_ctrl_t   [NUM_PAIRS-1:0]                regs_pair_ctrl_o,

  // APB4 slave
  input  logic                    apb_psel_i,
  input  logic                    apb_penable_i,
  input  logic                    apb_pwrite_i,
  input  logic [  APB_ADDR_W-1:0] apb_paddr_i,
  input  logic [  APB_DATA_W-1:0] apb_pwdata_i,
  input  logic [APB_DATA_W/8-1:0] apb_pstrb_i,
  input  logic [             2:0] apb_pprot_i,
  output logic [  APB_DATA_W-1:0] apb_prdata_o,
  output logic                    apb_pready_o,
  output logic                    apb_pslverr_o,

  // Interrupts
  output logic [NUM_PAIRS-1:0] irq_error_o,
  output logic [NUM_PAIRS-1:0] irq_fatal_o
);

  localparam int unsigned COUNT_W = $clog2(RECORD_DEPTH + 1);

  mln_record_t [NUM_PAIRS-1:0]                               fcu_regs_head;
  logic        [NUM_PAIRS-1:0][  COUNT_W-1:0]                fcu_regs_count;
  logic        [NUM_PAIRS-1:0][          7:0]                fcu_regs_lost;
  logic        [NUM_PAIRS-1:0][EVT_TYPES-1:0][COUNTER_W-1:0] fcu_regs_counter;
  logic        [NUM_PAIRS-1:0]                               fcu_irq_error;
  logic        [NUM_PAIRS-1:0]                               regs_fcu_pop;
  logic        [NUM_PAIRS-1:0]                               regs_fcu_clear;

  // ==========================================================================
  // Records and counters
  // ==========================================================================

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_records
    mln_fcu_records #(
      .PAIR_ID(PAIR_W'(p))
    ) u_records (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .pair_fcu_event_i  (pair_fcu_event_i[p]),
      .regs_fcu_pop_i    (regs_fcu_pop[p]),
      .regs_fcu_clear_i  (regs_fcu_clear[p]),
      .fcu_regs_head_o   (fcu_regs_head[p]),
      .fcu_regs_count_o  (fcu_regs_count[p]),
      .fcu_regs_lost_o   (fcu_regs_lost[p]),
      .fcu_regs_counter_o(fcu_regs_counter[p]),
      .fcu_irq_error_o   (fcu_irq_error[p])
    );
  end

  // ==========================================================================
  // Fatal interrupt
  // ==========================================================================

  logic [NUM_PAIRS-1:0] fatal;
  logic [NUM_PAIRS-1:0] irq_fatal_q;

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_fatal
    assign fatal[p] = (pair_regs_status_i[p].state == PAIR_FENCED)
                      || (pair_regs_status_i[p].state == PAIR_HELD)
                      || pair_regs_status_i[p].golden_unusable;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_fatal_q <= '0;
    end else begin
      irq_fatal_q <= fatal;
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================

  mln_apb_regs #(
    .ROLLBACK_EN(ROLLBACK_EN),
    .SCRUBBER_EN(SCRUBBER_EN)
  ) u_apb_regs (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .reset_regs_ready_i  (reset_regs_ready_i),
    .apb_psel_i          (apb_psel_i),
    .apb_penable_i       (apb_penable_i),
    .apb_pwrite_i        (apb_pwrite_i),
    .apb_paddr_i         (apb_paddr_i),
    .apb_pwdata_i        (apb_pwdata_i),
    .apb_pstrb_i         (apb_pstrb_i),
    .apb_pprot_i         (apb_pprot_i),
    .apb_prdata_o        (apb_prdata_o),
    .apb_pready_o        (apb_pready_o),
    .apb_pslverr_o       (apb_pslverr_o),
    .pair_regs_status_i  (pair_regs_status_i),
    .arb_regs_demoted_i  (arb_regs_demoted_i),
    .arb_regs_tokens_i   (arb_regs_tokens_i),
    .fcu_regs_irq_error_i(fcu_irq_error),
    .fcu_regs_irq_fatal_i(irq_fatal_q),
    .fcu_regs_head_i     (fcu_regs_head),
    .fcu_regs_count_i    (fcu_regs_count),
    .fcu_regs_lost_i     (fcu_regs_lost),
    .fcu_regs_counter_i  (fcu_regs_counter),
    .regs_cfg_o          (regs_cfg_o),
    .regs_pair_ctrl_o    (regs_pair_ctrl_o),
    .regs_fcu_pop_o      (regs_fcu_pop),
    .regs_fcu_clear_o    (regs_fcu_clear)
  );

  assign irq_error_o = fcu_irq_error;
  assign irq_fatal_o = irq_fatal_q;

endmodule

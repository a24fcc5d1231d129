// ============================================================================
// mln_apb_regs_cover.sv : PSLVERR cause and reset access cover points
// ============================================================================

// The cover module reads only the fields that each point needs
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module mln_apb_regs_cover
  import mln_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    apb_psel_i,
    input logic                    apb_penable_i,
    input logic                    apb_pwrite_i,
    input logic [  APB_ADDR_W-1:0] apb_paddr_i,
    input logic [  APB_DATA_W-1:0] apb_pwdata_i,
    input logic [APB_DATA_W/8-1:0] apb_pstrb_i,
    input logic                    apb_pready_o,
    input logic                    apb_pslverr_o
);

  // ==========================================================================
  // Address decode
  // ==========================================================================

  // verilog_format: off
  localparam logic [APB_ADDR_W-1:0] ADDR_BUILD        = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_DEV_BASE_LO  = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_ARB_WEIGHT   = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_BUCKET       = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_SCRUB        = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] PAIR_BASE         = 12'h100;
  localparam logic [APB_ADDR_W-1:0] PAIR_END          = 12'h200;
  localparam logic [           5:0] OFFSET_PAIR_CTRL  = 6'h00;
  localparam logic [           5:0] OFFSET_RECORD_POP = 6'h18;

  logic       access;
  logic       rejected;
  logic       aligned;
  logic       in_pair;
  logic [5:0] offset;
  logic       global_rw;
  logic       global_ro;
  logic       pair_rw;
  logic       pair_wo;
  logic       pair_ro;
  logic       mapped;
  logic       writable;
  logic       full_strobe;

  assign access      = apb_psel_i && apb_penable_i && apb_pready_o;
  assign rejected    = access && apb_pslverr_o;
  assign aligned     = apb_paddr_i[1:0] == 2'b00;
  assign in_pair     = (apb_paddr_i >= PAIR_BASE) && (apb_paddr_i < PAIR_END);
  assign offset      = apb_paddr_i[5:0];
  assign global_rw   = (apb_paddr_i >= ADDR_DEV_BASE_LO) && (apb_paddr_i <= ADDR_SCRUB);
  assign global_ro   = apb_paddr_i <= ADDR_BUILD;
  assign pair_rw     = in_pair && (offset == OFFSET_PAIR_CTRL);
  assign pair_wo     = in_pair && (offset == OFFSET_RECORD_POP);
  assign pair_ro     = in_pair && !pair_rw && !pair_wo;
  assign mapped      = aligned && (global_rw || global_ro || pair_rw || pair_wo || pair_ro);
  assign writable    = aligned && (global_rw || pair_rw || pair_wo);
  assign full_strobe = apb_pstrb_i == 4'hF;
  // verilog_format: on

  // Illegal field values of the checked registers
  logic weight_zero;
  logic weight_high;
  logic legal_weights;
  logic depth_zero;
  logic period_zero;
  logic scrub_zero;

  always_comb begin
    weight_zero = 1'b0;
    weight_high = 1'b0;
    for (int unsigned p = 0; p < NUM_PAIRS; p++) begin
      if (apb_pwdata_i[4*p+:3] == 3'd0) weight_zero = 1'b1;
      if (apb_pwdata_i[4*p+:3] > 3'd4) weight_high = 1'b1;
    end
  end

  assign legal_weights = !weight_zero && !weight_high;
  assign depth_zero    = apb_pwdata_i[3:0] == '0;
  assign period_zero   = apb_pwdata_i[31:16] == '0;
  assign scrub_zero    = apb_pwdata_i[15:0] == '0;

  logic illegal_value;
  logic write_ok;

  assign illegal_value = ((apb_paddr_i == ADDR_ARB_WEIGHT) && !legal_weights) ||
      ((apb_paddr_i == ADDR_BUCKET) && (depth_zero || period_zero)) ||
      ((apb_paddr_i == ADDR_SCRUB) && scrub_zero);
  assign write_ok      = apb_pwrite_i && full_strobe;

  // ==========================================================================
  // C14 PSLVERR causes
  // ==========================================================================

  // verilog_format: off
  c14_unmapped_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    rejected && !apb_pwrite_i && aligned && !mapped);

  c14_unmapped_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    rejected && write_ok && aligned && !mapped);

  c14_misaligned :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rejected && !aligned);

  c14_write_read_only :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    rejected && write_ok && (global_ro || pair_ro) && aligned);

  c14_partial_strobe :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    rejected && apb_pwrite_i && !full_strobe && writable && !illegal_value);

  c14_weight_zero :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    rejected && write_ok && (apb_paddr_i == ADDR_ARB_WEIGHT) && weight_zero && !weight_high);

  c14_weight_above_four :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    rejected && write_ok && (apb_paddr_i == ADDR_ARB_WEIGHT) && weight_high && !weight_zero);

  c14_bucket_depth_zero :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    rejected && write_ok && (apb_paddr_i == ADDR_BUCKET) && depth_zero && !period_zero);

  c14_refill_period_zero :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    rejected && write_ok && (apb_paddr_i == ADDR_BUCKET) && period_zero && !depth_zero);

  c14_scrub_interval_zero :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    rejected && write_ok && (apb_paddr_i == ADDR_SCRUB) && scrub_zero);

  // ==========================================================================
  // C16 register access right after the block reset
  // ==========================================================================

  // Reset seen at the previous edge, kept by a flop without reset
  logic reset_q;

  always_ff @(posedge clk_i) begin
    reset_q <= !rst_ni;
  end

  c16_apb_after_block_reset :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    reset_q && apb_psel_i ##[0:1] access);
  // verilog_format: on

endmodule

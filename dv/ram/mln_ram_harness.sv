// ============================================================================
// mln_ram_harness.sv : the three wrapper sizes the design uses
// ============================================================================

module mln_ram_harness
  import mln_pkg::*;
(
    input logic clk_i,

    // Cache data row
    input  logic                 data_req_i,
    input  logic                 data_we_i,
    input  logic [ROW_IDX_W-1:0] data_addr_i,
    input  logic [ ROW_BITS-1:0] data_wdata_i,
    output logic [ ROW_BITS-1:0] data_rdata_o,

    // Cache tag entry
    input  logic                   tag_req_i,
    input  logic                   tag_we_i,
    input  logic [      SET_W-1:0] tag_addr_i,
    input  logic [TAG_ENTRY_W-1:0] tag_wdata_i,
    output logic [TAG_ENTRY_W-1:0] tag_rdata_o,

    // Golden register file
    input  logic                  rf_re_i,
    input  logic [           5:0] rf_raddr_i,
    output logic [ECC_CODE_W-1:0] rf_rdata_o,
    input  logic                  rf_we_i,
    input  logic [           5:0] rf_waddr_i,
    input  logic [ECC_CODE_W-1:0] rf_wdata_i
);

  mln_ram_sp #(
      .DEPTH(CACHE_ROWS),
      .WIDTH(ROW_BITS)
  ) u_data_ram (
      .clk_i  (clk_i),
      .req_i  (data_req_i),
      .we_i   (data_we_i),
      .addr_i (data_addr_i),
      .wdata_i(data_wdata_i),
      .rdata_o(data_rdata_o)
  );

  mln_ram_sp #(
      .DEPTH(CACHE_SETS),
      .WIDTH(TAG_ENTRY_W)
  ) u_tag_ram (
      .clk_i  (clk_i),
      .req_i  (tag_req_i),
      .we_i   (tag_we_i),
      .addr_i (tag_addr_i),
      .wdata_i(tag_wdata_i),
      .rdata_o(tag_rdata_o)
  );

  mln_rf_1r1w #(
      .DEPTH(64),
      .WIDTH(ECC_CODE_W)
  ) u_rf (
      .clk_i  (clk_i),
      .re_i   (rf_re_i),
      .raddr_i(rf_raddr_i),
      .rdata_o(rf_rdata_o),
      .we_i   (rf_we_i),
      .waddr_i(rf_waddr_i),
      .wdata_i(rf_wdata_i)
  );

endmodule

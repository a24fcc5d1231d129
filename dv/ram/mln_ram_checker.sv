// ============================================================================
// mln_ram_checker.sv : read data hold and clean controls of a RAM
// ============================================================================

module mln_ram_checker #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 288
) (
    input logic                     clk_i,
    input logic                     read_i,
    input logic                     write_i,
    input logic [$clog2(DEPTH)-1:0] read_addr_i,
    input logic [$clog2(DEPTH)-1:0] write_addr_i,
    input logic [        WIDTH-1:0] rdata_i
);

  controls_known :
  assert property (@(posedge clk_i) !$isunknown({read_i, write_i}));

  read_addr_in_range :
  assert property (@(posedge clk_i) !read_i || 32'(read_addr_i) < DEPTH);

  write_addr_in_range :
  assert property (@(posedge clk_i) !write_i || 32'(write_addr_i) < DEPTH);

  rdata_held_without_read :
  assert property (@(posedge clk_i) !read_i |=> $stable(rdata_i));

endmodule

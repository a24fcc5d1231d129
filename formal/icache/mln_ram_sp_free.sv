// ============================================================================
// mln_ram_sp_free.sv : proof stand-in RAM with free read data
// ============================================================================

// Read data is unconstrained in every cycle, which covers any array content,
// any bit flip and any stale word, and removes the arrays from the state.
module mln_ram_sp #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 288
) (
    input  logic                     clk_i,
    input  logic                     req_i,
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] addr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    output logic [        WIDTH-1:0] rdata_o
);

  (* anyseq *) logic [WIDTH-1:0] free_data;

  assign rdata_o = free_data;

endmodule

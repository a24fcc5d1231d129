// ============================================================================
// mln_ram_sp.sv : single-port RAM wrapper with registered read
// ============================================================================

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

`ifdef MLN_ASAP7_MACROS

  // ==========================================================================
  // ASAP7 macros
  // ==========================================================================

  // The macros are expected to keep rd_out while ce_in is low and during a
  // write, which gives the same hold behavior as the model below.
  if (DEPTH == 256 && WIDTH == 288) begin : g_256x288
    fakeram7_256x256 u_macro_low (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i[255:0]),
        .rd_out (rdata_o[255:0])
    );

    fakeram7_256x32 u_macro_high (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i[287:256]),
        .rd_out (rdata_o[287:256])
    );

  end else if (DEPTH == 128 && WIDTH == 28) begin : g_128x28
    localparam int unsigned BANK_ADDR_W = 6;

    logic [1:0][WIDTH-1:0] bank_rdata;
    logic                  bank_q;

    // Banks on the address MSB
    for (genvar b = 0; b < 2; b++) begin : g_bank
      fakeram7_64x28 u_macro (
          .clk    (clk_i),
          .ce_in  (req_i && (addr_i[BANK_ADDR_W] == 1'(b))),
          .we_in  (we_i),
          .addr_in(addr_i[BANK_ADDR_W-1:0]),
          .wd_in  (wdata_i),
          .rd_out (bank_rdata[b])
      );
    end

    // Read bank select
    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        bank_q <= addr_i[BANK_ADDR_W];
      end
    end

    assign rdata_o = bank_rdata[bank_q];

  end else begin : g_unsupported
    $error("mln_ram_sp: no ASAP7 macro mapping for %0d x %0d", DEPTH, WIDTH);
  end

`else

  // ==========================================================================
  // Behavioral model
  // ==========================================================================

  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  // A plain always block writes the array because the backdoor tasks write it
  // too, and always_ff allows no second writer.
  always @(posedge clk_i) begin
    if (req_i && we_i) begin
      mem[addr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_i && !we_i) begin
      rdata_q <= mem[addr_i];
    end
  end

  assign rdata_o = rdata_q;

`ifndef SYNTHESIS

  // ==========================================================================
  // Simulation backdoor
  // ==========================================================================

  task automatic backdoor_flip(input int row, input int position);
    if (row < 0 || row >= int'(DEPTH) || position < 0 || position >= int'(WIDTH)) begin
      $fatal(1, "backdoor_flip(%0d, %0d) outside %0d x %0d", row, position, DEPTH, WIDTH);
    end
    mem[row][position] = ~mem[row][position];
  endtask

  task automatic backdoor_write(input int row, input logic [WIDTH-1:0] value);
    if (row < 0 || row >= int'(DEPTH)) begin
      $fatal(1, "backdoor_write(%0d) outside %0d rows", row, DEPTH);
    end
    mem[row] = value;
  endtask

  function automatic logic [WIDTH-1:0] backdoor_read(input int row);
    if (row < 0 || row >= int'(DEPTH)) begin
      $fatal(1, "backdoor_read(%0d) outside %0d rows", row, DEPTH);
    end
    return mem[row];
  endfunction

`endif

`endif

endmodule

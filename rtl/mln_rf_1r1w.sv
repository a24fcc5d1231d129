// ============================================================================
// mln_rf_1r1w.sv : register file wrapper, one read and one write port
// ============================================================================

module mln_rf_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 72
) (
    input  logic                     clk_i,
    input  logic                     re_i,
    input  logic [$clog2(DEPTH)-1:0] raddr_i,
    output logic [        WIDTH-1:0] rdata_o,
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] waddr_i,
    input  logic [        WIDTH-1:0] wdata_i
);

  // Read data stays until the next read. A read and a write of the same row
  // in one cycle return the old word, and the macro mapping relies on the
  // register file macro doing the same.

`ifdef MLN_ASAP7_MACROS

  // ==========================================================================
  // ASAP7 macros
  // ==========================================================================

  if (DEPTH == 64 && WIDTH == 72) begin : g_64x72
    localparam int unsigned MACRO_W = 64;

    // verilator lint_off UNUSEDSIGNAL
    logic [MACRO_W-1:0] rdata_high;
    // verilator lint_on UNUSEDSIGNAL

    fakeregfile_64x64 u_macro_low (
        .rclk     (clk_i),
        .ren_in   (re_i),
        .raddr_in (raddr_i),
        .rdata_out(rdata_o[MACRO_W-1:0]),
        .wclk     (clk_i),
        .wen_in   (we_i),
        .waddr_in (waddr_i),
        .wdata_in (wdata_i[MACRO_W-1:0]),
        .wmask_in ({MACRO_W{1'b1}})
    );

    // Check bits in the low byte, upper bits written as zero
    fakeregfile_64x64 u_macro_high (
        .rclk     (clk_i),
        .ren_in   (re_i),
        .raddr_in (raddr_i),
        .rdata_out(rdata_high),
        .wclk     (clk_i),
        .wen_in   (we_i),
        .waddr_in (waddr_i),
        .wdata_in (MACRO_W'(wdata_i[WIDTH-1:MACRO_W])),
        .wmask_in ({MACRO_W{1'b1}})
    );

    assign rdata_o[WIDTH-1:MACRO_W] = rdata_high[WIDTH-MACRO_W-1:0];

  end else begin : g_unsupported
    $error("mln_rf_1r1w: no ASAP7 macro mapping for %0d x %0d", DEPTH, WIDTH);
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
    if (we_i) begin
      mem[waddr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_q <= mem[raddr_i];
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

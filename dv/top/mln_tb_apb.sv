// ============================================================================
// mln_tb_apb.sv : APB4 requester for the top testbench
// ============================================================================

module mln_tb_apb
  import mln_pkg::*;
(
    input  logic                    clk_i,
    output logic                    psel_o,
    output logic                    penable_o,
    output logic                    pwrite_o,
    output logic [  APB_ADDR_W-1:0] paddr_o,
    output logic [  APB_DATA_W-1:0] pwdata_o,
    output logic [APB_DATA_W/8-1:0] pstrb_o,
    output logic [             2:0] pprot_o,
    input  logic [  APB_DATA_W-1:0] prdata_i,
    input  logic                    pready_i,
    input  logic                    pslverr_i
);

  localparam int unsigned WAIT_LIMIT = 64;

  int unsigned wait_states;
  int unsigned accesses;
  bit          busy;

  initial begin
    psel_o    = 1'b0;
    penable_o = 1'b0;
    pwrite_o  = 1'b0;
    paddr_o   = '0;
    pwdata_o  = '0;
    pstrb_o   = '0;
    pprot_o   = '0;
  end

  // ==========================================================================
  // One transfer
  // ==========================================================================

  // The setup phase starts at the next rising edge, and the task returns at
  // the edge that completes the access phase.
  // With at_once the setup phase starts in the current cycle instead.
  task automatic transfer(input bit write, input logic [APB_ADDR_W-1:0] addr,
                          input logic [APB_DATA_W-1:0] wdata, input logic [3:0] strb,
                          output logic [APB_DATA_W-1:0] rdata, output logic slverr,
                          input bit at_once = 1'b0);
    int unsigned waited;
    while (busy) @(posedge clk_i);
    busy = 1'b1;

    // Setup phase
    if (!at_once) @(posedge clk_i);
    psel_o    <= 1'b1;
    penable_o <= 1'b0;
    pwrite_o  <= write;
    paddr_o   <= addr;
    pwdata_o  <= write ? wdata : '0;
    pstrb_o   <= write ? strb : '0;
    pprot_o   <= 3'(accesses);

    // Access phase
    @(posedge clk_i);
    penable_o <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk_i);
      if (pready_i !== 1'b1) waited++;
      if (waited > WAIT_LIMIT) $fatal(1, "APB: no PREADY after %0d cycles at %h", waited, addr);
    end while (pready_i !== 1'b1);

    rdata       = prdata_i;
    slverr      = pslverr_i;
    wait_states = waited;
    accesses++;
    psel_o    <= 1'b0;
    penable_o <= 1'b0;
    busy = 1'b0;
  endtask

  // ==========================================================================
  // One transfer with other values in the access phase
  // ==========================================================================

  // The setup phase presents write, addr, wdata and strb, and the access
  // phase the access_ values, which breaks the APB4 rule that they hold.
  // PSTRB is driven as given on a read too. Timing as in transfer.
  task automatic transfer_split(input bit write, input logic [APB_ADDR_W-1:0] addr,
                                input logic [APB_DATA_W-1:0] wdata, input logic [3:0] strb,
                                input bit access_write,
                                input logic [APB_ADDR_W-1:0] access_addr,
                                input logic [APB_DATA_W-1:0] access_wdata,
                                input logic [3:0] access_strb,
                                output logic [APB_DATA_W-1:0] rdata, output logic slverr,
                                input bit at_once = 1'b1);
    int unsigned waited;
    while (busy) @(posedge clk_i);
    busy = 1'b1;

    // Setup phase
    if (!at_once) @(posedge clk_i);
    psel_o    <= 1'b1;
    penable_o <= 1'b0;
    pwrite_o  <= write;
    paddr_o   <= addr;
    pwdata_o  <= wdata;
    pstrb_o   <= strb;
    pprot_o   <= 3'(accesses);

    // Access phase
    @(posedge clk_i);
    penable_o <= 1'b1;
    pwrite_o  <= access_write;
    paddr_o   <= access_addr;
    pwdata_o  <= access_wdata;
    pstrb_o   <= access_strb;
    waited = 0;
    do begin
      @(posedge clk_i);
      if (pready_i !== 1'b1) waited++;
      if (waited > WAIT_LIMIT) $fatal(1, "APB: no PREADY after %0d cycles at %h", waited, addr);
    end while (pready_i !== 1'b1);

    rdata       = prdata_i;
    slverr      = pslverr_i;
    wait_states = waited;
    accesses++;
    psel_o    <= 1'b0;
    penable_o <= 1'b0;
    busy = 1'b0;
  endtask

  task automatic write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                       output logic slverr, input logic [3:0] strb = 4'hF);
    logic [APB_DATA_W-1:0] ignored;
    transfer(1'b1, addr, data, strb, ignored, slverr);
  endtask

  task automatic read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data,
                      output logic slverr, input bit at_once = 1'b0);
    transfer(1'b0, addr, '0, 4'h0, data, slverr, at_once);
  endtask

endmodule

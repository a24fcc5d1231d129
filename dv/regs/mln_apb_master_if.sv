// ============================================================================
// mln_apb_master_if.sv : APB4 requester for register testbenches
// ============================================================================

interface mln_apb_master_if
  import mln_pkg::*;
(
  input logic clk_i,
  input logic rst_ni
);

  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic [  APB_ADDR_W-1:0] paddr;
  logic [  APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W/8-1:0] pstrb;
  logic [             2:0] pprot;
  logic [  APB_DATA_W-1:0] prdata;
  logic                    pready;
  logic                    pslverr;

  initial begin
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
  end

  // Stimulus changes one time unit after the rising edge and responses are
  // sampled at the falling edge, so neither side races the clock.
  task automatic transfer(input logic write, input logic [APB_ADDR_W-1:0] addr,
                          input logic [APB_DATA_W-1:0] data, input logic [APB_DATA_W/8-1:0] strb,
                          input logic [2:0] prot, output logic [APB_DATA_W-1:0] rdata,
                          output logic error, output logic aborted);
    rdata   = '0;
    error   = 1'b0;
    aborted = 1'b0;

    // Setup phase
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = write ? data : $urandom();
    pstrb   = write ? strb : '0;
    pprot   = prot;
    @(posedge clk_i);
    #1;

    // Access phase
    penable = 1'b1;
    forever begin
      @(negedge clk_i);
      if (!rst_ni) begin
        aborted = 1'b1;
        break;
      end
      if (pready) begin
        rdata = prdata;
        error = pslverr;
        break;
      end
      @(posedge clk_i);
      #1;
    end

    @(posedge clk_i);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  task automatic write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                       output logic error);
    logic [APB_DATA_W-1:0] unused_rdata;
    logic                  aborted;
    transfer(1'b1, addr, data, '1, 3'($urandom()), unused_rdata, error, aborted);
  endtask

  task automatic read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data,
                      output logic error);
    logic aborted;
    transfer(1'b0, addr, '0, '0, 3'($urandom()), data, error, aborted);
  endtask

endinterface

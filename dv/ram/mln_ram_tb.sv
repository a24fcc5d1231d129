// ============================================================================
// mln_ram_tb.sv : RAM wrapper ports and simulation backdoor
// ============================================================================

module mln_ram_tb;

  import mln_pkg::*;

  localparam int unsigned RF_DEPTH = 64;

  // ==========================================================================
  // Clock, watchdog and harness
  // ==========================================================================

  logic                          clk;
  logic                          data_req;
  logic                          data_we;
  logic        [  ROW_IDX_W-1:0] data_addr;
  logic        [   ROW_BITS-1:0] data_wdata;
  logic        [   ROW_BITS-1:0] data_rdata;
  logic                          tag_req;
  logic                          tag_we;
  logic        [      SET_W-1:0] tag_addr;
  logic        [TAG_ENTRY_W-1:0] tag_wdata;
  logic        [TAG_ENTRY_W-1:0] tag_rdata;
  logic                          rf_re;
  logic        [            5:0] rf_raddr;
  logic        [ ECC_CODE_W-1:0] rf_rdata;
  logic                          rf_we;
  logic        [            5:0] rf_waddr;
  logic        [ ECC_CODE_W-1:0] rf_wdata;

  int unsigned                   random_cycles;
  int unsigned                   watchdog_cycles;
  int unsigned                   errors;
  int unsigned                   checks;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial begin
    if (!$value$plusargs("cycles=%d", random_cycles)) random_cycles = 20000;
    watchdog_cycles = random_cycles + 4000;
    repeat (watchdog_cycles) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", watchdog_cycles);
  end

  mln_ram_harness u_dut (
      .clk_i       (clk),
      .data_req_i  (data_req),
      .data_we_i   (data_we),
      .data_addr_i (data_addr),
      .data_wdata_i(data_wdata),
      .data_rdata_o(data_rdata),
      .tag_req_i   (tag_req),
      .tag_we_i    (tag_we),
      .tag_addr_i  (tag_addr),
      .tag_wdata_i (tag_wdata),
      .tag_rdata_o (tag_rdata),
      .rf_re_i     (rf_re),
      .rf_raddr_i  (rf_raddr),
      .rf_rdata_o  (rf_rdata),
      .rf_we_i     (rf_we),
      .rf_waddr_i  (rf_waddr),
      .rf_wdata_i  (rf_wdata)
  );

  logic rst_n;
  logic rst_sync_n;

  mln_reset_sync u_reset_sync (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(rst_sync_n)
  );

  // ==========================================================================
  // Reference model
  // ==========================================================================

  logic [   ROW_BITS-1:0] data_model        [CACHE_ROWS];
  logic [TAG_ENTRY_W-1:0] tag_model         [CACHE_SETS];
  logic [ ECC_CODE_W-1:0] rf_model          [  RF_DEPTH];
  bit                     data_known        [CACHE_ROWS];
  bit                     tag_known         [CACHE_SETS];
  bit                     rf_known          [  RF_DEPTH];

  logic [   ROW_BITS-1:0] data_expect;
  logic [TAG_ENTRY_W-1:0] tag_expect;
  logic [ ECC_CODE_W-1:0] rf_expect;
  bit                     data_expect_known;
  bit                     tag_expect_known;
  bit                     rf_expect_known;

  function automatic logic [ROW_BITS-1:0] random_row();
    logic [ROW_BITS-1:0] value;
    for (int k = 0; k < ROW_BITS; k += 32) value = {value[ROW_BITS-33:0], $urandom()};
    return value;
  endfunction

  task automatic idle();
    data_req = 1'b0;
    data_we  = 1'b0;
    tag_req  = 1'b0;
    tag_we   = 1'b0;
    rf_re    = 1'b0;
    rf_we    = 1'b0;
  endtask

  task automatic check(input string what, input logic [ROW_BITS-1:0] actual,
                       input logic [ROW_BITS-1:0] expected);
    checks++;
    if (actual !== expected) begin
      errors++;
      $error("%s: read %h, expected %h", what, actual, expected);
    end
  endtask

  // One clock: requests set at the last falling edge are taken at the rising
  // edge, and read data is checked at the next falling edge.
  task automatic step();
    @(posedge clk);
    if (data_req && !data_we) begin
      data_expect       = data_model[data_addr];
      data_expect_known = data_known[data_addr];
    end
    if (data_req && data_we) begin
      data_model[data_addr] = data_wdata;
      data_known[data_addr] = 1'b1;
    end
    if (tag_req && !tag_we) begin
      tag_expect       = tag_model[tag_addr];
      tag_expect_known = tag_known[tag_addr];
    end
    if (tag_req && tag_we) begin
      tag_model[tag_addr] = tag_wdata;
      tag_known[tag_addr] = 1'b1;
    end
    if (rf_re) begin
      rf_expect       = rf_model[rf_raddr];
      rf_expect_known = rf_known[rf_raddr];
    end
    if (rf_we) begin
      rf_model[rf_waddr] = rf_wdata;
      rf_known[rf_waddr] = 1'b1;
    end

    @(negedge clk);
    if (data_expect_known) check("data", data_rdata, data_expect);
    if (tag_expect_known) check("tag", ROW_BITS'(tag_rdata), ROW_BITS'(tag_expect));
    if (rf_expect_known) check("rf", ROW_BITS'(rf_rdata), ROW_BITS'(rf_expect));
  endtask

  task automatic read_all(input int data_row, input int tag_row, input int rf_row);
    idle();
    data_req  = 1'b1;
    data_addr = ROW_IDX_W'(data_row);
    tag_req   = 1'b1;
    tag_addr  = SET_W'(tag_row);
    rf_re     = 1'b1;
    rf_raddr  = 6'(rf_row);
    step();
    idle();
  endtask

  // ==========================================================================
  // Backdoor calls with full hierarchical paths
  // ==========================================================================

  task automatic flip_data(input int row, input int position);
    mln_ram_tb.u_dut.u_data_ram.backdoor_flip(row, position);
    data_model[row][position] = ~data_model[row][position];
  endtask

  task automatic flip_tag(input int row, input int position);
    mln_ram_tb.u_dut.u_tag_ram.backdoor_flip(row, position);
    tag_model[row][position] = ~tag_model[row][position];
  endtask

  task automatic flip_rf(input int row, input int position);
    mln_ram_tb.u_dut.u_rf.backdoor_flip(row, position);
    rf_model[row][position] = ~rf_model[row][position];
  endtask

  task automatic check_backdoor_reads(input int data_row, input int tag_row, input int rf_row);
    check("backdoor data", mln_ram_tb.u_dut.u_data_ram.backdoor_read(data_row),
          data_model[data_row]);
    check("backdoor tag", ROW_BITS'(mln_ram_tb.u_dut.u_tag_ram.backdoor_read(tag_row)),
          ROW_BITS'(tag_model[tag_row]));
    check("backdoor rf", ROW_BITS'(mln_ram_tb.u_dut.u_rf.backdoor_read(rf_row)),
          ROW_BITS'(rf_model[rf_row]));
  endtask

  // ==========================================================================
  // Reset synchronizer
  // ==========================================================================

  task automatic check_reset(input string what, input logic expected);
    checks++;
    if (rst_sync_n !== expected) begin
      errors++;
      $error("reset sync %s: rst_no %b, expected %b", what, rst_sync_n, expected);
    end
  endtask

  // Assertion is seen at once, release after the second rising edge
  task automatic test_reset_sync();
    @(negedge clk);
    #2 rst_n = 1'b0;
    #1 check_reset("assert between edges", 1'b0);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    #1 check_reset("first edge after release", 1'b0);
    @(posedge clk);
    #1 check_reset("second edge after release", 1'b1);
    repeat (3) @(posedge clk);
    #1 check_reset("steady", 1'b1);
    @(negedge clk);
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================

  logic [  ROW_BITS-1:0] held;
  logic [ECC_CODE_W-1:0] rf_held;

  initial begin
    errors            = 0;
    checks            = 0;
    data_expect_known = 1'b0;
    tag_expect_known  = 1'b0;
    rf_expect_known   = 1'b0;
    data_addr         = '0;
    data_wdata        = '0;
    tag_addr          = '0;
    tag_wdata         = '0;
    rf_raddr          = '0;
    rf_waddr          = '0;
    rf_wdata          = '0;
    rst_n             = 1'b0;
    idle();
    @(negedge clk);
    check_reset("held in reset", 1'b0);
    test_reset_sync();
    test_reset_sync();

    // Fill every row through the ports
    for (int row = 0; row < CACHE_ROWS; row++) begin
      idle();
      data_req   = 1'b1;
      data_we    = 1'b1;
      data_addr  = ROW_IDX_W'(row);
      data_wdata = random_row();
      if (row < CACHE_SETS) begin
        tag_req   = 1'b1;
        tag_we    = 1'b1;
        tag_addr  = SET_W'(row);
        tag_wdata = TAG_ENTRY_W'($urandom());
      end
      if (row < RF_DEPTH) begin
        rf_we    = 1'b1;
        rf_waddr = 6'(row);
        rf_wdata = ECC_CODE_W'(random_row());
      end
      step();
    end

    // Read back every row
    for (int row = 0; row < CACHE_ROWS; row++) begin
      read_all(row, row % CACHE_SETS, row % RF_DEPTH);
    end

    // Read data held through idle cycles and writes
    read_all(5, 6, 7);
    held = data_rdata;
    repeat (3) step();
    data_req   = 1'b1;
    data_we    = 1'b1;
    data_addr  = 5;
    data_wdata = random_row();
    tag_req    = 1'b1;
    tag_we     = 1'b1;
    tag_addr   = 6;
    tag_wdata  = TAG_ENTRY_W'($urandom());
    rf_we      = 1'b1;
    rf_waddr   = 7;
    rf_wdata   = ECC_CODE_W'(random_row());
    step();
    idle();
    step();
    check("held data", data_rdata, held);
    read_all(5, 6, 7);

    // Backdoor flips, seen at the ports
    flip_data(3, 17);
    flip_data(0, 0);
    flip_data(CACHE_ROWS - 1, ROW_BITS - 1);
    flip_tag(3, 17);
    flip_tag(CACHE_SETS - 1, TAG_ENTRY_W - 1);
    flip_rf(3, 17);
    flip_rf(RF_DEPTH - 1, ECC_CODE_W - 1);
    check_backdoor_reads(3, 3, 3);
    read_all(3, 3, 3);
    read_all(0, 0, 0);
    read_all(CACHE_ROWS - 1, CACHE_SETS - 1, RF_DEPTH - 1);

    // Backdoor writes, seen at the ports
    data_model[9] = random_row();
    tag_model[9]  = TAG_ENTRY_W'($urandom());
    rf_model[9]   = ECC_CODE_W'(random_row());
    mln_ram_tb.u_dut.u_data_ram.backdoor_write(9, data_model[9]);
    mln_ram_tb.u_dut.u_tag_ram.backdoor_write(9, tag_model[9]);
    mln_ram_tb.u_dut.u_rf.backdoor_write(9, rf_model[9]);
    read_all(9, 9, 9);

    // Port writes, seen through the backdoor
    check_backdoor_reads(5, 6, 7);

    // Register file read and write of one row in one cycle return the old word
    rf_held  = rf_model[11];
    rf_re    = 1'b1;
    rf_raddr = 11;
    rf_we    = 1'b1;
    rf_waddr = 11;
    rf_wdata = ~rf_model[11];
    step();
    idle();
    check("rf read during write", ROW_BITS'(rf_rdata), ROW_BITS'(rf_held));
    rf_held = ~rf_held;
    read_all(0, 0, 11);
    check("rf after write", ROW_BITS'(rf_rdata), ROW_BITS'(rf_held));

    // Random traffic with occasional flips
    for (int unsigned cycle = 0; cycle < random_cycles; cycle++) begin
      idle();
      data_req   = 1'($urandom());
      data_we    = 1'($urandom());
      data_addr  = ROW_IDX_W'($urandom());
      data_wdata = random_row();
      tag_req    = 1'($urandom());
      tag_we     = 1'($urandom());
      tag_addr   = SET_W'($urandom());
      tag_wdata  = TAG_ENTRY_W'($urandom());
      rf_re      = 1'($urandom());
      rf_raddr   = 6'($urandom());
      rf_we      = 1'($urandom());
      rf_waddr   = ($urandom_range(3) == 0) ? rf_raddr : 6'($urandom());
      rf_wdata   = ECC_CODE_W'(random_row());
      if ($urandom_range(15) == 0) begin
        flip_data($urandom_range(CACHE_ROWS - 1), $urandom_range(ROW_BITS - 1));
        flip_tag($urandom_range(CACHE_SETS - 1), $urandom_range(TAG_ENTRY_W - 1));
        flip_rf($urandom_range(RF_DEPTH - 1), $urandom_range(ECC_CODE_W - 1));
      end
      step();
    end
    idle();
    step();

    $display("%0d read checks", checks);
    if (checks < random_cycles) begin
      errors++;
      $error("only %0d read checks", checks);
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule

// ============================================================================
// tb_top.sv : top-level testbench of the lockstep subsystem
// ============================================================================

module tb_top
  import mln_pkg::*;
  import mln_tb_pkg::*;
#(
    parameter bit ROLLBACK_EN = 1'b1,
    parameter bit SCRUBBER_EN = 1'b1
);

  // 575 MHz nominal
  localparam real HALF_PERIOD = 0.87;

  localparam longint unsigned MAX_CYCLES_DEFAULT = 4_000_000;
  localparam longint unsigned STALL_CYCLES = 40_000;

  // ==========================================================================
  // Clock, reset and design ports
  // ==========================================================================

  logic                                            clk = 1'b0;
  logic                                            rst_n;
  logic          [   NUM_PAIRS-1:0][     XLEN-1:0] boot_addr = '0;

  mln_core_out_t [   NUM_PAIRS-1:0][NUM_ROLES-1:0] core_dcls;
  mln_core_in_t  [   NUM_PAIRS-1:0][NUM_ROLES-1:0] dcls_core;
  mln_retire_t   [   NUM_PAIRS-1:0]                dcls_trace;

  mln_axi_ax_t                                     axi_aw;
  logic                                            axi_aw_ready;
  mln_axi_w_t                                      axi_w;
  logic                                            axi_w_ready;
  mln_axi_b_t                                      axi_b;
  logic                                            axi_b_ready;
  mln_axi_ax_t                                     axi_ar;
  logic                                            axi_ar_ready;
  mln_axi_r_t                                      axi_r;
  logic                                            axi_r_ready;

  logic                                            apb_psel;
  logic                                            apb_penable;
  logic                                            apb_pwrite;
  logic          [  APB_ADDR_W-1:0]                apb_paddr;
  logic          [  APB_DATA_W-1:0]                apb_pwdata;
  logic          [APB_DATA_W/8-1:0]                apb_pstrb;
  logic          [             2:0]                apb_pprot;
  logic          [  APB_DATA_W-1:0]                apb_prdata;
  logic                                            apb_pready;
  logic                                            apb_pslverr;

  logic          [   NUM_PAIRS-1:0]                irq_error;
  logic          [   NUM_PAIRS-1:0]                irq_fatal;

  always #(HALF_PERIOD) clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Design
  // ==========================================================================

  mln_dcls_top #(
      .ROLLBACK_EN(ROLLBACK_EN),
      .SCRUBBER_EN(SCRUBBER_EN)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .boot_addr_i   (boot_addr),
      .core_dcls_i   (core_dcls),
      .dcls_core_o   (dcls_core),
      .dcls_trace_o  (dcls_trace),
      .axi_aw_o      (axi_aw),
      .axi_aw_ready_i(axi_aw_ready),
      .axi_w_o       (axi_w),
      .axi_w_ready_i (axi_w_ready),
      .axi_b_i       (axi_b),
      .axi_b_ready_o (axi_b_ready),
      .axi_ar_o      (axi_ar),
      .axi_ar_ready_i(axi_ar_ready),
      .axi_r_i       (axi_r),
      .axi_r_ready_o (axi_r_ready),
      .apb_psel_i    (apb_psel),
      .apb_penable_i (apb_penable),
      .apb_pwrite_i  (apb_pwrite),
      .apb_paddr_i   (apb_paddr),
      .apb_pwdata_i  (apb_pwdata),
      .apb_pstrb_i   (apb_pstrb),
      .apb_pprot_i   (apb_pprot),
      .apb_prdata_o  (apb_prdata),
      .apb_pready_o  (apb_pready),
      .apb_pslverr_o (apb_pslverr),
      .irq_error_o   (irq_error),
      .irq_fatal_o   (irq_fatal)
  );

  // ==========================================================================
  // Core models
  // ==========================================================================

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_pair
    for (genvar r = 0; r < NUM_ROLES; r++) begin : g_role
      mln_tb_core #(
          .PAIR(p),
          .ROLE(r)
      ) u_core (
          .clk_i (clk),
          .core_i(dcls_core[p][r]),
          .core_o(core_dcls[p][r])
      );
    end
  end

  // ==========================================================================
  // L2, APB requester and scoreboard
  // ==========================================================================

  mln_tb_l2 u_l2 (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .ar_i      (axi_ar),
      .ar_ready_o(axi_ar_ready),
      .r_o       (axi_r),
      .r_ready_i (axi_r_ready),
      .aw_i      (axi_aw),
      .aw_ready_o(axi_aw_ready),
      .w_i       (axi_w),
      .w_ready_o (axi_w_ready),
      .b_o       (axi_b),
      .b_ready_i (axi_b_ready)
  );

  mln_tb_apb u_apb (
      .clk_i    (clk),
      .psel_o   (apb_psel),
      .penable_o(apb_penable),
      .pwrite_o (apb_pwrite),
      .paddr_o  (apb_paddr),
      .pwdata_o (apb_pwdata),
      .pstrb_o  (apb_pstrb),
      .pprot_o  (apb_pprot),
      .prdata_i (apb_prdata),
      .pready_i (apb_pready),
      .pslverr_i(apb_pslverr)
  );

  // Checkers of the pair units and the fault unit
  mln_pair_binds        u_pair_binds ();
  mln_regs_binds        u_regs_binds ();
  mln_golden_file_binds u_golden_file_binds ();

  mln_tb_scoreboard #(
      .ROLLBACK_EN(ROLLBACK_EN)
  ) u_scoreboard (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .core_dcls_i  (core_dcls),
      .dcls_core_i  (dcls_core),
      .dcls_trace_i (dcls_trace),
      .ar_i         (axi_ar),
      .ar_ready_i   (axi_ar_ready),
      .r_i          (axi_r),
      .aw_i         (axi_aw),
      .aw_ready_i   (axi_aw_ready),
      .w_i          (axi_w),
      .b_i          (axi_b),
      .r_ready_i    (axi_r_ready),
      .b_ready_i    (axi_b_ready),
      .apb_psel_i   (apb_psel),
      .apb_penable_i(apb_penable),
      .apb_pwrite_i (apb_pwrite),
      .apb_paddr_i  (apb_paddr),
      .apb_pwdata_i (apb_pwdata),
      .apb_pready_i (apb_pready),
      .apb_pslverr_i(apb_pslverr),
      .apb_prdata_i (apb_prdata),
      .irq_error_i  (irq_error),
      .irq_fatal_i  (irq_fatal)
  );

  // Each pair boots at the first PC of its program. The value follows the
  // program on the falling edge, so a test may swap programs while the
  // pair is held in reset.
  always @(negedge clk) begin
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (pair_program[p] != null && pair_program[p].size() > 0) begin
        boot_addr[p] <= pair_program[p].records[0].pc;
      end else begin
        boot_addr[p] <= '0;
      end
    end
  end

  // ==========================================================================
  // Tests
  // ==========================================================================

  mln_tb_rng     rng;
  mln_tb_program programs              [string];
  string         top_dir = "build/top";
  bit            watch_progress;

  `include "mln_tb_backdoor.svh"
  `include "mln_tb_tasks.svh"
  `include "tests/tests.svh"

  initial begin : main
    string        test_name;
    bit    [63:0] seed;

    // A falling edge before the first clock edge, so that the asynchronous
    // reset acts from a random initial state too
    rst_n = 1'b1;
    #(HALF_PERIOD / 4.0);
    rst_n = 1'b0;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "program_all";
    if (!$value$plusargs("SEED=%d", seed)) seed = {$urandom, $urandom};
    void'($value$plusargs("TOP_DIR=%s", top_dir));
    $display("test %s seed %0d", test_name, seed);

    rng     = new(seed);
    l2_seed = seed ^ 64'h5A5A_0000_0000_00A5;
    for (int p = 0; p < NUM_PAIRS; p++) core_seed[p] = seed + 64'(p) * 64'h1_0001;
    memory = new();
    load_programs();

    run_test(test_name);

    u_scoreboard.final_check();
    if (error_count == 0) $display("PASS");
    else $display("FAIL: %0d errors", error_count);
    $finish;
  end

  // ==========================================================================
  // Watchdog
  // ==========================================================================

  initial begin : watchdog
    longint unsigned limit;
    if (!$value$plusargs("MAX_CYCLES=%d", limit)) limit = MAX_CYCLES_DEFAULT;
    forever begin
      @(posedge clk);
      if (cycle > limit) $fatal(1, "watchdog: test still running after %0d cycles", limit);
      if (watch_progress && cycle > last_trace_cycle + STALL_CYCLES) begin
        $fatal(1, "watchdog: no verified record for %0d cycles", STALL_CYCLES);
      end
    end
  end

endmodule

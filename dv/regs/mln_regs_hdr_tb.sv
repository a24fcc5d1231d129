// ============================================================================
// mln_regs_hdr_tb.sv : C register header against the RTL map
// ============================================================================

module mln_regs_hdr_tb;
  import mln_pkg::*;

  // Operation and field codes, equal to the enums of mln_regs_hdr_test.c
  // verilog_format: off
  localparam int unsigned OP_READ   = 0;
  localparam int unsigned OP_WRITE  = 1;
  localparam int unsigned OP_EVENT  = 2;
  localparam int unsigned OP_STATUS = 3;
  localparam int unsigned OP_CFG    = 4;
  localparam int unsigned OP_PULSE  = 5;

  localparam int unsigned PULSE_ROLLBACK = 1;
  localparam int unsigned PULSE_RESTORE  = 2;
  localparam int unsigned PULSE_SWEEP    = 4;

  localparam int unsigned CFG_DEVICE_BASE_LO = 0;
  localparam int unsigned CFG_DEVICE_BASE_HI = 1;
  localparam int unsigned CFG_DEVICE_MASK_LO = 2;
  localparam int unsigned CFG_DEVICE_MASK_HI = 3;
  localparam int unsigned CFG_WEIGHT         = 4;
  localparam int unsigned CFG_BUCKET_DEPTH   = 8;
  localparam int unsigned CFG_REFILL_PERIOD  = 9;
  localparam int unsigned CFG_RETRY_WINDOW   = 10;
  localparam int unsigned CFG_SCRUB_INTERVAL = 11;
  localparam int unsigned CFG_HOLD           = 12;
  localparam int unsigned CFG_RESET_PULSES   = 16;

  localparam int unsigned MAX_CYCLES = 50_000;
  // verilog_format: on

  import "DPI-C" function int mln_hdr_op_count();
  import "DPI-C" function void mln_hdr_op(
    input  int          index,
    output int unsigned kind,
    output int unsigned a,
    output int unsigned b,
    output int unsigned c,
    output int unsigned d,
    output int unsigned e,
    output int unsigned f,
    output int unsigned g
  );
  import "DPI-C" function int mln_hdr_event_code(input string name);
  import "DPI-C" function int mln_hdr_event_count();
  import "DPI-C" function int mln_hdr_state_code(input string name);
  import "DPI-C" function int mln_hdr_state_count();
  import "DPI-C" function int mln_hdr_accessor_check();

  // ==========================================================================
  // Clock, reset and device under test
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
  end

  mln_apb_master_if apb (
    .clk_i (clk),
    .rst_ni(rst_n)
  );

  mln_event_t       [NUM_PAIRS-1:0][EVT_SRC_N-1:0] events;
  mln_pair_status_t [NUM_PAIRS-1:0]                status;
  logic             [NUM_PAIRS-1:0]                demoted;
  logic             [NUM_PAIRS-1:0][          3:0] tokens;
  mln_cfg_t                                        cfg;
  mln_pair_ctrl_t   [NUM_PAIRS-1:0]                pair_ctrl;
  logic             [NUM_PAIRS-1:0]                irq_error;
  logic             [NUM_PAIRS-1:0]                irq_fatal;

  mln_fault_unit dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .reset_regs_ready_i(rst_n),
    .pair_fcu_event_i  (events),
    .pair_regs_status_i(status),
    .arb_regs_demoted_i(demoted),
    .arb_regs_tokens_i (tokens),
    .regs_cfg_o        (cfg),
    .regs_pair_ctrl_o  (pair_ctrl),
    .apb_psel_i        (apb.psel),
    .apb_penable_i     (apb.penable),
    .apb_pwrite_i      (apb.pwrite),
    .apb_paddr_i       (apb.paddr),
    .apb_pwdata_i      (apb.pwdata),
    .apb_pstrb_i       (apb.pstrb),
    .apb_pprot_i       (apb.pprot),
    .apb_prdata_o      (apb.prdata),
    .apb_pready_o      (apb.pready),
    .apb_pslverr_o     (apb.pslverr),
    .irq_error_o       (irq_error),
    .irq_fatal_o       (irq_fatal)
  );

  mln_regs_binds u_binds ();

  // ==========================================================================
  // Watchdog and reset pulse count
  // ==========================================================================

  int          errors = 0;
  int unsigned cycle = 0;
  int unsigned reset_pulses[NUM_PAIRS];

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) $error("%0t: %s", $time, message);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= MAX_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", MAX_CYCLES);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PAIRS; p++) reset_pulses[p] <= 0;
    end else begin
      for (int p = 0; p < NUM_PAIRS; p++) begin
        if (pair_ctrl[p].reset_req) reset_pulses[p] <= reset_pulses[p] + 1;
      end
    end
  end

  task automatic step(input int cycles = 1);
    repeat (cycles) begin
      @(posedge clk);
      #1;
    end
  endtask

  // ==========================================================================
  // Codes against the package
  // ==========================================================================

  task automatic check_codes();
    mln_event_e      kind;
    mln_pair_state_e state;
    int              members;
    int              code;

    kind    = kind.first();
    members = 0;
    do begin
      code = mln_hdr_event_code(kind.name());
      if (code != int'(kind)) begin
        fail($sformatf("%s: header %0d, package %0d", kind.name(), code, kind));
      end
      members++;
      kind = kind.next();
    end while (kind != kind.first());
    if (members != mln_hdr_event_count()) fail("event type count differs");

    state   = state.first();
    members = 0;
    do begin
      code = mln_hdr_state_code(state.name());
      if (code != int'(state)) begin
        fail($sformatf("%s: header %0d, package %0d", state.name(), code, state));
      end
      members++;
      state = state.next();
    end while (state != state.first());
    if (members != mln_hdr_state_count()) fail("pair state count differs");

    if (mln_hdr_accessor_check() != 1) fail("MLN_REG32 does not address the register");
  endtask

  // ==========================================================================
  // Operation list from the header
  // ==========================================================================

  function automatic logic [31:0] cfg_value(input int unsigned field);
    if (field == CFG_DEVICE_BASE_LO) return cfg.device_base[31:0];
    if (field == CFG_DEVICE_BASE_HI) return 32'(cfg.device_base[39:32]);
    if (field == CFG_DEVICE_MASK_LO) return cfg.device_mask[31:0];
    if (field == CFG_DEVICE_MASK_HI) return 32'(cfg.device_mask[39:32]);
    if (field == CFG_BUCKET_DEPTH) return 32'(cfg.bucket_depth);
    if (field == CFG_REFILL_PERIOD) return 32'(cfg.refill_period);
    if (field == CFG_RETRY_WINDOW) return 32'(cfg.retry_window);
    if (field == CFG_SCRUB_INTERVAL) return 32'(cfg.scrub_interval);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (field == CFG_WEIGHT + p) return 32'(cfg.weight[p]);
      if (field == CFG_HOLD + p) return 32'(pair_ctrl[p].hold);
      if (field == CFG_RESET_PULSES + p) return reset_pulses[p];
    end
    return 32'hDEAD_0000 | field;
  endfunction

  task automatic run_operations();
    int                 total;
    int unsigned        kind;
    int unsigned        a;
    int unsigned        b;
    int unsigned        c;
    int unsigned        d;
    int unsigned        e;
    int unsigned        f;
    int unsigned        g;
    logic        [31:0] data;
    logic               error;

    total = mln_hdr_op_count();
    if (total <= 0) begin
      fail("operation list empty or too long");
      return;
    end

    for (int i = 0; i < total; i++) begin
      mln_hdr_op(i, kind, a, b, c, d, e, f, g);
      case (kind)
        OP_READ: begin
          apb.read(12'(a), data, error);
          if (((data & c) !== (b & c)) || (error !== d[0])) begin
            fail($sformatf("op %0d: %03h read %08h/%b, not %08h/%b", i, a, data, error, b, d[0]));
          end
        end
        OP_WRITE: begin
          apb.write(12'(a), b, error);
          if (error !== d[0]) begin
            fail($sformatf("op %0d: write %03h PSLVERR %b, header %b", i, a, error, d[0]));
          end
        end
        OP_EVENT: begin
          events[a][b].valid    = 1'b1;
          events[a][b].kind     = mln_event_e'(c);
          events[a][b].syndrome = 8'(d);
          events[a][b].way      = 2'(e);
          events[a][b].set      = 7'(e >> 8);
          events[a][b].addr     = {8'(g), f};
          step();
          events[a][b] = '0;
        end
        OP_STATUS: begin
          status[a].state           = mln_pair_state_e'(b);
          status[a].retry_count     = 2'(c);
          status[a].golden_unusable = d[0];
          demoted[a]                = e[0];
          tokens[a]                 = 4'(f);
          step();
        end
        OP_PULSE: begin
          status[a].rollback_started = (b & PULSE_ROLLBACK) != 0;
          status[a].restore_done     = (b & PULSE_RESTORE) != 0;
          status[a].sweep_done       = (b & PULSE_SWEEP) != 0;
          step(c);
          status[a].rollback_started = 1'b0;
          status[a].restore_done     = 1'b0;
          status[a].sweep_done       = 1'b0;
        end
        OP_CFG: begin
          if (cfg_value(a) !== b) begin
            fail($sformatf("op %0d: output %0d is %08h, header gives %08h", i, a, cfg_value(a), b));
          end
        end
        default: fail($sformatf("op %0d: unknown kind %0d", i, kind));
      endcase
    end
    $display("header: %0d operations", total);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    events  = '0;
    status  = '0;
    demoted = '0;
    tokens  = '0;
    step(3);
    rst_n = 1'b1;

    check_codes();
    run_operations();

    step(2);
    if (errors != 0) $fatal(1, "%0d check(s) failed", errors);
    $display("PASS");
    $finish;
  end

endmodule

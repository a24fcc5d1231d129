// ============================================================================
// mln_regs_tb.sv : fault unit and register block testbench
// ============================================================================

module mln_regs_tb;
  import mln_pkg::*;

  // ==========================================================================
  // Register map
  // ==========================================================================

  // Written out from the register table, independent of the RTL constants
  // verilog_format: off
  localparam logic [11:0] A_ID             = 12'h000;
  localparam logic [11:0] A_BUILD          = 12'h004;
  localparam logic [11:0] A_DEV_BASE_LO    = 12'h010;
  localparam logic [11:0] A_DEV_BASE_HI    = 12'h014;
  localparam logic [11:0] A_DEV_MASK_LO    = 12'h018;
  localparam logic [11:0] A_DEV_MASK_HI    = 12'h01C;
  localparam logic [11:0] A_ARB_WEIGHT     = 12'h020;
  localparam logic [11:0] A_BUCKET         = 12'h024;
  localparam logic [11:0] A_RETRY_WINDOW   = 12'h028;
  localparam logic [11:0] A_SCRUB_INTERVAL = 12'h02C;

  localparam logic [11:0] A_PAIR_BASE      = 12'h100;
  localparam logic [11:0] A_PAIR_STRIDE    = 12'h040;
  localparam logic [11:0] O_PAIR_CTRL      = 12'h00;
  localparam logic [11:0] O_PAIR_STATUS    = 12'h04;
  localparam logic [11:0] O_RECORD_STATUS  = 12'h08;
  localparam logic [11:0] O_RECORD_W0      = 12'h0C;
  localparam logic [11:0] O_RECORD_W1      = 12'h10;
  localparam logic [11:0] O_RECORD_W2      = 12'h14;
  localparam logic [11:0] O_RECORD_POP     = 12'h18;
  localparam logic [11:0] O_RECOVERY       = 12'h1C;
  localparam logic [11:0] O_COUNTER        = 12'h20;

  localparam logic [31:0] ID_EXPECTED      = 32'h4D4C_4E31;
  localparam logic [31:0] BUILD_EXPECTED   = 32'h0000_0040;

  localparam int unsigned PAIRS            = 4;
  localparam int unsigned SOURCES          = 5;
  localparam int unsigned QUEUE_DEPTH      = 4;

  localparam int unsigned MAX_CYCLES_DEFAULT = 400_000;
  // verilog_format: on

  function automatic logic [11:0] pair_reg(input int pair, input logic [11:0] offset);
    return A_PAIR_BASE + A_PAIR_STRIDE * 12'(pair) + offset;
  endfunction

  function automatic logic [11:0] counter_reg(input int pair, input int index);
    return pair_reg(pair, O_COUNTER + 12'(4 * index));
  endfunction

  // ==========================================================================
  // Clock, reset and device under test
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  // Reset is asserted with a falling edge, since the flops reset on the edge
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
  // Failure reporting and watchdog
  // ==========================================================================

  int errors = 0;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) begin
      $error("%0t: %s", $time, message);
    end
  endfunction

  int unsigned cycle = 0;
  int unsigned max_cycles;

  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) begin
      max_cycles = MAX_CYCLES_DEFAULT;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= max_cycles) begin
      $fatal(1, "watchdog: no end after %0d cycles", max_cycles);
    end
  end

  // ==========================================================================
  // Reference model
  // ==========================================================================

  typedef struct {
    logic [3:0]  kind;
    logic [7:0]  syndrome;
    logic [1:0]  way;
    logic [6:0]  set;
    logic [39:0] addr;
  } record_t;

  typedef enum {
    ACC_NONE,
    ACC_RO,
    ACC_RW,
    ACC_WO
  } access_e;

  logic    [39:0] m_dev_base;
  logic    [39:0] m_dev_mask;
  logic    [ 2:0] m_weight       [PAIRS];
  logic    [ 3:0] m_depth;
  logic    [15:0] m_period;
  logic    [15:0] m_retry;
  logic    [15:0] m_scrub;
  logic           m_hold         [PAIRS];
  logic           m_reset_req    [PAIRS];
  logic           m_pop_pending  [PAIRS];
  logic           m_clear_pending[PAIRS];
  record_t        m_queue        [PAIRS] [ $];
  logic    [ 7:0] m_lost         [PAIRS];
  logic    [15:0] m_counter      [PAIRS] [16];
  logic           m_fatal        [PAIRS];
  logic    [ 7:0] m_rollbacks    [PAIRS];
  logic    [ 7:0] m_restores     [PAIRS];
  logic    [15:0] m_sweeps       [PAIRS];

  // Scenario counts, so a random run can show what it reached
  int unsigned seen_pop_full_push;
  int unsigned seen_lost;
  int unsigned seen_lost_saturated;
  int unsigned seen_counter_saturated;
  int unsigned seen_clear_with_event;
  int unsigned seen_five_events;
  int unsigned seen_slverr;
  int unsigned seen_reset_req;
  int unsigned seen_record_reads;
  int unsigned seen_empty_reads;
  int unsigned seen_recovery_pulses;
  int unsigned seen_recovery_clear_with_pulse;
  int unsigned seen_recovery_reads;

  function automatic void model_reset();
    m_dev_base = 40'h00_4000_0000;
    m_dev_mask = 40'hFF_C000_0000;
    m_depth    = 4'd8;
    m_period   = 16'd256;
    m_retry    = 16'd64;
    m_scrub    = 16'd64;
    for (int p = 0; p < PAIRS; p++) begin
      m_weight[p]        = 3'd1;
      m_hold[p]          = 1'b0;
      m_reset_req[p]     = 1'b0;
      m_pop_pending[p]   = 1'b0;
      m_clear_pending[p] = 1'b0;
      m_queue[p].delete();
      m_lost[p]      = '0;
      m_fatal[p]     = 1'b0;
      m_rollbacks[p] = '0;
      m_restores[p]  = '0;
      m_sweeps[p]    = '0;
      for (int t = 0; t < 16; t++) begin
        m_counter[p][t] = '0;
      end
    end
  endfunction

  function automatic logic [31:0] w0_word(input record_t record, input int pair);
    return {6'b0, 2'(pair), 3'b0, record.set, record.way, record.syndrome, record.kind};
  endfunction

  function automatic void lookup(input logic [11:0] addr, output access_e access,
                                 output logic [31:0] value);
    access = ACC_NONE;
    value  = '0;
    case (addr)
      A_ID: begin
        access = ACC_RO;
        value  = ID_EXPECTED;
      end
      A_BUILD: begin
        access = ACC_RO;
        value  = BUILD_EXPECTED;
      end
      A_DEV_BASE_LO: begin
        access = ACC_RW;
        value  = m_dev_base[31:0];
      end
      A_DEV_BASE_HI: begin
        access = ACC_RW;
        value  = {24'b0, m_dev_base[39:32]};
      end
      A_DEV_MASK_LO: begin
        access = ACC_RW;
        value  = m_dev_mask[31:0];
      end
      A_DEV_MASK_HI: begin
        access = ACC_RW;
        value  = {24'b0, m_dev_mask[39:32]};
      end
      A_ARB_WEIGHT: begin
        access = ACC_RW;
        value  = '0;
        for (int p = 0; p < PAIRS; p++) value[4*p+:3] = m_weight[p];
      end
      A_BUCKET: begin
        access = ACC_RW;
        value  = {m_period, 12'b0, m_depth};
      end
      A_RETRY_WINDOW: begin
        access = ACC_RW;
        value  = {16'b0, m_retry};
      end
      A_SCRUB_INTERVAL: begin
        access = ACC_RW;
        value  = {16'b0, m_scrub};
      end
      default: ;
    endcase

    for (int p = 0; p < PAIRS; p++) begin
      record_t head;
      logic    has_head;
      has_head = m_queue[p].size() != 0;
      if (has_head) begin
        head = m_queue[p][0];
      end else begin
        head = '{kind: '0, syndrome: '0, way: '0, set: '0, addr: '0};
      end
      if (addr == pair_reg(p, O_PAIR_CTRL)) begin
        access = ACC_RW;
        value  = {30'b0, m_hold[p], 1'b0};
      end
      if (addr == pair_reg(p, O_PAIR_STATUS)) begin
        access = ACC_RO;
        value = {
          13'b0,
          m_fatal[p],
          has_head,
          status[p].golden_unusable,
          tokens[p],
          3'b0,
          demoted[p],
          2'b0,
          status[p].retry_count,
          1'b0,
          3'(status[p].state)
        };
      end
      if (addr == pair_reg(p, O_RECORD_STATUS)) begin
        access = ACC_RO;
        value  = {16'b0, m_lost[p], 5'b0, 3'(m_queue[p].size())};
      end
      if (addr == pair_reg(p, O_RECORD_W0)) begin
        access = ACC_RO;
        value  = has_head ? w0_word(head, p) : '0;
      end
      if (addr == pair_reg(p, O_RECORD_W1)) begin
        access = ACC_RO;
        value  = head.addr[31:0];
      end
      if (addr == pair_reg(p, O_RECORD_W2)) begin
        access = ACC_RO;
        value  = {24'b0, head.addr[39:32]};
      end
      if (addr == pair_reg(p, O_RECORD_POP)) begin
        access = ACC_WO;
        value  = '0;
      end
      if (addr == pair_reg(p, O_RECOVERY)) begin
        access = ACC_RO;
        value  = {m_sweeps[p], m_restores[p], m_rollbacks[p]};
      end
      for (int k = 0; k < 8; k++) begin
        if (addr == counter_reg(p, k)) begin
          access = ACC_RO;
          value  = {m_counter[p][2*k+1], m_counter[p][2*k]};
        end
      end
    end
  endfunction

  function automatic logic expect_error(input logic write, input logic [11:0] addr,
                                        input logic [31:0] data, input logic [3:0] strb);
    access_e        access;
    logic    [31:0] value;
    lookup(addr, access, value);
    if (access == ACC_NONE) return 1'b1;
    if (!write) return 1'b0;
    if (access == ACC_RO) return 1'b1;
    if (strb != 4'hF) return 1'b1;
    if (addr == A_ARB_WEIGHT) begin
      for (int p = 0; p < PAIRS; p++) begin
        if ((data[4*p+:3] == 3'd0) || (data[4*p+:3] > 3'd4)) return 1'b1;
      end
    end
    if ((addr == A_BUCKET) && ((data[3:0] == 4'd0) || (data[31:16] == 16'd0))) return 1'b1;
    if ((addr == A_SCRUB_INTERVAL) && (data[15:0] == 16'd0)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void model_write(input logic [11:0] addr, input logic [31:0] data);
    case (addr)
      A_DEV_BASE_LO:    m_dev_base[31:0] = data;
      A_DEV_BASE_HI:    m_dev_base[39:32] = data[7:0];
      A_DEV_MASK_LO:    m_dev_mask[31:0] = data;
      A_DEV_MASK_HI:    m_dev_mask[39:32] = data[7:0];
      A_ARB_WEIGHT: begin
        for (int p = 0; p < PAIRS; p++) begin
          m_weight[p] = data[4*p+:3];
        end
      end
      A_BUCKET: begin
        m_depth  = data[3:0];
        m_period = data[31:16];
      end
      A_RETRY_WINDOW:   m_retry = data[15:0];
      A_SCRUB_INTERVAL: m_scrub = data[15:0];
      default:          ;
    endcase
    for (int p = 0; p < PAIRS; p++) begin
      if (addr == pair_reg(p, O_PAIR_CTRL)) begin
        m_hold[p]          = data[1];
        m_reset_req[p]     = data[0];
        m_clear_pending[p] = data[2];
        if (data[0]) seen_reset_req++;
      end
      if (addr == pair_reg(p, O_RECORD_POP)) begin
        m_pop_pending[p] = 1'b1;
      end
    end
  endfunction

  function automatic void model_step();
    int unsigned event_count;

    // Commands of the previous access, pop before this cycle's events
    for (int p = 0; p < PAIRS; p++) begin
      event_count = 0;
      for (int s = 0; s < SOURCES; s++) begin
        if (events[p][s].valid && (events[p][s].kind != EVT_NONE)) event_count++;
      end
      if (m_pop_pending[p] && (m_queue[p].size() == QUEUE_DEPTH) && (event_count != 0)) begin
        seen_pop_full_push++;
      end
      if (m_clear_pending[p] && (event_count != 0)) seen_clear_with_event++;
      if (event_count == SOURCES) seen_five_events++;

      if (m_pop_pending[p] && (m_queue[p].size() != 0)) void'(m_queue[p].pop_front());
      if (m_clear_pending[p]) begin
        m_lost[p]      = '0;
        m_rollbacks[p] = '0;
        m_restores[p]  = '0;
        m_sweeps[p]    = '0;
        for (int t = 0; t < 16; t++) m_counter[p][t] = '0;
      end

      // Recovery pulses, counted after the clear
      if (status[p].rollback_started || status[p].restore_done || status[p].sweep_done) begin
        seen_recovery_pulses++;
        if (m_clear_pending[p]) seen_recovery_clear_with_pulse++;
      end
      if (status[p].rollback_started && (m_rollbacks[p] != 8'hFF)) m_rollbacks[p]++;
      if (status[p].restore_done && (m_restores[p] != 8'hFF)) m_restores[p]++;
      if (status[p].sweep_done && (m_sweeps[p] != 16'hFFFF)) m_sweeps[p]++;
      m_pop_pending[p]   = 1'b0;
      m_clear_pending[p] = 1'b0;
      m_reset_req[p]     = 1'b0;
    end

    // Events in source order
    for (int p = 0; p < PAIRS; p++) begin
      for (int s = 0; s < SOURCES; s++) begin
        if (events[p][s].valid && (events[p][s].kind != EVT_NONE)) begin
          record_t record;
          int      kind;
          kind = int'(events[p][s].kind);
          if (m_counter[p][kind] != 16'hFFFF) begin
            m_counter[p][kind]++;
            if (m_counter[p][kind] == 16'hFFFF) seen_counter_saturated++;
          end
          if (m_queue[p].size() < QUEUE_DEPTH) begin
            record.kind     = events[p][s].kind;
            record.syndrome = events[p][s].syndrome;
            record.way      = events[p][s].way;
            record.set      = events[p][s].set;
            record.addr     = events[p][s].addr;
            m_queue[p].push_back(record);
          end else begin
            seen_lost++;
            if (m_lost[p] != 8'hFF) m_lost[p]++;
            else seen_lost_saturated++;
          end
        end
      end
    end

    // APB access
    if (apb.psel && apb.penable) begin
      if (expect_error(apb.pwrite, apb.paddr, apb.pwdata, apb.pstrb)) begin
        seen_slverr++;
      end else if (apb.pwrite) begin
        model_write(apb.paddr, apb.pwdata);
      end else if ((apb.paddr >= A_PAIR_BASE) && (apb.paddr < 12'h200)
                   && (apb.paddr[5:0] == 6'h0C)) begin
        if (m_queue[apb.paddr[7:6]].size() != 0) seen_record_reads++;
        else seen_empty_reads++;
      end else if ((apb.paddr >= A_PAIR_BASE) && (apb.paddr < 12'h200)
                   && (apb.paddr[5:0] == O_RECOVERY[5:0])) begin
        seen_recovery_reads++;
      end
    end

    // Fatal interrupt, registered
    for (int p = 0; p < PAIRS; p++) begin
      m_fatal[p] = (status[p].state == PAIR_FENCED) || (status[p].state == PAIR_HELD)
                   || status[p].golden_unusable;
    end

  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      model_step();
    end
  end

  // ==========================================================================
  // Output comparison
  // ==========================================================================

  always @(negedge clk) begin
    access_e        access;
    logic    [31:0] value;
    logic           error;
    logic           in_access;
    string          where;

    if (apb.pready !== rst_n) fail($sformatf("PREADY %b, expected %b", apb.pready, rst_n));

    in_access = apb.psel && apb.penable && rst_n;
    if (in_access) begin
      lookup(apb.paddr, access, value);
      error = expect_error(apb.pwrite, apb.paddr, apb.pwdata, apb.pstrb);
      if (apb.pwrite || (access == ACC_NONE)) value = '0;
      where = $sformatf("addr %03h write %b data %08h", apb.paddr, apb.pwrite, apb.pwdata);
      if (apb.pslverr !== error) begin
        fail($sformatf("PSLVERR %b, expected %b, %s", apb.pslverr, error, where));
      end
      if (apb.prdata !== value) begin

        fail($sformatf("PRDATA %08h, expected %08h, %s", apb.prdata, value, where));
      end
    end else begin
      if (apb.pslverr !== 1'b0) fail("PSLVERR outside an access");
      if (apb.prdata !== '0) fail($sformatf("PRDATA %08h outside a read", apb.prdata));
    end

    for (int p = 0; p < PAIRS; p++) begin
      if (irq_error[p] !== (m_queue[p].size() != 0)) begin
        fail($sformatf("irq_error[%0d] %b with %0d records", p, irq_error[p], m_queue[p].size()));
      end
      if (irq_fatal[p] !== m_fatal[p]) begin
        fail($sformatf("irq_fatal[%0d] %b, expected %b", p, irq_fatal[p], m_fatal[p]));
      end
      if (pair_ctrl[p].hold !== m_hold[p]) begin
        fail($sformatf("hold[%0d] %b, expected %b", p, pair_ctrl[p].hold, m_hold[p]));
      end
      if (pair_ctrl[p].reset_req !== m_reset_req[p]) begin
        fail($sformatf("reset_req[%0d] %b", p, pair_ctrl[p].reset_req));
      end
      if (cfg.weight[p] !== m_weight[p]) fail($sformatf("weight[%0d] %0d", p, cfg.weight[p]));
    end

    if (cfg.device_base !== m_dev_base) fail($sformatf("device_base %h", cfg.device_base));
    if (cfg.device_mask !== m_dev_mask) fail($sformatf("device_mask %h", cfg.device_mask));
    if (cfg.bucket_depth !== m_depth) fail($sformatf("bucket_depth %0d", cfg.bucket_depth));
    if (cfg.refill_period !== m_period) fail($sformatf("refill_period %0d", cfg.refill_period));
    if (cfg.retry_window !== m_retry) fail($sformatf("retry_window %0d", cfg.retry_window));
    if (cfg.scrub_interval !== m_scrub) fail($sformatf("scrub_interval %0d", cfg.scrub_interval));
  end

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================

  // Every stimulus change happens one time unit after a rising edge
  task automatic step(input int cycles = 1);
    repeat (cycles) begin
      @(posedge clk);
      #1;
    end
  endtask

  function automatic void clear_events();
    for (int p = 0; p < PAIRS; p++) begin
      for (int s = 0; s < SOURCES; s++) begin
        events[p][s] = '0;
      end
    end
  endfunction

  function automatic void clear_pulses();
    for (int p = 0; p < PAIRS; p++) begin
      status[p].rollback_started = 1'b0;
      status[p].restore_done     = 1'b0;
      status[p].sweep_done       = 1'b0;
    end
  endfunction

  // Pulses held high for a number of cycles, one count per cycle
  task automatic drive_pulses(input int pair, input logic rollback, input logic restore,
                              input logic sweep, input int cycles);
    status[pair].rollback_started = rollback;
    status[pair].restore_done     = restore;
    status[pair].sweep_done       = sweep;
    step(cycles);
    clear_pulses();
  endtask

  function automatic mln_event_t make_event(input logic [3:0] kind);
    mln_event_t item;
    item.valid    = 1'b1;
    item.kind     = mln_event_e'(kind);
    item.syndrome = 8'($urandom());
    item.way      = 2'($urandom());
    item.set      = 7'($urandom());
    item.addr     = {8'($urandom()), 32'($urandom())};
    return item;
  endfunction

  task automatic apply_reset(input int cycles);
    rst_n = 1'b0;
    step(cycles);
    rst_n = 1'b1;
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data,
                           input logic expect_slverr = 1'b0);
    logic error;
    apb.write(addr, data, error);
    if (error !== expect_slverr) begin
      fail($sformatf("write %03h: PSLVERR %b, expected %b", addr, error, expect_slverr));
    end
  endtask

  task automatic check_read(input logic [11:0] addr, input logic [31:0] expected,
                            input logic slverr = 1'b0);
    logic [31:0] data;
    logic        error;
    apb.read(addr, data, error);
    if ((data !== expected) || (error !== slverr)) begin
      fail($sformatf("read %03h = %08h/%b, not %08h/%b", addr, data, error, expected, slverr));
    end
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data);
    logic error;
    apb.read(addr, data, error);
    if (error) fail($sformatf("read %03h: unexpected PSLVERR", addr));
  endtask

  // ==========================================================================
  // Reset values
  // ==========================================================================

  task automatic test_reset_values();
    check_read(A_ID, ID_EXPECTED);
    check_read(A_BUILD, BUILD_EXPECTED);
    check_read(A_DEV_BASE_LO, 32'h4000_0000);
    check_read(A_DEV_BASE_HI, 32'h0000_0000);
    check_read(A_DEV_MASK_LO, 32'hC000_0000);
    check_read(A_DEV_MASK_HI, 32'h0000_00FF);
    check_read(A_ARB_WEIGHT, 32'h0000_1111);
    check_read(A_BUCKET, 32'h0100_0008);
    check_read(A_RETRY_WINDOW, 32'h0000_0040);
    check_read(A_SCRUB_INTERVAL, 32'h0000_0040);
    for (int p = 0; p < PAIRS; p++) begin
      check_read(pair_reg(p, O_PAIR_CTRL), '0);
      check_read(pair_reg(p, O_PAIR_STATUS), '0);
      check_read(pair_reg(p, O_RECORD_STATUS), '0);
      check_read(pair_reg(p, O_RECORD_W0), '0);
      check_read(pair_reg(p, O_RECORD_W1), '0);
      check_read(pair_reg(p, O_RECORD_W2), '0);
      check_read(pair_reg(p, O_RECORD_POP), '0);
      check_read(pair_reg(p, O_RECOVERY), '0);
      for (int k = 0; k < 8; k++) check_read(counter_reg(p, k), '0);
    end
  endtask

  // ==========================================================================
  // Read and write paths
  // ==========================================================================

  task automatic test_map();
    write_reg(A_DEV_BASE_LO, 32'hDEAD_BEEF);
    write_reg(A_DEV_BASE_HI, 32'hFFFF_FFA5);
    write_reg(A_DEV_MASK_LO, 32'h1234_5678);
    write_reg(A_DEV_MASK_HI, 32'h0000_003C);
    write_reg(A_ARB_WEIGHT, 32'hFFFF_CBA9);
    write_reg(A_BUCKET, 32'hABCD_FFF5);
    write_reg(A_RETRY_WINDOW, 32'hFFFF_0000);
    write_reg(A_SCRUB_INTERVAL, 32'h8000_0001);
    check_read(A_DEV_BASE_LO, 32'hDEAD_BEEF);
    check_read(A_DEV_BASE_HI, 32'h0000_00A5);
    check_read(A_DEV_MASK_LO, 32'h1234_5678);
    check_read(A_DEV_MASK_HI, 32'h0000_003C);
    check_read(A_ARB_WEIGHT, 32'h0000_4321);
    check_read(A_BUCKET, 32'hABCD_0005);
    check_read(A_RETRY_WINDOW, 32'h0000_0000);
    check_read(A_SCRUB_INTERVAL, 32'h0000_0001);
    if (cfg.device_base !== 40'hA5_DEAD_BEEF) fail("device_base output");
    if (cfg.device_mask !== 40'h3C_1234_5678) fail("device_mask output");
    if (cfg.weight !== {3'd4, 3'd3, 3'd2, 3'd1}) fail("weight output");
    if ((cfg.bucket_depth !== 4'd5) || (cfg.refill_period !== 16'hABCD)) fail("bucket output");

    // Legal limits
    write_reg(A_ARB_WEIGHT, 32'h0000_4444);
    check_read(A_ARB_WEIGHT, 32'h0000_4444);
    write_reg(A_BUCKET, 32'hFFFF_000F);
    check_read(A_BUCKET, 32'hFFFF_000F);
    write_reg(A_BUCKET, 32'h0001_0001);
    check_read(A_BUCKET, 32'h0001_0001);
    write_reg(A_SCRUB_INTERVAL, 32'h0000_FFFF);
    check_read(A_SCRUB_INTERVAL, 32'h0000_FFFF);

    // HOLD sticks, RESET and CLR_COUNTERS read back 0
    for (int p = 0; p < PAIRS; p++) begin
      write_reg(pair_reg(p, O_PAIR_CTRL), 32'hFFFF_FFFA);
      check_read(pair_reg(p, O_PAIR_CTRL), 32'h0000_0002);
      if (pair_ctrl[p].hold !== 1'b1) fail($sformatf("hold[%0d] not set", p));
      write_reg(pair_reg(p, O_PAIR_CTRL), 32'h0000_0005);
      check_read(pair_reg(p, O_PAIR_CTRL), 32'h0000_0000);
    end
  endtask

  // ==========================================================================
  // PSLVERR cases
  // ==========================================================================

  task automatic test_errors();
    logic [11:0] unmapped [$];
    logic [11:0] read_only[$];
    logic [31:0] data;
    logic        error;
    logic        aborted;

    unmapped = '{
        12'h008,
        12'h00C,
        12'h030,
        12'h03C,
        12'h0FC,
        12'h001,
        12'h012,
        12'h11D,
        12'h15E,
        12'h19F,
        12'h1DE,
        12'h102,
        12'h121,
        12'h200,
        12'h400,
        12'hFFC
    };
    foreach (unmapped[i]) begin
      check_read(unmapped[i], '0, 1'b1);
      write_reg(unmapped[i], 32'hFFFF_FFFF, 1'b1);
    end

    read_only = '{A_ID, A_BUILD};
    for (int p = 0; p < PAIRS; p++) begin
      read_only.push_back(pair_reg(p, O_PAIR_STATUS));
      read_only.push_back(pair_reg(p, O_RECORD_STATUS));
      read_only.push_back(pair_reg(p, O_RECORD_W0));
      read_only.push_back(pair_reg(p, O_RECORD_W1));
      read_only.push_back(pair_reg(p, O_RECORD_W2));
      read_only.push_back(pair_reg(p, O_RECOVERY));
      for (int k = 0; k < 8; k++) read_only.push_back(counter_reg(p, k));
    end
    foreach (read_only[i]) write_reg(read_only[i], 32'h0000_0000, 1'b1);
    check_read(A_ID, ID_EXPECTED);

    // Partial strobes on writable registers change nothing
    write_reg(A_RETRY_WINDOW, 32'h0000_1234);
    for (int strobe = 0; strobe < 15; strobe++) begin
      apb.transfer(1'b1, A_RETRY_WINDOW, 32'h0000_5678, 4'(strobe), 3'd0, data, error, aborted);
      if (!error) fail($sformatf("strobe %h accepted", strobe));
    end
    check_read(A_RETRY_WINDOW, 32'h0000_1234);
    apb.transfer(1'b1, pair_reg(1, O_PAIR_CTRL), 32'h0000_0003, 4'h7, 3'd0, data, error, aborted);
    if (!error) fail("partial strobe on PAIR_CTRL accepted");
    if (pair_ctrl[1].hold !== 1'b0) fail("partial strobe on PAIR_CTRL wrote HOLD");

    // Illegal field values
    write_reg(A_ARB_WEIGHT, 32'h0000_2222);
    for (int p = 0; p < PAIRS; p++) begin
      write_reg(A_ARB_WEIGHT, 32'h0000_2222 & ~(32'h7 << (4 * p)), 1'b1);
      for (int weight = 5; weight < 8; weight++) begin
        write_reg(A_ARB_WEIGHT, (32'h0000_2222 & ~(32'h7 << (4 * p))) | (weight << (4 * p)), 1'b1);
      end
    end
    check_read(A_ARB_WEIGHT, 32'h0000_2222);
    write_reg(A_BUCKET, 32'h0010_0003);
    write_reg(A_BUCKET, 32'h0010_0000, 1'b1);
    write_reg(A_BUCKET, 32'h0000_0003, 1'b1);
    write_reg(A_BUCKET, 32'h0000_FFF0, 1'b1);
    check_read(A_BUCKET, 32'h0010_0003);
    write_reg(A_SCRUB_INTERVAL, 32'h0000_0100);
    write_reg(A_SCRUB_INTERVAL, 32'hFFFF_0000, 1'b1);
    check_read(A_SCRUB_INTERVAL, 32'h0000_0100);

    // Write-only register reads as zero without error
    for (int p = 0; p < PAIRS; p++) check_read(pair_reg(p, O_RECORD_POP), '0);
  endtask

  // ==========================================================================
  // Record queue and counters
  // ==========================================================================

  task automatic check_head(input int pair, input mln_event_t item, input int count,
                            input int lost);
    record_t record;
    record.kind     = item.kind;
    record.syndrome = item.syndrome;
    record.way      = item.way;
    record.set      = item.set;
    record.addr     = item.addr;
    check_read(pair_reg(pair, O_RECORD_STATUS), {16'b0, 8'(lost), 5'b0, 3'(count)});
    check_read(pair_reg(pair, O_RECORD_W0), w0_word(record, pair));
    check_read(pair_reg(pair, O_RECORD_W1), item.addr[31:0]);
    check_read(pair_reg(pair, O_RECORD_W2), {24'b0, item.addr[39:32]});
  endtask

  task automatic test_records();
    mln_event_t sent [$];
    mln_event_t item;

    // Three events in one cycle keep source order
    clear_events();
    events[2][0] = make_event(EVT_TAG_PARITY);
    events[2][2] = make_event(EVT_STORE_ERROR);
    events[2][4] = make_event(EVT_SCRUB_DATA);
    sent         = '{events[2][0], events[2][2], events[2][4]};
    step();
    clear_events();
    if (irq_error !== 4'b0100) fail("irq_error after three events on pair 2");
    for (int i = 0; i < 3; i++) begin
      check_head(2, sent[i], 3 - i, 0);
      write_reg(pair_reg(2, O_RECORD_POP), $urandom());
    end
    check_read(pair_reg(2, O_RECORD_STATUS), '0);
    check_read(pair_reg(2, O_RECORD_W0), '0);
    check_read(pair_reg(2, O_RECORD_W1), '0);
    check_read(pair_reg(2, O_RECORD_W2), '0);
    check_read(counter_reg(2, 0), 32'h0001_0000);
    check_read(counter_reg(2, 3), 32'h0001_0000);
    check_read(counter_reg(2, 6), 32'h0001_0000);
    if (irq_error !== 4'b0000) fail("irq_error after the last pop");

    // Pop on an empty queue has no effect
    write_reg(pair_reg(2, O_RECORD_POP), 0);
    check_read(pair_reg(2, O_RECORD_STATUS), '0);

    // Invalid events and EVT_NONE are ignored
    clear_events();
    events[1][0]       = make_event(EVT_NONE);
    events[1][1]       = make_event(EVT_MISMATCH);
    events[1][1].valid = 1'b0;
    step();
    clear_events();
    check_read(pair_reg(1, O_RECORD_STATUS), '0);
    check_read(counter_reg(1, 0), '0);
    check_read(counter_reg(1, 3), '0);

    // Five events into an empty queue: four kept, one lost
    sent.delete();
    for (int s = 0; s < SOURCES; s++) begin
      events[1][s] = make_event(4'(s + 1));
      sent.push_back(events[1][s]);
    end
    step();
    clear_events();
    check_head(1, sent[0], 4, 1);
    check_read(counter_reg(1, 0), 32'h0001_0000);
    check_read(counter_reg(1, 1), 32'h0001_0001);
    check_read(counter_reg(1, 2), 32'h0001_0001);

    // Pop of a full queue and five events in the cycle the pop acts
    write_reg(pair_reg(1, O_RECORD_POP), 0);
    for (int s = 0; s < SOURCES; s++) begin
      events[1][s] = make_event(EVT_LOAD_ERROR);
    end
    item = events[1][0];
    step();
    clear_events();
    check_head(1, sent[1], 4, 5);
    check_read(counter_reg(1, 4), 32'h0000_0005);
    for (int i = 2; i < 4; i++) begin
      write_reg(pair_reg(1, O_RECORD_POP), 0);
      check_head(1, sent[i], 4 - (i - 1), 5);
    end
    write_reg(pair_reg(1, O_RECORD_POP), 0);
    check_head(1, item, 1, 5);

    // Counter clear with an event in the cycle it acts
    write_reg(pair_reg(1, O_PAIR_CTRL), 32'h0000_0004);
    events[1][3] = make_event(EVT_LOAD_ERROR);
    step();
    clear_events();
    check_read(counter_reg(1, 4), 32'h0000_0001);
    check_read(counter_reg(1, 0), 32'h0000_0000);
    check_read(pair_reg(1, O_RECORD_STATUS), 32'h0000_0002);

    // Other pairs untouched
    check_read(pair_reg(0, O_RECORD_STATUS), '0);
    check_read(pair_reg(3, O_RECORD_STATUS), '0);
    check_read(counter_reg(2, 0), 32'h0001_0000);
  endtask

  // ==========================================================================
  // Interrupts
  // ==========================================================================

  task automatic test_interrupts();
    logic        expected;
    logic [31:0] status_word;
    for (int p = 0; p < PAIRS; p++) begin
      for (int state = 0; state < 8; state++) begin
        for (int golden = 0; golden < 2; golden++) begin
          status[p].state           = mln_pair_state_e'(state);
          status[p].golden_unusable = golden[0];
          status[p].retry_count     = 2'($urandom());
          demoted[p]                = 1'($urandom());
          tokens[p]                 = 4'($urandom());
          expected                  = (state == 4) || (state == 5) || (golden == 1);
          step();
          if (irq_fatal[p] !== expected) begin
            fail($sformatf("irq_fatal[%0d] at state %0d golden %0d", p, state, golden));
          end
          status_word        = '0;
          status_word[2:0]   = 3'(state);
          status_word[5:4]   = status[p].retry_count;
          status_word[8]     = demoted[p];
          status_word[15:12] = tokens[p];
          status_word[16]    = golden[0];
          status_word[18]    = expected;
          check_read(pair_reg(p, O_PAIR_STATUS), status_word);
        end
      end
      status[p] = '0;
    end
  endtask

  // ==========================================================================
  // Recovery counters
  // ==========================================================================

  function automatic logic [31:0] recovery_word(input int rollbacks, input int restores,
                                                input int sweeps);
    return {16'(sweeps), 8'(restores), 8'(rollbacks)};
  endfunction

  task automatic test_recovery();
    logic [31:0] expected[PAIRS];

    // Each field alone, with different counts on each pair
    for (int p = 0; p < PAIRS; p++) begin
      drive_pulses(p, 1'b1, 1'b0, 1'b0, p + 1);
      drive_pulses(p, 1'b0, 1'b1, 1'b0, 2 * p + 3);
      drive_pulses(p, 1'b0, 1'b0, 1'b1, 40 + p);
      expected[p] = recovery_word(p + 1, 2 * p + 3, 40 + p);
    end
    for (int p = 0; p < PAIRS; p++) check_read(pair_reg(p, O_RECOVERY), expected[p]);

    // All pulses of all pairs in one cycle
    for (int p = 0; p < PAIRS; p++) begin
      status[p].rollback_started = 1'b1;
      status[p].restore_done     = 1'b1;
      status[p].sweep_done       = 1'b1;
      expected[p]                = expected[p] + 32'h0001_0101;
    end
    step();
    clear_pulses();
    for (int p = 0; p < PAIRS; p++) check_read(pair_reg(p, O_RECOVERY), expected[p]);

    // Clear of pair 1 in the cycle of its pulses and of a pulse on pair 2
    write_reg(pair_reg(1, O_PAIR_CTRL), 32'h0000_0004);
    status[1].rollback_started = 1'b1;
    status[1].sweep_done       = 1'b1;
    status[2].restore_done     = 1'b1;
    step();
    clear_pulses();
    expected[1] = 32'h0001_0001;
    expected[2] = expected[2] + 32'h0000_0100;
    for (int p = 0; p < PAIRS; p++) check_read(pair_reg(p, O_RECOVERY), expected[p]);

    // A pair reset request and refused writes leave the counts
    write_reg(pair_reg(0, O_PAIR_CTRL), 32'h0000_0001);
    for (int p = 0; p < PAIRS; p++) begin
      write_reg(pair_reg(p, O_RECOVERY), 32'h0000_0000, 1'b1);
      write_reg(pair_reg(p, O_RECOVERY), 32'hFFFF_FFFF, 1'b1);
      check_read(pair_reg(p, O_RECOVERY), expected[p]);
    end

    // Saturation of each field on pair 3, the other pairs untouched
    drive_pulses(3, 1'b1, 1'b1, 1'b1, 300);
    check_read(pair_reg(3, O_RECOVERY), recovery_word(255, 255, 40 + 3 + 1 + 300));
    drive_pulses(3, 1'b0, 1'b0, 1'b1, 65535 - (40 + 3 + 1 + 300) - 1);
    check_read(pair_reg(3, O_RECOVERY), 32'hFFFE_FFFF);
    drive_pulses(3, 1'b1, 1'b1, 1'b1, 3);
    check_read(pair_reg(3, O_RECOVERY), 32'hFFFF_FFFF);
    for (int p = 0; p < 3; p++) check_read(pair_reg(p, O_RECOVERY), expected[p]);

    // Clear of saturated counts in the cycle of a pulse on each field
    write_reg(pair_reg(3, O_PAIR_CTRL), 32'h0000_0004);
    status[3].rollback_started = 1'b1;
    status[3].restore_done     = 1'b1;
    status[3].sweep_done       = 1'b1;
    step();
    clear_pulses();
    check_read(pair_reg(3, O_RECOVERY), 32'h0001_0101);

    // Block reset
    apply_reset(2);
    for (int p = 0; p < PAIRS; p++) check_read(pair_reg(p, O_RECOVERY), '0);
  endtask

  // ==========================================================================
  // Pair states of the rollback build
  // ==========================================================================

  typedef struct {
    logic [2:0] state;
    logic [1:0] retry;
    logic       golden;
    logic       rollback;
    logic       restore;
  } state_step_t;

  // Restore of the reset state, three rollbacks, a fourth mismatch that ends in
  // HELD, a pair reset, and a golden double-bit error in RUN that marks the
  // state unusable. Only the rollbacks of a mismatch drain pulse.
  task automatic test_pair_states();
    state_step_t steps[$];
    logic        fatal;
    logic        fatal_before;
    int          rollbacks;
    int          restores;

    steps.push_back('{3'd0, 2'd0, 1'b0, 1'b0, 1'b0});
    steps.push_back('{3'd3, 2'd0, 1'b0, 1'b0, 1'b0});
    steps.push_back('{3'd1, 2'd0, 1'b0, 1'b0, 1'b0});
    for (int retry = 0; retry < 3; retry++) begin
      steps.push_back('{3'd2, 2'(retry), 1'b0, 1'b0, 1'b0});
      steps.push_back('{3'd3, 2'(retry), 1'b0, 1'b1, 1'b0});
      steps.push_back('{3'd1, 2'(retry + 1), 1'b0, 1'b0, 1'b1});
    end
    steps.push_back('{3'd2, 2'd3, 1'b0, 1'b0, 1'b0});
    steps.push_back('{3'd4, 2'd3, 1'b0, 1'b0, 1'b0});
    steps.push_back('{3'd2, 2'd3, 1'b0, 1'b0, 1'b0});
    steps.push_back('{3'd0, 2'd0, 1'b0, 1'b0, 1'b0});
    steps.push_back('{3'd3, 2'd0, 1'b0, 1'b0, 1'b0});
    steps.push_back('{3'd1, 2'd0, 1'b0, 1'b0, 1'b0});
    steps.push_back('{3'd1, 2'd0, 1'b1, 1'b0, 1'b0});
    steps.push_back('{3'd2, 2'd0, 1'b1, 1'b0, 1'b0});
    steps.push_back('{3'd4, 2'd0, 1'b1, 1'b0, 1'b0});

    fatal      = 1'b0;
    rollbacks  = 0;
    restores   = 0;
    demoted[2] = 1'b0;
    tokens[2]  = '0;
    foreach (steps[i]) begin
      fatal_before              = fatal;
      fatal                     = (steps[i].state == 3'd4) || steps[i].golden;
      status[2].state            = mln_pair_state_e'(steps[i].state);
      status[2].retry_count      = steps[i].retry;
      status[2].golden_unusable  = steps[i].golden;
      status[2].rollback_started = steps[i].rollback;
      status[2].restore_done     = steps[i].restore;
      rollbacks += int'(steps[i].rollback);
      restores  += int'(steps[i].restore);

      // The interrupt follows the status one cycle later
      if (irq_fatal[2] !== fatal_before) fail($sformatf("step %0d: irq_fatal early", i));
      step();
      clear_pulses();
      if (irq_fatal[2] !== fatal) fail($sformatf("step %0d: irq_fatal %b", i, irq_fatal[2]));
      check_read(pair_reg(2, O_PAIR_STATUS), {13'b0, fatal, 1'b0, steps[i].golden, 4'b0, 3'b0,
                                              1'b0, 2'b0, steps[i].retry, 1'b0, steps[i].state});
      check_read(pair_reg(2, O_RECOVERY), recovery_word(rollbacks, restores, 0));
    end
    if (irq_fatal !== 4'b0100) fail($sformatf("irq_fatal %b at the end", irq_fatal));
    status[2] = '0;
  endtask

  // ==========================================================================
  // Storm on pair 0
  // ==========================================================================

  task automatic test_storm();
    logic [31:0] snapshot     [PAIRS][16];
    logic [31:0] value;
    int          storm_cycles;

    // Give the other pairs some state to keep
    clear_events();
    for (int p = 1; p < PAIRS; p++) begin
      events[p][p] = make_event(4'(p + 4));
      events[p][0] = make_event(4'(p + 10));
    end
    step();
    clear_events();

    for (int p = 1; p < PAIRS; p++) begin
      for (int k = 0; k < 8; k++) read_reg(counter_reg(p, k), snapshot[p][k]);
      read_reg(pair_reg(p, O_RECORD_STATUS), snapshot[p][8]);
      read_reg(pair_reg(p, O_RECORD_W0), snapshot[p][9]);
      read_reg(pair_reg(p, O_RECORD_W1), snapshot[p][10]);
      read_reg(pair_reg(p, O_RECORD_W2), snapshot[p][11]);
    end

    // 65535 / 5 cycles saturate the mismatch counter
    storm_cycles = 13_200;
    for (int c = 0; c < storm_cycles; c++) begin
      for (int s = 0; s < SOURCES; s++) events[0][s] = make_event(EVT_MISMATCH);
      if (c == 100) begin
        fork
          write_reg(pair_reg(0, O_RECORD_POP), 0);
        join_none
      end
      step();
    end
    clear_events();

    check_read(counter_reg(0, 3), 32'h0000_FFFF);
    check_read(pair_reg(0, O_RECORD_STATUS), 32'h0000_FF04);
    for (int p = 1; p < PAIRS; p++) begin
      for (int k = 0; k < 8; k++) check_read(counter_reg(p, k), snapshot[p][k]);
      check_read(pair_reg(p, O_RECORD_STATUS), snapshot[p][8]);
      check_read(pair_reg(p, O_RECORD_W0), snapshot[p][9]);
      check_read(pair_reg(p, O_RECORD_W1), snapshot[p][10]);
      check_read(pair_reg(p, O_RECORD_W2), snapshot[p][11]);
    end
    read_reg(pair_reg(1, O_RECORD_STATUS), value);
    if (value !== 32'h0000_0002) fail($sformatf("pair 1 record status %08h", value));

    // Clear brings pair 0 back to zero and keeps its records
    write_reg(pair_reg(0, O_PAIR_CTRL), 32'h0000_0004);
    check_read(counter_reg(0, 3), '0);
    check_read(pair_reg(0, O_RECORD_STATUS), 32'h0000_0004);
  endtask

  // ==========================================================================
  // Reset in mid-traffic
  // ==========================================================================

  task automatic test_reset_traffic();
    logic [31:0] data;
    logic        error;
    logic        aborted;

    write_reg(A_RETRY_WINDOW, 32'h0000_0777);
    for (int s = 0; s < SOURCES; s++) events[3][s] = make_event(EVT_FILL_ERROR);
    step();
    fork
      apb.transfer(1'b1, A_RETRY_WINDOW, 32'h0000_0999, 4'hF, 3'd0, data, error, aborted);
      begin
        // Reset lands in the access phase of the write
        step();
        rst_n = 1'b0;
        step();
        if (apb.pready !== 1'b0) fail("PREADY high in reset");
        if (irq_error !== '0) fail("irq_error high in reset");
        step(2);
        clear_events();
        rst_n = 1'b1;
      end
    join
    if (!aborted) fail("transfer across reset was not cut off");

    // An access that starts in the first cycle after reset
    check_read(A_RETRY_WINDOW, 32'h0000_0040);
    check_read(pair_reg(3, O_RECORD_STATUS), '0);
    check_read(counter_reg(3, 2), '0);
    if (cfg.retry_window !== 16'd64) fail("retry_window after reset");
  endtask

  // A read whose access phase is held through a block reset by a requester
  // that is not reset with the block. It completes in the first cycle after
  // the reset and reads the reset value.
  task automatic test_reset_held_read();
    apb.psel    = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite  = 1'b0;
    apb.paddr   = A_ARB_WEIGHT;
    apb.pstrb   = '0;
    step();
    apb.penable = 1'b1;
    rst_n       = 1'b0;
    step(3);
    rst_n = 1'b1;
    forever begin
      @(negedge clk);
      if (apb.pready) break;
      @(posedge clk);
      #1;
    end
    if ((apb.prdata !== 32'h0000_1111) || (apb.pslverr !== 1'b0)) begin
      fail($sformatf("read of ARB_WEIGHT held through reset = %08h/%b, not 00001111/0",
                     apb.prdata, apb.pslverr));
    end
    @(posedge clk);
    #1;
    apb.psel    = 1'b0;
    apb.penable = 1'b0;
    check_read(A_ARB_WEIGHT, 32'h0000_1111);
  endtask

  // ==========================================================================
  // Random traffic
  // ==========================================================================

  logic random_running;

  // The event rate changes every 512 cycles, so queues both fill and drain
  task automatic random_events(input int max_permille);
    int permille;
    int phase_cycles;
    int rates        [4];
    rates        = '{2, 10, 50, max_permille};
    phase_cycles = 0;
    permille     = max_permille;
    while (random_running) begin
      if (phase_cycles == 0) begin
        permille     = rates[$urandom_range(3)];
        phase_cycles = 512;
      end
      phase_cycles--;
      clear_events();
      for (int p = 0; p < PAIRS; p++) begin
        if ($urandom_range(999) < permille) begin
          int burst;
          burst = $urandom_range(9);
          for (int s = 0; s < SOURCES; s++) begin
            if ((burst >= 7) || ($urandom_range(2) == 0)) begin
              events[p][s] = make_event(4'($urandom()));
              if ($urandom_range(15) == 0) events[p][s].valid = 1'b0;
            end
          end
        end
      end
      for (int p = 0; p < PAIRS; p++) begin
        status[p].rollback_started = ($urandom_range(15) == 0);
        status[p].restore_done     = ($urandom_range(15) == 0);
        status[p].sweep_done       = ($urandom_range(3) == 0);
      end
      if ($urandom_range(19) == 0) begin
        int p;
        p                         = $urandom_range(PAIRS - 1);
        status[p].state           = mln_pair_state_e'($urandom_range(5));
        status[p].retry_count     = 2'($urandom());
        status[p].golden_unusable = ($urandom_range(7) == 0);
        demoted[p]                = 1'($urandom());
        tokens[p]                 = 4'($urandom());
      end
      step();
    end
    clear_events();
    clear_pulses();
  endtask

  function automatic logic [11:0] random_address();
    int choice;
    int pair;
    choice = $urandom_range(99);
    pair   = $urandom_range(PAIRS - 1);
    if (choice < 20) begin
      return pair_reg(pair, O_RECORD_STATUS + 12'(4 * $urandom_range(3)));
    end else if (choice < 40) begin
      return pair_reg(pair, O_RECORD_POP);
    end else if (choice < 52) begin
      return pair_reg(pair, O_PAIR_CTRL);
    end else if (choice < 56) begin
      return pair_reg(pair, O_PAIR_STATUS);
    end else if (choice < 60) begin
      return pair_reg(pair, O_RECOVERY);
    end else if (choice < 72) begin
      return counter_reg(pair, $urandom_range(7));
    end else if (choice < 92) begin
      return 12'(4 * $urandom_range(11));
    end else if (choice < 96) begin
      return pair_reg(pair, 12'($urandom_range(63)));
    end
    return 12'($urandom());
  endfunction

  function automatic logic [31:0] random_data(input logic [11:0] addr);
    logic [31:0] data;
    data = $urandom();
    if ($urandom_range(9) == 0) return data;
    case (addr)
      A_ARB_WEIGHT: begin
        for (int p = 0; p < PAIRS; p++) data[4*p+:3] = 3'($urandom_range(1, 4));
      end
      A_BUCKET: begin
        if (data[3:0] == 0) data[3:0] = 4'd1;
        if (data[31:16] == 0) data[31:16] = 16'd1;
      end
      A_SCRUB_INTERVAL: begin
        if (data[15:0] == 0) data[15:0] = 16'd2;
      end
      default: begin
        if (addr[5:0] == 6'h00) data[2] = ($urandom_range(1) == 0);
      end
    endcase
    return data;
  endfunction

  task automatic test_random(input int transfers, input int event_permille);
    seen_pop_full_push             = 0;
    seen_lost                      = 0;
    seen_lost_saturated            = 0;
    seen_counter_saturated         = 0;
    seen_clear_with_event          = 0;
    seen_five_events               = 0;
    seen_slverr                    = 0;
    seen_reset_req                 = 0;
    seen_record_reads              = 0;
    seen_empty_reads               = 0;
    seen_recovery_pulses           = 0;
    seen_recovery_reads            = 0;
    seen_recovery_clear_with_pulse = 0;
    random_running                 = 1'b1;
    fork
      random_events(event_permille);
      begin
        for (int i = 0; i < transfers; i++) begin
          logic [11:0] addr;
          logic [31:0] data;
          logic [31:0] rdata;
          logic        write;
          logic [ 3:0] strobe;
          logic        error;
          logic        aborted;
          addr   = random_address();
          write  = 1'($urandom_range(1));
          data   = random_data(addr);
          strobe = ($urandom_range(19) == 0) ? 4'($urandom()) : 4'hF;
          if ((addr >= A_PAIR_BASE) && (addr[5:0] == O_RECORD_POP[5:0])) begin
            write = ($urandom_range(3) != 0);
          end
          apb.transfer(write, addr, data, strobe, 3'($urandom()), rdata, error, aborted);
          if ($urandom_range(3) == 0) step($urandom_range(3));
        end
        random_running = 1'b0;
      end
    join
    step();

    // Every register once more against the model
    for (int a = 0; a < 12'h200; a += 4) begin
      logic [31:0] data;
      logic        error;
      apb.read(12'(a), data, error);
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    string test_name;
    int    transfers;
    int    event_permille;

    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    if (!$value$plusargs("transfers=%d", transfers)) transfers = 6000;
    if (!$value$plusargs("event_permille=%d", event_permille)) event_permille = 300;
    case (test_name)
      "all", "reset_values", "map", "errors", "records", "interrupts", "recovery", "pair_states",
      "reset_traffic", "reset_held_read", "storm", "random": ;
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    clear_events();
    status         = '0;
    demoted        = '0;
    tokens         = '0;
    random_running = 1'b0;

    step(3);
    rst_n = 1'b1;

    if ((test_name == "all") || (test_name == "reset_values")) begin
      test_reset_values();
      apply_reset(2);
    end
    if ((test_name == "all") || (test_name == "map")) begin
      test_map();
      apply_reset(2);
    end
    if ((test_name == "all") || (test_name == "errors")) begin
      test_errors();
      apply_reset(2);
    end
    if ((test_name == "all") || (test_name == "records")) begin
      test_records();
      apply_reset(2);
    end
    if ((test_name == "all") || (test_name == "interrupts")) begin
      test_interrupts();
      apply_reset(2);
    end
    if ((test_name == "all") || (test_name == "recovery")) begin
      test_recovery();
      apply_reset(2);
    end
    if ((test_name == "all") || (test_name == "pair_states")) begin
      test_pair_states();
      apply_reset(2);
    end
    if ((test_name == "all") || (test_name == "reset_traffic")) begin
      test_reset_traffic();
      apply_reset(2);
    end
    if ((test_name == "all") || (test_name == "reset_held_read")) begin
      test_reset_held_read();
      apply_reset(2);
    end
    if ((test_name == "all") || (test_name == "storm")) begin
      test_storm();
      apply_reset(2);
    end
    if ((test_name == "all") || (test_name == "random")) begin
      test_random(transfers, event_permille);
      $display("random: %0d pop+push on a full queue, %0d lost, %0d lost saturated",
               seen_pop_full_push, seen_lost, seen_lost_saturated);
      $display("random: %0d clears with events, %0d five-event cycles, %0d PSLVERR",
               seen_clear_with_event, seen_five_events, seen_slverr);
      $display("random: %0d pair resets, %0d record reads, %0d on an empty queue", seen_reset_req,
               seen_record_reads, seen_empty_reads);
      $display("random: %0d recovery pulse cycles, %0d with a clear, %0d recovery reads",
               seen_recovery_pulses, seen_recovery_clear_with_pulse, seen_recovery_reads);
      if ((seen_pop_full_push == 0) || (seen_lost == 0) || (seen_clear_with_event == 0)
          || (seen_five_events == 0) || (seen_slverr == 0) || (seen_reset_req == 0)
          || (seen_record_reads == 0) || (seen_empty_reads == 0)
          || (seen_recovery_clear_with_pulse == 0) || (seen_recovery_reads == 0)) begin
        fail("random traffic missed a scenario");
      end
    end

    step(2);
    if (errors != 0) begin
      $fatal(1, "%0d check(s) failed", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule

// ============================================================================
// test_apb_reset.svh : APB accesses in the cycles around a block reset
// ============================================================================

// verilog_format: off
localparam int unsigned       APB_RESET_ROUND        = 100;
localparam int unsigned       APB_RESET_ROUNDS       = 4;
localparam int unsigned       APB_RESET_HOLD_CYCLES  = 120;
localparam int unsigned       APB_RESET_SWEEP        = 160;

// Release after the write that clears HOLD in access phase a
localparam int unsigned       APB_RELEASE_BASE       = 2;
localparam int unsigned       APB_RELEASE_FIRST      = 85;
localparam int unsigned       APB_RELEASE_LAST       = 87;
// verilog_format: on

// ============================================================================
// Register model
// ============================================================================

// Monitor state
bit              apb_monitor_on;
int unsigned     apb_reset_age;
longint unsigned apb_cycle0;
int unsigned     apb_idle_checked;
int unsigned     apb_write_checked;
int unsigned     apb_ready_low;
bit              apb_running        [NUM_PAIRS];
longint unsigned apb_release        [NUM_PAIRS];

typedef struct {
  logic [31:0] mask;
  logic [31:0] reset;
  bit          writable;
} apb_reg_t;

logic [31:0] apb_model      [bit [APB_ADDR_W-1:0]];
logic        apb_model_hold [NUM_PAIRS];

function automatic apb_reg_t apb_reg(logic [31:0] mask, logic [31:0] reset, bit writable);
  return '{mask: mask, reset: reset, writable: writable};
endfunction

// Global registers of the map, with their writable bits
function automatic bit apb_global(logic [APB_ADDR_W-1:0] addr, output apb_reg_t info);
  // verilog_format: off
  case (addr)
    REG_ID:             info = apb_reg(32'hFFFF_FFFF, ID_VALUE,                        1'b0);
    REG_BUILD:          info = apb_reg(32'hFFFF_FFFF, BUILD_VALUE,                     1'b0);
    REG_DEV_BASE_LO:    info = apb_reg(32'hFFFF_FFFF, DEVICE_BASE_RESET[31:0],         1'b1);
    REG_DEV_BASE_HI:    info = apb_reg(32'h0000_00FF, 32'(DEVICE_BASE_RESET[39:32]),   1'b1);
    REG_DEV_MASK_LO:    info = apb_reg(32'hFFFF_FFFF, DEVICE_MASK_RESET[31:0],         1'b1);
    REG_DEV_MASK_HI:    info = apb_reg(32'h0000_00FF, 32'(DEVICE_MASK_RESET[39:32]),   1'b1);
    REG_ARB_WEIGHT:     info = apb_reg(32'h0000_7777, 32'h0000_1111,                   1'b1);
    REG_BUCKET:         info = apb_reg(32'hFFFF_000F, 32'h0100_0008,                   1'b1);
    REG_RETRY_WINDOW:   info = apb_reg(32'h0000_FFFF, 32'h0000_0040,                   1'b1);
    REG_SCRUB_INTERVAL: info = apb_reg(32'h0000_FFFF, 32'h0000_0040,                   1'b1);
    default:            return 1'b0;
  endcase
  // verilog_format: on
  return 1'b1;
endfunction

function automatic void apb_model_reset();
  apb_reg_t info;
  apb_model.delete();
  for (int offset = 0; offset < 'h40; offset += 4) begin
    if (apb_global(APB_ADDR_W'(offset), info)) apb_model[APB_ADDR_W'(offset)] = info.reset;
  end
  for (int p = 0; p < NUM_PAIRS; p++) apb_model_hold[p] = 1'b0;
endfunction

// A write carries an illegal field value
function automatic bit apb_illegal(logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
  case (addr)
    REG_ARB_WEIGHT: begin
      for (int p = 0; p < NUM_PAIRS; p++) begin
        if (!(data[4*p+:3] inside {[3'd1 : 3'd4]})) return 1'b1;
      end
      return 1'b0;
    end
    REG_BUCKET:         return data[3:0] == 4'd0 || data[31:16] == 16'd0;
    REG_SCRUB_INTERVAL: return data[15:0] == 16'd0;
    default:            return 1'b0;
  endcase
endfunction

// PAIR_STATUS of a pair with no event, which holds D tokens: RUN exactly
// while its main core is out of reset, RESET while HOLD is set or in the
// first 16 cycles. Other cycles are not known to the model.
function automatic bit apb_status(int unsigned pair, longint unsigned completed,
                                  output logic [31:0] status);
  status = {16'h0, apb_model[REG_BUCKET][3:0], 9'h0, apb_running[pair] ? PAIR_RUN : PAIR_RESET};
  return apb_running[pair] || apb_model_hold[pair] || completed < apb_cycle0 + PAIR_RESET_CYCLES;
endfunction

// Expected PSLVERR and read data of an access completed in cycle
// completed, and the model after it. Only the bits set in care are
// compared. The sweep count in RECOVERY runs in every pair state of the
// scrubber builds and is not modelled.
function automatic void apb_expect(bit write, logic [APB_ADDR_W-1:0] addr, logic [31:0] data,
                                   logic [3:0] strb, longint unsigned completed, output bit slverr,
                                   output logic [31:0] rdata, output logic [31:0] care);
  apb_reg_t    info;
  int unsigned pair;
  int unsigned offset;
  slverr = 1'b0;
  rdata  = '0;
  care   = '1;
  pair   = (32'(addr) - 32'(REG_PAIR_BASE)) / 32'(REG_PAIR_STRIDE);
  offset = (32'(addr) - 32'(REG_PAIR_BASE)) % 32'(REG_PAIR_STRIDE);

  if (addr[1:0] != 2'b00 || (write && strb != 4'hF)) begin
    slverr = 1'b1;
  end else if (apb_global(addr, info)) begin
    if (!write) rdata = apb_model[addr];
    else if (!info.writable || apb_illegal(addr, data)) slverr = 1'b1;
    else apb_model[addr] = data & info.mask;
  end else if (addr >= REG_PAIR_BASE && pair < NUM_PAIRS) begin
    case (APB_ADDR_W'(offset))
      PAIR_CTRL: begin
        if (!write) rdata = {30'h0, apb_model_hold[pair], 1'b0};
        else apb_model_hold[pair] = data[1];
      end
      PAIR_STATUS: begin
        if (write) slverr = 1'b1;
        else if (!apb_status(pair, completed, rdata)) care = '0;
      end
      PAIR_RECOVERY: begin
        if (write) slverr = 1'b1;
        else if (SCRUBBER_EN) care = 32'h0000_FFFF;
      end
      RECORD_POP: ;
      default: if (write) slverr = 1'b1;
    endcase
  end else begin
    slverr = 1'b1;
  end
endfunction

// ============================================================================
// Monitor
// ============================================================================

// PREADY follows the reset synchronizer: low in reset, high in every other
// cycle. PRDATA is zero outside a read access phase and on a failed read.
always @(posedge clk) begin
  if (apb_monitor_on) begin
    bit in_reset;
    bit read_access;
    if (rst_n !== 1'b1) apb_reset_age = 0;
    else if (apb_reset_age < 1000) apb_reset_age++;
    in_reset = apb_reset_age <= 2;
    if (apb_reset_age == 3) apb_cycle0 = cycle;

    if (apb_pready !== !in_reset) begin
      fail($sformatf("PREADY %b in cycle %0d, %s", apb_pready, cycle,
                     in_reset ? "in reset" : "out of reset"));
    end
    if (in_reset) apb_ready_low++;

    read_access = apb_psel === 1'b1 && apb_penable === 1'b1 && apb_pwrite === 1'b0;
    if (!read_access && apb_prdata !== '0) begin
      fail($sformatf("PRDATA %h in cycle %0d outside a read access phase (%b%b%b)", apb_prdata,
                     cycle, apb_psel, apb_penable, apb_pwrite));
    end
    if (!read_access && !in_reset) begin
      if (apb_psel === 1'b1 && apb_pwrite === 1'b1) apb_write_checked++;
      else apb_idle_checked++;
    end
    if (read_access && apb_pready === 1'b1 && apb_pslverr === 1'b1 && apb_prdata !== '0) begin
      fail($sformatf("PRDATA %h on a read of %h that ends with PSLVERR", apb_prdata, apb_paddr));
    end

    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (dcls_core[p][ROLE_MAIN].rst_n !== 1'b1) begin
        apb_running[p] = 1'b0;
      end else if (!apb_running[p]) begin
        apb_running[p] = 1'b1;
        apb_release[p] = cycle;
      end
    end
  end
end

// ============================================================================
// Accesses
// ============================================================================

// One access against the model. The wait states are checked when waits is
// not negative, and the access phase is returned in completed. The cycle
// counter still holds the access phase when the transfer returns, and the
// model reads the monitor a moment later, once it has sampled that edge.
// The next setup phase still falls in the cycle after the access phase.
task automatic apb_check(bit write, logic [APB_ADDR_W-1:0] addr, logic [31:0] data = '0,
                         logic [3:0] strb = 4'hF, bit at_once = 1'b1, int waits = 0,
                         output longint unsigned completed);
  logic [31:0] rdata;
  logic        slverr;
  logic [31:0] expected_data;
  bit          expected_error;
  logic [31:0] care;

  u_apb.transfer(write, addr, data, write ? strb : 4'h0, rdata, slverr, at_once);
  completed = cycle;
  #(HALF_PERIOD * 0.2);
  apb_expect(write, addr, data, strb, completed, expected_error, expected_data, care);
  if (slverr !== expected_error || (!write && (rdata & care) !== (expected_data & care))) begin
    fail($sformatf("APB %s %h data %h strb %h, cycle %0d after the reset: PSLVERR %b data %h",
                   write ? "write" : "read", addr, data, strb, completed - apb_cycle0, slverr,
                   rdata));
    fail($sformatf("expected PSLVERR %b data %h under mask %h", expected_error, expected_data,
                   care));
  end
  if (waits >= 0 && u_apb.wait_states != waits) begin
    fail($sformatf("APB %s %h: %0d wait states, expected %0d", write ? "write" : "read", addr,
                   u_apb.wait_states, waits));
  end
endtask

task automatic apb_read(logic [APB_ADDR_W-1:0] addr, bit at_once = 1'b1, int waits = 0);
  longint unsigned completed;
  apb_check(1'b0, addr, '0, 4'h0, at_once, waits, completed);
endtask

task automatic apb_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF,
                         bit at_once = 1'b1, int waits = 0);
  longint unsigned completed;
  apb_check(1'b1, addr, data, strb, at_once, waits, completed);
endtask

// Every register of the map once, back to back
task automatic apb_read_map();
  for (int offset = 0; offset < 'h40; offset += 4) apb_read(APB_ADDR_W'(offset));
  for (int p = 0; p < NUM_PAIRS; p++) begin
    for (int offset = 0; offset < 'h40; offset += 4) apb_read(pair_reg(p, APB_ADDR_W'(offset)));
  end
endtask

// Random accesses back to back, legal and illegal, reads and writes. Writes
// go to the global registers and to PAIR_CTRL with RESET clear.
task automatic apb_sweep(int unsigned count);
  logic [APB_ADDR_W-1:0] targets[] = '{
      REG_DEV_BASE_LO, REG_DEV_BASE_HI, REG_DEV_MASK_LO, REG_DEV_MASK_HI, REG_ARB_WEIGHT,
      REG_BUCKET, REG_RETRY_WINDOW, REG_SCRUB_INTERVAL, REG_ID, REG_BUILD
  };
  for (int unsigned i = 0; i < count; i++) begin
    logic [APB_ADDR_W-1:0] addr;
    logic [          31:0] data;
    logic [           3:0] strb;
    int unsigned           pick;
    pick = rng.below(10);
    data = rng.next();
    strb = rng.chance(85) ? 4'hF : 4'(rng.below(15));
    if (pick < 3) begin
      // Global register, mostly with legal field values
      addr = targets[rng.below(targets.size())];
      if (addr == REG_ARB_WEIGHT && rng.chance(70)) begin
        for (int p = 0; p < NUM_PAIRS; p++) data[4*p+:3] = 3'(rng.range(1, 4));
      end
      if (addr inside {REG_BUCKET, REG_SCRUB_INTERVAL} && rng.chance(70)) data |= 32'h0001_0001;
      apb_write(addr, data, strb);
    end else if (pick < 4) begin
      // HOLD stays set, so the pairs stay in RESET
      apb_write(pair_reg(rng.below(NUM_PAIRS), PAIR_CTRL), (data & ~32'h7) | CTRL_HOLD, strb);
    end else if (pick < 5) begin
      // Read-only or write-only pair registers
      apb_write(pair_reg(rng.below(NUM_PAIRS), APB_ADDR_W'(4 * rng.range(1, 15))), data, strb);
    end else if (pick < 6) begin
      // Unmapped or misaligned
      if (rng.chance(50)) addr = APB_ADDR_W'(rng.range('h200, 'hFFF));
      else if (rng.chance(50)) addr = APB_ADDR_W'(rng.range('h30, 'hFF));
      else addr = APB_ADDR_W'(rng.range(8, 15));
      if (rng.chance(50)) apb_write(addr, data, strb);
      else apb_read(addr);
    end else if (pick < 8) begin
      apb_read(APB_ADDR_W'(4 * rng.below('h10)));
    end else begin
      apb_read(pair_reg(rng.below(NUM_PAIRS), APB_ADDR_W'(4 * rng.below('h10))));
    end
  end
endtask

// Back to the reset values, back to back
task automatic apb_restore_globals();
  for (int offset = 'h10; offset < 'h30; offset += 4) begin
    apb_reg_t info;
    void'(apb_global(APB_ADDR_W'(offset), info));
    apb_write(APB_ADDR_W'(offset), info.reset);
  end
endtask

// A block reset asserted in the access phase of a transfer, which completes
// in the first cycle out of reset
task automatic apb_reset_in_access(bit write, logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
  longint unsigned completed;
  @(posedge clk);
  fork
    begin
      apb_check(write, addr, data, 4'hF, 1'b1, -1, completed);
      if (completed != apb_cycle0) begin
        fail($sformatf("APB %s held through the reset completed %0d cycles after it",
                       write ? "write" : "read", completed - apb_cycle0));
      end
    end
    begin
      // Setup phase now, access phase from the next edge
      @(posedge clk);
      #(HALF_PERIOD * 0.6);
      rst_n = 1'b0;
      #(HALF_PERIOD * 0.1);
      if (apb_pready !== 1'b0 || apb_prdata !== '0 || apb_pslverr !== 1'b0) begin
        fail($sformatf("APB outputs just after the reset assertion: PREADY %b PRDATA %h PSLVERR %b",
                       apb_pready, apb_prdata, apb_pslverr));
      end
      apb_model_reset();
      memory.reload();
      repeat (rng.range(3, 12)) @(posedge clk);
      #(HALF_PERIOD * 0.4);
      rst_n = 1'b1;
    end
  join
endtask

// Releases of every pair after the writes that clear HOLD
task automatic apb_release_pairs();
  longint unsigned cleared[NUM_PAIRS];
  for (int p = 0; p < NUM_PAIRS; p++) begin
    longint unsigned completed;
    apb_check(1'b1, pair_reg(p, PAIR_CTRL), 32'h0, 4'hF, 1'b1, 0, completed);
    cleared[p] = completed;
  end
  wait_cycles(APB_RELEASE_LAST + 4);
  for (int p = 0; p < NUM_PAIRS; p++) begin
    longint unsigned delay;
    delay = apb_release[p] - cleared[p];
    if (!apb_running[p] || (ROLLBACK_EN ? (delay < APB_RELEASE_FIRST || delay > APB_RELEASE_LAST) :
                                          delay != APB_RELEASE_BASE)) begin
      fail($sformatf("pair %0d: released %0d cycles after the write that cleared HOLD (running %b)",
                     p, delay, apb_running[p]));
    end
  end
endtask

// ============================================================================
// Test
// ============================================================================

task automatic test_apb_reset();
  mln_tb_program   programs_h[NUM_PAIRS];
  int unsigned     unused    [$];
  longint unsigned completed;

  for (int p = 0; p < NUM_PAIRS; p++) begin
    programs_h[p] = contention_program(p, $sformatf("apb_reset_%0d", p), APB_RESET_ROUND,
                                       APB_RESET_ROUNDS, unused);
    assign_program(p, programs_h[p].name);
  end
  randomize_traffic();
  apb_monitor_on = 1'b1;

  // Access phase in the last reset cycle: one wait state. HOLD is written
  // back to back in the RESET cycles that follow, so no pair leaves RESET.
  block_reset();
  apb_model_reset();
  apb_read(REG_ID, 1'b1, 1);
  for (int p = 0; p < NUM_PAIRS; p++) apb_write(pair_reg(p, PAIR_CTRL), CTRL_HOLD);
  apb_read_map();
  apb_sweep(APB_RESET_SWEEP);
  wait_cycles(APB_RESET_HOLD_CYCLES);
  for (int p = 0; p < NUM_PAIRS; p++) begin
    if (apb_running[p]) fail($sformatf("pair %0d left RESET with HOLD set", p));
    apb_read(pair_reg(p, PAIR_STATUS));
    apb_read(pair_reg(p, PAIR_CTRL));
  end
  apb_restore_globals();
  apb_release_pairs();
  for (int p = 0; p < NUM_PAIRS; p++) apb_read(pair_reg(p, PAIR_STATUS));

  // Setup phase in the last reset cycle: the write acts at once, and the
  // illegal accesses behind it change nothing
  wait_cycles(rng.range(50, 400));
  block_reset(rng.range(3, 12));
  apb_model_reset();
  apb_check(1'b1, REG_ARB_WEIGHT, 32'h0000_2341, 4'hF, 1'b0, 0, completed);
  if (completed != apb_cycle0) begin
    fail($sformatf("first access completed %0d cycles after the reset", completed - apb_cycle0));
  end
  apb_read(REG_ARB_WEIGHT);
  apb_read(pair_reg(rng.below(NUM_PAIRS), PAIR_STATUS));
  apb_write(REG_ID, 32'h0);
  apb_write(REG_ARB_WEIGHT, 32'h0000_0341);
  apb_write(REG_ARB_WEIGHT, 32'h0000_1111, 4'h3);
  apb_read(REG_ARB_WEIGHT);
  apb_read(12'h008);
  apb_read(12'h011);
  apb_write(REG_ARB_WEIGHT, 32'h0000_1111);
  apb_read_map();

  // Setup phase in the first cycle out of reset
  wait_cycles(rng.range(50, 400));
  block_reset(rng.range(3, 12));
  apb_model_reset();
  @(posedge clk);
  apb_check(1'b0, REG_BUCKET, '0, 4'h0, 1'b0, 0, completed);
  if (completed != apb_cycle0 + 1) begin
    fail($sformatf("access set up in the first cycle out of reset completed in cycle %0d",
                   completed - apb_cycle0));
  end
  apb_write(REG_BUCKET, 32'h0100_000F);
  apb_read(REG_BUCKET);
  apb_write(REG_BUCKET, 32'h0000_0008);
  apb_write(REG_BUCKET, 32'h0100_0008);
  apb_read(REG_BUCKET);

  // Block resets in mid-traffic, asserted in the access phase of a read and
  // of a write. The read returns the reset value, and the write acts.
  wait_cycles(rng.range(300, 600));
  apb_write(REG_ARB_WEIGHT, 32'h0000_1234, 4'hF, 1'b0);
  wait_cycles(rng.range(100, 300));
  apb_reset_in_access(1'b0, REG_ARB_WEIGHT, '0);
  apb_read(REG_ARB_WEIGHT);
  wait_cycles(rng.range(300, 600));
  apb_reset_in_access(1'b1, REG_ARB_WEIGHT, 32'h0000_2222);
  apb_read(REG_ARB_WEIGHT);
  apb_write(REG_ARB_WEIGHT, 32'h0000_1111);

  wait_programs();
  apb_monitor_on = 1'b0;
  $display("apb_reset: %0d cycles with PREADY low in reset, PRDATA zero in %0d idle or setup cycles and %0d write cycles",
           apb_ready_low, apb_idle_checked, apb_write_checked);
  for (int p = 0; p < NUM_PAIRS; p++) check_no_events(p);
  check_reset_registers();
endtask

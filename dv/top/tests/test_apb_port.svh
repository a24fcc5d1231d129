// ============================================================================
// test_apb_port.svh : APB4 port against a register map model
// ============================================================================

// ============================================================================
// Settings
// ============================================================================

// verilog_format: off
localparam int unsigned     PORT_RESET_CYCLES   = 16;
localparam int unsigned     PORT_INIT_BLOCK     = 65;
localparam int unsigned     PORT_INIT_PAIR      = 66;
localparam int unsigned     PORT_RESTORE_FIRST  = 83;
localparam int unsigned     PORT_RESTORE_LAST   = 85;
localparam int unsigned     PORT_RETRY_LIMIT    = 3;
localparam int unsigned     PORT_DEPTH          = 4;
localparam int unsigned     PORT_LOST_MAX       = 255;
localparam int unsigned     PORT_COUNT_MAX      = 65535;
localparam int unsigned     PORT_EVENT_TYPES    = 16;

// State codes of PAIR_STATUS
localparam logic [2:0]      PS_RESET            = 3'd0;
localparam logic [2:0]      PS_RUN              = 3'd1;
localparam logic [2:0]      PS_DRAIN            = 3'd2;
localparam logic [2:0]      PS_RESTORE          = 3'd3;
localparam logic [2:0]      PS_HELD             = 3'd4;
localparam logic [2:0]      PS_FENCED           = 3'd5;

localparam int unsigned     PORT_EVT_MISMATCH   = 6;
localparam int unsigned     PORT_EVT_HELD       = 11;

localparam longint unsigned PORT_NEVER          = 64'hFFFF_FFFF_FFFF_FFFF;
// verilog_format: on

// ============================================================================
// Register map model
// ============================================================================

// verilog_format: off
bit              port_on;
bit              port_in_reset      = 1'b1;
int unsigned     port_age;
longint unsigned port_cycle0;
logic [31:0]     port_regs          [bit [APB_ADDR_W-1:0]];

logic [2:0]      port_state         [NUM_PAIRS];
logic [2:0]      port_prev_state    [NUM_PAIRS];
logic [2:0]      port_alt_state     [NUM_PAIRS];
longint unsigned port_alt_until     [NUM_PAIRS];
longint unsigned port_entry         [NUM_PAIRS];
longint unsigned port_ready         [NUM_PAIRS];
bit              port_drain_reset   [NUM_PAIRS];
bit              port_rollback      [NUM_PAIRS];
bit              port_hold          [NUM_PAIRS];
int unsigned     port_retry         [NUM_PAIRS];
longint unsigned port_retry_until   [NUM_PAIRS];
logic [31:0]     port_records       [NUM_PAIRS][$];
int unsigned     port_lost          [NUM_PAIRS];
int unsigned     port_counts        [NUM_PAIRS][PORT_EVENT_TYPES];
int unsigned     port_rollbacks     [NUM_PAIRS];
int unsigned     port_restores      [NUM_PAIRS];
longint unsigned port_flips         [NUM_PAIRS][$];
longint unsigned port_raise_mismatch[NUM_PAIRS];
longint unsigned port_raise_held    [NUM_PAIRS];
longint unsigned port_count_rollback[NUM_PAIRS];

// Commands acting in the current cycle, and those written in it
bit              port_act_reset     [NUM_PAIRS];
bit              port_act_pop       [NUM_PAIRS];
bit              port_act_clear     [NUM_PAIRS];
bit              port_new_reset     [NUM_PAIRS];
bit              port_new_pop       [NUM_PAIRS];
bit              port_new_clear     [NUM_PAIRS];

// Setup phase seen in the previous cycle
bit                    port_setup_seen;
bit                    port_setup_write;
logic [APB_ADDR_W-1:0] port_setup_addr;
logic [31:0]           port_setup_wdata;
logic [3:0]            port_setup_strb;

// Cases reached
int unsigned     port_reads;
int unsigned     port_writes;
int unsigned     port_errors_expected;
int unsigned     port_raw_checked;
int unsigned     port_split_checked;
int unsigned     port_slverr_idle;
int unsigned     port_failures;
bit              port_last_write;
logic [APB_ADDR_W-1:0] port_last_addr;
// verilog_format: on

// The first failures are printed and the rest only counted, because one
// wrong register value repeats in every later read of it
localparam int unsigned PORT_PRINT_LIMIT = 40;

function automatic void port_fail(string message);
  port_failures++;
  if (port_failures <= PORT_PRINT_LIMIT) fail(message);
  else error_count++;
endfunction

function automatic string port_state_name(logic [2:0] state);
  case (state)
    PS_RESET:   return "RESET";
    PS_RUN:     return "RUN";
    PS_DRAIN:   return "DRAIN";
    PS_RESTORE: return "RESTORE";
    PS_HELD:    return "HELD";
    PS_FENCED:  return "FENCED";
    default:    return "?";
  endcase
endfunction

// Writable bits and reset value of each global register
function automatic bit port_global(logic [APB_ADDR_W-1:0] addr, output logic [31:0] mask,
                                   output logic [31:0] reset, output bit writable);
  writable = 1'b1;
  // verilog_format: off
  case (addr)
    12'h000: begin mask = 32'h0000_0000; reset = 32'h4D4C_4E31; writable = 1'b0; end
    12'h004: begin mask = 32'h0000_0000; reset = 32'h0000_0040 | {30'h0, SCRUBBER_EN, ROLLBACK_EN};
                   writable = 1'b0; end
    12'h010: begin mask = 32'hFFFF_FFFF; reset = 32'h4000_0000; end
    12'h014: begin mask = 32'h0000_00FF; reset = 32'h0000_0000; end
    12'h018: begin mask = 32'hFFFF_FFFF; reset = 32'hC000_0000; end
    12'h01C: begin mask = 32'h0000_00FF; reset = 32'h0000_00FF; end
    12'h020: begin mask = 32'h0000_7777; reset = 32'h0000_1111; end
    12'h024: begin mask = 32'hFFFF_000F; reset = 32'h0100_0008; end
    12'h028: begin mask = 32'h0000_FFFF; reset = 32'h0000_0040; end
    12'h02C: begin mask = 32'h0000_FFFF; reset = 32'h0000_0040; end
    default: return 1'b0;
  endcase
  // verilog_format: on
  return 1'b1;
endfunction

function automatic bit port_illegal(logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
  case (addr)
    12'h020: begin
      for (int p = 0; p < 4; p++) if (data[4*p+:3] == 3'd0 || data[4*p+:3] > 3'd4) return 1'b1;
      return 1'b0;
    end
    12'h024: return data[3:0] == 4'd0 || data[31:16] == 16'd0;
    12'h02C: return data[15:0] == 16'd0;
    default: return 1'b0;
  endcase
endfunction

function automatic void port_model_reset();
  logic [31:0] mask;
  logic [31:0] reset;
  bit          writable;
  port_regs.delete();
  for (int offset = 0; offset < 'h40; offset += 4) begin
    if (port_global(APB_ADDR_W'(offset), mask, reset, writable)) begin
      port_regs[APB_ADDR_W'(offset)] = reset;
    end
  end
  for (int p = 0; p < NUM_PAIRS; p++) begin
    port_state[p]          = PS_RESET;
    port_prev_state[p]     = PS_RESET;
    port_alt_state[p]      = PS_RESET;
    port_alt_until[p]      = 0;
    port_entry[p]          = PORT_NEVER;
    port_ready[p]          = PORT_NEVER;
    port_drain_reset[p]    = 1'b0;
    port_rollback[p]       = 1'b0;
    port_hold[p]           = 1'b0;
    port_retry[p]          = 0;
    port_retry_until[p]    = 0;
    port_records[p].delete();
    port_lost[p]           = 0;
    for (int t = 0; t < PORT_EVENT_TYPES; t++) port_counts[p][t] = 0;
    port_rollbacks[p]      = 0;
    port_restores[p]       = 0;
    port_flips[p].delete();
    port_raise_mismatch[p] = PORT_NEVER;
    port_raise_held[p]     = PORT_NEVER;
    port_count_rollback[p] = PORT_NEVER;
    port_act_reset[p]      = 1'b0;
    port_act_pop[p]        = 1'b0;
    port_act_clear[p]      = 1'b0;
    port_new_reset[p]      = 1'b0;
    port_new_pop[p]        = 1'b0;
    port_new_clear[p]      = 1'b0;
  end
  port_setup_seen = 1'b0;
endfunction

// First cycle out of a block reset: every pair in its first RESET cycle
function automatic void port_model_start(longint unsigned first);
  port_cycle0 = first;
  for (int p = 0; p < NUM_PAIRS; p++) begin
    port_entry[p] = first;
    port_ready[p] = ROLLBACK_EN ? first + PORT_INIT_BLOCK : first;
  end
endfunction

// ============================================================================
// Expected reads and writes
// ============================================================================

function automatic bit port_state_ok(int unsigned pair, logic [2:0] seen, longint unsigned k);
  return seen == port_state[pair] || (k <= port_alt_until[pair] && seen == port_alt_state[pair]);
endfunction

function automatic bit port_fatal(int unsigned pair);
  return port_prev_state[pair] inside {PS_HELD, PS_FENCED};
endfunction

function automatic logic [31:0] port_status(int unsigned pair);
  logic [31:0] status;
  status        = '0;
  status[2:0]   = port_state[pair];
  status[5:4]   = 2'(port_retry[pair]);
  status[15:12] = port_regs[12'h024][3:0];
  status[17]    = port_records[pair].size() != 0;
  status[18]    = port_fatal(pair);
  return status;
endfunction

function automatic int unsigned port_saturate(int unsigned value, int unsigned limit);
  return value > limit ? limit : value;
endfunction

// Read in cycle k of the register at addr. The state field is compared by
// port_state_ok, so care leaves it out.
function automatic void port_expect_read(logic [APB_ADDR_W-1:0] addr, longint unsigned k,
                                         output logic [31:0] data, output logic [31:0] care,
                                         output bit slverr, output bit state_read);
  logic [31:0] mask;
  logic [31:0] reset;
  bit          writable;
  int unsigned pair;
  int unsigned offset;
  data       = '0;
  care       = '1;
  slverr     = 1'b0;
  state_read = 1'b0;
  pair       = (32'(addr) - 32'h100) / 32'h40;
  offset     = (32'(addr) - 32'h100) % 32'h40;

  if (addr[1:0] != 2'b00) begin
    slverr = 1'b1;
  end else if (addr < 12'h100) begin
    if (port_global(addr, mask, reset, writable)) data = port_regs[addr];
    else slverr = 1'b1;
  end else if (addr < 12'h200) begin
    case (offset)
      'h00: data = {30'h0, port_hold[pair], 1'b0};
      'h04: begin
        data       = port_status(pair);
        state_read = 1'b1;
        care[2:0]  = 3'b000;
        if (k <= port_retry_until[pair]) care[5:4] = 2'b00;
      end
      'h08: data = {16'h0, 8'(port_lost[pair]), 5'h0, 3'(port_records[pair].size())};
      'h0C: data = port_records[pair].size() != 0 ? port_records[pair][0] : 32'h0;
      'h10, 'h14, 'h18: data = 32'h0;
      'h1C: begin
        data = {16'h0, 8'(port_restores[pair]), 8'(port_rollbacks[pair])};
        if (SCRUBBER_EN) care[31:16] = 16'h0;
        if (k <= port_retry_until[pair]) care[15:8] = 8'h00;
      end
      default: begin
        int unsigned k2;
        k2   = (offset - 'h20) / 4;
        data = {16'(port_counts[pair][2*k2+1]), 16'(port_counts[pair][2*k2])};
      end
    endcase
  end else begin
    slverr = 1'b1;
  end
endfunction

// Write in access phase k. Registers change from k+1, and commands act in
// k+1 and show from k+2.
function automatic bit port_take_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data,
                                       logic [3:0] strb);
  logic [31:0] mask;
  logic [31:0] reset;
  bit          writable;
  int unsigned pair;
  int unsigned offset;
  pair   = (32'(addr) - 32'h100) / 32'h40;
  offset = (32'(addr) - 32'h100) % 32'h40;

  if (addr[1:0] != 2'b00 || strb != 4'hF) return 1'b1;
  if (addr < 12'h100) begin
    if (!port_global(addr, mask, reset, writable)) return 1'b1;
    if (!writable || port_illegal(addr, data)) return 1'b1;
    port_regs[addr] = data & mask;
    return 1'b0;
  end
  if (addr >= 12'h200) return 1'b1;
  case (offset)
    'h00: begin
      port_new_reset[pair] = data[0];
      port_new_clear[pair] = data[2];
      port_hold[pair]      = data[1];
      return 1'b0;
    end
    'h18: begin
      port_new_pop[pair] = 1'b1;
      return 1'b0;
    end
    default: return 1'b1;
  endcase
endfunction

// ============================================================================
// Pair model
// ============================================================================

function automatic void port_push(int unsigned pair, int unsigned kind, logic [7:0] syndrome);
  port_counts[pair][kind] = port_saturate(port_counts[pair][kind] + 1, PORT_COUNT_MAX);
  if (port_records[pair].size() < PORT_DEPTH) begin
    port_records[pair].push_back({6'h0, 2'(pair), 12'h0, syndrome, 4'(kind)});
  end else begin
    port_lost[pair] = port_saturate(port_lost[pair] + 1, PORT_LOST_MAX);
  end
endfunction

function automatic void port_enter(int unsigned pair, logic [2:0] state, longint unsigned first);
  port_state[pair] = state;
  port_entry[pair] = first;
endfunction

// From the values of cycle k to those of k+1
function automatic void port_step(longint unsigned k);
  for (int p = 0; p < NUM_PAIRS; p++) begin
    logic [2:0] state;
    bit         latched;
    state               = port_state[p];
    port_prev_state[p]  = state;

    // Commands, then the events of the cycle
    if (port_act_clear[p]) begin
      for (int t = 0; t < PORT_EVENT_TYPES; t++) port_counts[p][t] = 0;
      port_lost[p]      = 0;
      port_rollbacks[p] = 0;
      port_restores[p]  = 0;
    end
    if (port_act_pop[p] && port_records[p].size() != 0) void'(port_records[p].pop_front());
    if (port_raise_mismatch[p] == k) port_push(p, PORT_EVT_MISMATCH, 8'h01);
    if (port_raise_held[p] == k) port_push(p, PORT_EVT_HELD, 8'h00);
    if (port_count_rollback[p] == k) port_rollbacks[p] = port_saturate(port_rollbacks[p] + 1, 255);

    // Compare of the shadow output flipped in k-1
    latched = 1'b0;
    while (port_flips[p].size() != 0 && port_flips[p][0] < k - 1) void'(port_flips[p].pop_front());
    if (port_flips[p].size() != 0 && port_flips[p][0] == k - 1) begin
      void'(port_flips[p].pop_front());
      if (state != PS_RUN || k <= port_alt_until[p] || k < port_entry[p] + 3) begin
        port_fail($sformatf("port model: flip of pair %0d in cycle %0d outside a known RUN", p,
                            k - 1));
      end
      latched = 1'b1;
    end

    // Pair controller of an idle pair
    case (state)
      PS_RUN: begin
        if (port_act_reset[p] || latched) begin
          port_enter(p, PS_DRAIN, k + 1);
          port_drain_reset[p] = port_act_reset[p];
          if (latched) port_raise_mismatch[p] = k + 1;
          if (port_act_reset[p] && k <= port_alt_until[p]) begin
            port_fail($sformatf("port model: reset of pair %0d at the end of a restore", p));
          end
        end
      end
      PS_DRAIN: begin
        if (port_act_reset[p]) port_drain_reset[p] = 1'b1;
        if (k == port_entry[p] + 1) begin
          if (port_drain_reset[p] || !ROLLBACK_EN) begin
            port_enter(p, PS_RESET, k + 1);
            port_ready[p]       = ROLLBACK_EN ? k + 1 + PORT_INIT_PAIR : k + 1;
            port_retry[p]       = 0;
            port_retry_until[p] = k + 1;
          end else if (port_retry[p] < PORT_RETRY_LIMIT) begin
            port_enter(p, PS_RESTORE, k + 1);
            port_rollback[p]       = 1'b1;
            port_count_rollback[p] = k + 1;
          end else begin
            port_enter(p, PS_HELD, k + 1);
            port_raise_held[p] = k + 1;
          end
        end
      end
      PS_RESET: begin
        if (port_act_reset[p]) begin
          port_enter(p, PS_DRAIN, k + 1);
          port_drain_reset[p] = 1'b1;
        end else if (k + 1 >= port_entry[p] + PORT_RESET_CYCLES && k + 1 >= port_ready[p] &&
                     !port_hold[p]) begin
          port_enter(p, ROLLBACK_EN ? PS_RESTORE : PS_RUN, k + 1);
          port_rollback[p] = 1'b0;
        end
      end
      PS_RESTORE: begin
        if (port_act_reset[p]) begin
          if (k + 1 >= port_entry[p] + PORT_RESTORE_FIRST) begin
            port_fail($sformatf("port model: reset of pair %0d at the end of a restore", p));
          end
          port_enter(p, PS_DRAIN, k + 1);
          port_drain_reset[p] = 1'b1;
        end else if (k + 1 == port_entry[p] + PORT_RESTORE_FIRST) begin
          longint unsigned first;
          first = port_entry[p];
          port_enter(p, PS_RUN, k + 1);
          port_alt_state[p] = PS_RESTORE;
          port_alt_until[p] = first + PORT_RESTORE_LAST - 1;
          if (port_rollback[p]) begin
            port_retry[p]       = port_retry[p] + 1;
            port_restores[p]    = port_saturate(port_restores[p] + 1, 255);
            port_retry_until[p] = first + PORT_RESTORE_LAST + 1;
          end
        end
      end
      default: begin
        if (port_act_reset[p]) begin
          port_enter(p, PS_DRAIN, k + 1);
          port_drain_reset[p] = 1'b1;
        end
      end
    endcase

    port_act_reset[p] = port_new_reset[p];
    port_act_pop[p]   = port_new_pop[p];
    port_act_clear[p] = port_new_clear[p];
    port_new_reset[p] = 1'b0;
    port_new_pop[p]   = 1'b0;
    port_new_clear[p] = 1'b0;
  end
endfunction

// ============================================================================
// Monitor
// ============================================================================

function automatic string port_describe(bit write, logic [APB_ADDR_W-1:0] addr, logic [31:0] wdata,
                                        logic [3:0] strb);
  return write ? $sformatf("write %h data %h strb %h", addr, wdata, strb) :
                 $sformatf("read %h strb %h", addr, strb);
endfunction

// Checks the access phase that ends in cycle k against the setup phase of
// k-1, then applies a write
function automatic void port_check_access(longint unsigned k);
  logic [31:0] expected;
  logic [31:0] care;
  bit          expected_error;
  bit          state_read;
  bit          split;
  string       stimulus;

  split = apb_paddr !== port_setup_addr || apb_pwrite !== port_setup_write ||
          apb_pstrb !== port_setup_strb || (port_setup_write && apb_pwdata !== port_setup_wdata);
  stimulus = port_describe(port_setup_write, port_setup_addr, port_setup_wdata, port_setup_strb);
  if (split) begin
    stimulus = {stimulus, " then ",
                port_describe(apb_pwrite, apb_paddr, apb_pwdata, apb_pstrb), " in the access phase"};
    port_split_checked++;
  end
  if (!port_setup_write && port_last_write && port_last_addr == port_setup_addr) begin
    port_raw_checked++;
  end

  if (!port_setup_write) begin
    port_expect_read(port_setup_addr, k, expected, care, expected_error, state_read);
    port_reads++;
    if (expected_error) port_errors_expected++;
    if (apb_pslverr !== expected_error) begin
      port_fail($sformatf("APB %s in cycle %0d: PSLVERR %b, expected %b", stimulus,
                          k - port_cycle0, apb_pslverr, expected_error));
    end
    if (!split || apb_pwrite === 1'b0) begin
      if ((apb_prdata & care) !== (expected & care)) begin
        port_fail($sformatf("APB %s in cycle %0d: PRDATA %h, expected %h under mask %h",
                            stimulus, k - port_cycle0, apb_prdata, expected, care));
      end
      if (state_read) begin
        int unsigned pair;
        pair = (32'(port_setup_addr) - 32'h100) / 32'h40;
        if (!port_state_ok(pair, apb_prdata[2:0], k)) begin
          port_fail($sformatf(
                    "APB %s in cycle %0d: pair %0d state %s, expected %s%s", stimulus,
                    k - port_cycle0, pair, port_state_name(apb_prdata[2:0]),
                    port_state_name(port_state[pair]),
                    k <= port_alt_until[pair] ? {" or ", port_state_name(port_alt_state[pair])} :
                                                ""));
        end
      end
    end
  end else begin
    expected_error = port_take_write(port_setup_addr, port_setup_wdata, port_setup_strb);
    port_writes++;
    if (expected_error) port_errors_expected++;
    if (apb_pslverr !== expected_error) begin
      port_fail($sformatf("APB %s in cycle %0d: PSLVERR %b, expected %b", stimulus,
                          k - port_cycle0, apb_pslverr, expected_error));
    end
  end
  if ($test$plusargs("APB_TRACE")) begin
    $display("apb %0d: %s, PRDATA %h PSLVERR %b", k - port_cycle0, stimulus, apb_prdata,
             apb_pslverr);
  end
  port_last_write = port_setup_write;
  port_last_addr  = port_setup_addr;
endfunction

// PREADY follows the reset synchronizer, PRDATA is zero outside a read
// access phase, and the interrupts follow the model in every cycle
always @(posedge clk) begin
  if (port_on) begin
    longint unsigned k;
    bit              access;
    bit              read_access;
    k = cycle;

    if (rst_n !== 1'b1) begin
      port_age      = 0;
      port_in_reset = 1'b1;
      port_model_reset();
    end else if (port_age < 8) begin
      port_age++;
    end
    if (port_in_reset && port_age == 3) begin
      port_in_reset = 1'b0;
      port_model_start(k);
    end

    if (port_in_reset) begin
      if (apb_pready !== 1'b0 || apb_pslverr !== 1'b0 || apb_prdata !== '0) begin
        port_fail($sformatf("APB outputs in reset: PREADY %b PSLVERR %b PRDATA %h", apb_pready,
                            apb_pslverr, apb_prdata));
      end
      if (irq_error !== '0 || irq_fatal !== '0) begin
        port_fail($sformatf("interrupts in reset: error %b fatal %b", irq_error, irq_fatal));
      end
    end else begin
      access      = apb_psel === 1'b1 && apb_penable === 1'b1;
      read_access = access && port_setup_seen && !port_setup_write && apb_pwrite === 1'b0;
      if (apb_pready !== 1'b1) begin
        port_fail($sformatf("PREADY %b in cycle %0d out of reset", apb_pready, k - port_cycle0));
      end
      if (!read_access && !(access && port_setup_seen && apb_pwrite !== port_setup_write) &&
          apb_prdata !== '0) begin
        port_fail($sformatf("PRDATA %h in cycle %0d outside a read access phase (%b%b%b)",
                            apb_prdata, k - port_cycle0, apb_psel, apb_penable, apb_pwrite));
      end
      if (!access && apb_pslverr === 1'b1) port_slverr_idle++;
      for (int p = 0; p < NUM_PAIRS; p++) begin
        if (irq_error[p] !== (port_records[p].size() != 0)) begin
          port_fail($sformatf("irq_error_o[%0d] %b in cycle %0d with %0d records modelled", p,
                              irq_error[p], k - port_cycle0, port_records[p].size()));
        end
        if (irq_fatal[p] !== port_fatal(p)) begin
          port_fail($sformatf("irq_fatal_o[%0d] %b in cycle %0d, pair %s in the cycle before", p,
                              irq_fatal[p], k - port_cycle0, port_state_name(port_prev_state[p])));
        end
      end

      if (access) begin
        if (!port_setup_seen) port_fail($sformatf("APB access phase in cycle %0d without setup",
                                                  k - port_cycle0));
        else port_check_access(k);
      end
      port_setup_seen = apb_psel === 1'b1 && apb_penable === 1'b0;
      if (port_setup_seen) begin
        port_setup_write = apb_pwrite;
        port_setup_addr  = apb_paddr;
        port_setup_wdata = apb_pwdata;
        port_setup_strb  = apb_pstrb;
      end
      port_step(k);
    end
  end
end

// ============================================================================
// Stimulus
// ============================================================================

// Cycle now running, a fifth of a half period after its edge
task automatic port_now(output longint unsigned now);
  #(HALF_PERIOD * 0.2);
  now = cycle;
endtask

// One transfer, set up in the current cycle, so that calls in a row run
// back to back with no idle cycle. The monitor checks it.
task automatic port_xfer(bit write, logic [APB_ADDR_W-1:0] addr, logic [31:0] data = '0,
                         logic [3:0] strb = 4'hF);
  logic [31:0] rdata;
  logic        slverr;
  if (write) data = port_guard(addr, data);
  u_apb.transfer_split(write, addr, data, strb, write, addr, data, strb, rdata, slverr, 1'b1);
endtask

task automatic port_read(logic [APB_ADDR_W-1:0] addr);
  port_xfer(1'b0, addr, '0, 4'(rng.below(16)));
endtask

task automatic port_split(bit write, logic [APB_ADDR_W-1:0] addr, logic [31:0] data,
                          logic [3:0] strb, bit access_write,
                          logic [APB_ADDR_W-1:0] access_addr, logic [31:0] access_data,
                          logic [3:0] access_strb);
  logic [31:0] rdata;
  logic        slverr;
  u_apb.transfer_split(write, addr, data, strb, access_write, access_addr, access_data,
                       access_strb, rdata, slverr, 1'b1);
endtask

// Idle pairs, quiet bus, model on, block reset, HOLD set on every pair
task automatic port_start(bit hold);
  for (int p = 0; p < NUM_PAIRS; p++) begin
    assign_program(p, "");
    fatal_ok[p] = ROLLBACK_EN;
  end
  quiet_traffic();
  clear_fault_plans();
  for (int p = 0; p < NUM_PAIRS; p++) shadow_flips[p].delete();
  port_on = 1'b1;
  block_reset();
  wait_cycles(3);
  if (hold) for (int p = 0; p < NUM_PAIRS; p++) port_xfer(1'b1, pair_reg(p, PAIR_CTRL), CTRL_HOLD);
endtask

task automatic port_finish(string name, int unsigned min_raw, int unsigned min_split);
  wait_cycles(4);
  port_on = 1'b0;
  if (port_failures > PORT_PRINT_LIMIT) begin
    $display("%s: %0d port failures, the first %0d printed", name, port_failures,
             PORT_PRINT_LIMIT);
  end
  $display("%s: %0d reads and %0d writes checked, %0d with PSLVERR expected, %0d reads right after a write of the register, %0d with changed access phase, PSLVERR high in %0d cycles outside an access phase",
           name, port_reads, port_writes, port_errors_expected, port_raw_checked,
           port_split_checked, port_slverr_idle);
  if (port_raw_checked < min_raw) begin
    fail($sformatf("%s: only %0d reads right after a write of the same register", name,
                   port_raw_checked));
  end
  if (port_split_checked < min_split) begin
    fail($sformatf("%s: only %0d transfers with a changed access phase", name,
                   port_split_checked));
  end
endtask

// A pair reset is planned only where the model knows every cycle after it
function automatic bit port_reset_safe(int unsigned pair, longint unsigned now);
  if (port_state[pair] == PS_RESTORE && now + 4 >= port_entry[pair] + PORT_RESTORE_FIRST) begin
    return 1'b0;
  end
  return now > port_alt_until[pair] + 2 && now > port_retry_until[pair] + 2;
endfunction

// RESET and CLR_COUNTERS are dropped from a PAIR_CTRL write that the model
// could not follow
function automatic logic [31:0] port_guard(logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
  if (addr >= 12'h100 && addr < 12'h200 && addr[5:0] == 6'h00 &&
      !port_reset_safe((32'(addr) - 32'h100) / 32'h40, cycle)) begin
    data[0] = 1'b0;
    data[2] = 1'b0;
  end
  return data;
endfunction

// Polls the model, with reads of the pair's status back to back
task automatic port_wait_run(int unsigned pair, int unsigned settled = 4,
                             int unsigned limit = 2000);
  longint unsigned now;
  longint unsigned start;
  port_now(start);
  now = start;
  while (!(port_state[pair] == PS_RUN && now > port_alt_until[pair] + settled &&
           now >= port_entry[pair] + settled && now > port_retry_until[pair])) begin
    if (now > start + limit) begin
      fail($sformatf("pair %0d: model not in RUN after %0d cycles", pair, limit));
      return;
    end
    port_read(pair_reg(pair, PAIR_STATUS));
    port_now(now);
  end
endtask

// Random value with legal fields for the register
function automatic logic [31:0] port_legal(logic [APB_ADDR_W-1:0] addr);
  logic [31:0] data;
  data = rng.next();
  case (addr)
    12'h020: for (int p = 0; p < 4; p++) data[4*p+:3] = 3'(rng.range(1, 4));
    12'h024: begin
      data[3:0] = 4'(rng.range(1, 15));
      if (data[31:16] == 0) data[16] = 1'b1;
    end
    12'h02C: if (data[15:0] == 0) data[0] = 1'b1;
    default: ;
  endcase
  return data;
endfunction

localparam logic [APB_ADDR_W-1:0] PORT_WRITABLE[8] = '{
    12'h010, 12'h014, 12'h018, 12'h01C, 12'h020, 12'h024, 12'h028, 12'h02C
};

// Any register address of the map, mapped or not
function automatic logic [APB_ADDR_W-1:0] port_any_addr();
  int unsigned pick;
  pick = rng.below(10);
  if (pick < 3) return APB_ADDR_W'(4 * rng.below('h0C));
  if (pick < 8) return pair_reg(rng.below(NUM_PAIRS), APB_ADDR_W'(4 * rng.below(16)));
  if (pick < 9) return APB_ADDR_W'(4 * rng.range('h0C, 'h3FF));
  return APB_ADDR_W'(rng.below('h1000)) | APB_ADDR_W'(rng.range(1, 3));
endfunction

// Safe PAIR_CTRL value: RESET only where the model can follow it
task automatic port_ctrl_write(int unsigned pair, bit allow_reset, bit hold);
  logic [31:0]     data;
  longint unsigned now;
  port_now(now);
  data    = rng.next() & ~32'h7;
  data[1] = hold;
  if (allow_reset && port_reset_safe(pair, now) && rng.chance(40)) data[0] = 1'b1;
  if (port_reset_safe(pair, now) && rng.chance(30)) data[2] = 1'b1;
  port_xfer(1'b1, pair_reg(pair, PAIR_CTRL), data);
endtask

// ============================================================================
// Tests
// ============================================================================

// Back-to-back transfers, reads right after writes of the same register
task automatic test_apb_back_to_back();
  // verilog_format: off
  localparam int unsigned ROUNDS = 400;
  localparam int unsigned MIXED  = 1500;
  // verilog_format: on
  logic [APB_ADDR_W-1:0] addr;
  logic [APB_ADDR_W-1:0] other;
  port_start(1'b1);

  // Read after write of every writable global register
  for (int i = 0; i < ROUNDS; i++) begin
    addr  = PORT_WRITABLE[rng.below(8)];
    other = PORT_WRITABLE[rng.below(8)];
    case (rng.below(4))
      0: begin
        port_xfer(1'b1, addr, rng.chance(80) ? port_legal(addr) : rng.next());
        port_read(addr);
      end
      1: begin
        port_xfer(1'b1, addr, port_legal(addr));
        port_read(other);
        port_xfer(1'b1, other, port_legal(other));
        port_read(addr);
        port_read(other);
      end
      2: begin
        port_xfer(1'b1, addr, port_legal(addr));
        port_xfer(1'b1, addr, rng.chance(50) ? port_legal(addr) : rng.next());
        port_read(addr);
        port_read(addr);
      end
      default: begin
        port_xfer(1'b1, addr, port_legal(addr));
        port_read(pair_reg(rng.below(NUM_PAIRS), PAIR_STATUS));
        port_read(addr);
      end
    endcase
  end

  // Pair control: HOLD, RESET and clears, status read right after
  for (int i = 0; i < 60; i++) begin
    int unsigned pair;
    pair = rng.below(NUM_PAIRS);
    port_ctrl_write(pair, 1'b1, rng.chance(60));
    repeat (rng.range(1, 12)) begin
      port_read(pair_reg(pair, PAIR_STATUS));
      if (rng.chance(30)) port_read(pair_reg(pair, PAIR_CTRL));
    end
    if (rng.chance(30)) begin
      port_xfer(1'b1, REG_BUCKET, port_legal(REG_BUCKET));
      port_read(pair_reg(pair, PAIR_STATUS));
    end
  end

  // Everything mixed, back to back
  for (int i = 0; i < MIXED; i++) begin
    int unsigned pick;
    pick = rng.below(10);
    addr = port_any_addr();
    if (pick < 3) begin
      addr = PORT_WRITABLE[rng.below(8)];
      port_xfer(1'b1, addr, rng.chance(85) ? port_legal(addr) : rng.next(),
                rng.chance(90) ? 4'hF : 4'(rng.below(15)));
      port_read(addr);
    end else if (pick < 4) begin
      port_ctrl_write(rng.below(NUM_PAIRS), 1'b1, rng.chance(50));
    end else if (pick < 5) begin
      port_xfer(1'b1, addr, rng.next(), rng.chance(80) ? 4'hF : 4'(rng.below(16)));
      port_read(addr);
    end else begin
      port_read(addr);
    end
  end

  // Back to the reset values
  for (int i = 0; i < 8; i++) begin
    logic [31:0] mask;
    logic [31:0] reset;
    bit          writable;
    void'(port_global(PORT_WRITABLE[i], mask, reset, writable));
    port_xfer(1'b1, PORT_WRITABLE[i], reset);
    port_read(PORT_WRITABLE[i]);
  end
  port_finish("apb_back_to_back", 600, 0);
endtask

// Every register of the map with every PSTRB pattern, misaligned and
// unmapped addresses
task automatic test_apb_strobes();
  logic [APB_ADDR_W-1:0] addr;
  port_start(1'b1);

  // Global window, then the four pair windows
  for (int base = 0; base < 'h200; base += 4) begin
    addr = APB_ADDR_W'(base);
    if (addr >= 12'h030 && addr < 12'h100) continue;
    for (int strb = 0; strb < 16; strb++) begin
      logic [31:0] data;
      data = port_legal(addr);
      if (addr >= 12'h100 && addr[5:0] == 6'h00) data = (data & ~32'h1) | CTRL_HOLD;
      port_read(addr);
      port_xfer(1'b1, addr, data, 4'(strb));
      port_read(addr);
      port_xfer(1'b0, addr, '0, 4'(strb));
    end
    for (int low = 1; low < 4; low++) begin
      port_xfer(1'b1, addr | APB_ADDR_W'(low), port_legal(addr), 4'hF);
      port_read(addr | APB_ADDR_W'(low));
      port_read(addr);
    end
  end

  // Unmapped addresses below the pair windows and above them
  for (int base = 'h030; base < 'h100; base += 4) begin
    port_xfer(1'b1, APB_ADDR_W'(base), rng.next(), 4'(rng.below(16)));
    port_read(APB_ADDR_W'(base));
  end
  for (int base = 'h200; base < 'h1000; base += 4) begin
    if (rng.chance(50)) port_xfer(1'b1, APB_ADDR_W'(base), rng.next(), 4'hF);
    port_read(APB_ADDR_W'(base));
    if (rng.chance(10)) port_read(APB_ADDR_W'(base) | APB_ADDR_W'(rng.range(1, 3)));
  end

  // Illegal field values with every strobe
  for (int i = 0; i < 200; i++) begin
    logic [31:0] data;
    addr = PORT_WRITABLE[4 + rng.below(4)];
    data = port_legal(addr);
    case (addr)
      12'h020: data[4*rng.below(4)+:3] = rng.chance(50) ? 3'd0 : 3'(rng.range(5, 7));
      12'h024: begin
        if (rng.chance(50)) data[3:0] = 4'd0;
        else data[31:16] = 16'd0;
      end
      12'h02C: data[15:0] = 16'd0;
      default: ;
    endcase
    port_xfer(1'b1, addr, data, rng.chance(70) ? 4'hF : 4'(rng.below(15)));
    port_read(addr);
  end
  port_finish("apb_strobes", 600, 0);
endtask

// Access phases that change PADDR, PWRITE, PWDATA or PSTRB after the setup
// phase, which APB4 forbids. The setup phase must decide the transfer.
task automatic test_apb_access_change();
  // verilog_format: off
  localparam int unsigned TRANSFERS = 1200;
  // verilog_format: on
  port_start(1'b1);
  backdoor_apb_hold_checks(1'b0);

  // One signal changed at a time on RETRY_WINDOW, then read back
  for (int i = 0; i < 4; i++) begin
    logic [31:0] data;
    data = 32'h0000_1200 + 32'(i);
    port_split(1'b1, REG_RETRY_WINDOW, data, 4'hF, 1'b1, REG_RETRY_WINDOW, data ^ 32'h0000_0F0F,
               4'hF);
    port_read(REG_RETRY_WINDOW);
    port_split(1'b1, REG_RETRY_WINDOW, data + 32'h10, 4'hF, 1'b1, REG_SCRUB_INTERVAL,
               data + 32'h10, 4'hF);
    port_read(REG_RETRY_WINDOW);
    port_read(REG_SCRUB_INTERVAL);
    port_split(1'b1, REG_RETRY_WINDOW, data + 32'h20, 4'hF, 1'b1, REG_RETRY_WINDOW,
               data + 32'h20, 4'h3);
    port_read(REG_RETRY_WINDOW);
    port_split(1'b1, REG_RETRY_WINDOW, data + 32'h30, 4'hF, 1'b0, REG_RETRY_WINDOW,
               data + 32'h30, 4'hF);
    port_read(REG_RETRY_WINDOW);
  end

  // A weight of 0 presented only in the access phase of a legal write
  port_split(1'b1, REG_ARB_WEIGHT, 32'h0000_2341, 4'hF, 1'b1, REG_ARB_WEIGHT, 32'h0000_2340,
             4'hF);
  port_read(REG_ARB_WEIGHT);
  port_xfer(1'b1, REG_ARB_WEIGHT, 32'h0000_1111);

  for (int i = 0; i < TRANSFERS; i++) begin
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_ADDR_W-1:0] access_addr;
    logic [31:0]           data;
    logic [31:0]           access_data;
    logic [3:0]            strb;
    logic [3:0]            access_strb;
    bit                    write;
    bit                    access_write;

    // PAIR_CTRL only with RESET clear, in either phase
    addr = rng.chance(50) ? PORT_WRITABLE[rng.below(8)] : port_any_addr();
    if (addr >= 12'h100 && addr < 12'h200 && addr[5:0] == 6'h00) addr = addr | 12'h004;
    access_addr = rng.chance(60) ? PORT_WRITABLE[rng.below(8)] : port_any_addr();
    if (access_addr >= 12'h100 && access_addr < 12'h200 && access_addr[5:0] == 6'h00) begin
      access_addr = access_addr | 12'h008;
    end
    data         = rng.chance(80) ? port_legal(addr) : rng.next();
    access_data  = rng.chance(50) ? port_legal(access_addr) : rng.next();
    strb         = rng.chance(70) ? 4'hF : 4'(rng.below(16));
    access_strb  = rng.chance(50) ? 4'hF : 4'(rng.below(16));
    // PWRITE drops in the access phase of some writes. A read whose access
    // phase raises PWRITE is left out, because PRDATA is then not defined.
    write        = rng.chance(50);
    access_write = write && rng.chance(80);

    case (rng.below(5))
      0: access_addr = addr;
      1: begin
        access_addr = addr;
        access_strb = strb;
      end
      2: begin
        access_data = data;
        access_strb = strb;
      end
      default: ;
    endcase
    port_split(write, addr, data, strb, access_write, access_addr, access_data, access_strb);
    port_read(addr);
    if (access_addr != addr) port_read(access_addr);
  end
  backdoor_apb_hold_checks(1'b1);
  port_finish("apb_access_change", 0, 800);
endtask

// Status, record and counter reads back to back while mismatches are
// recorded and the pairs fence, restart, restore or hold
task automatic test_apb_fault_traffic();
  // verilog_format: off
  localparam int unsigned ROUNDS = 48;
  // verilog_format: on
  logic [APB_ADDR_W-1:0] reads[8] = '{
      PAIR_STATUS, RECORD_STATUS, RECORD_W0, RECORD_W1, COUNTER_BASE + 12'h0C,
      COUNTER_BASE + 12'h14, PAIR_RECOVERY, PAIR_CTRL
  };
  int unsigned held;
  port_start(1'b0);
  for (int p = 0; p < NUM_PAIRS; p++) port_wait_run(p);

  held = 0;
  for (int round = 0; round < ROUNDS; round++) begin
    int unsigned     pair;
    int unsigned     second;
    longint unsigned now;
    longint unsigned flip;
    pair   = rng.below(NUM_PAIRS);
    second = rng.below(NUM_PAIRS);

    // A pair in HELD is reset, with its status read through the drain
    if (port_state[pair] == PS_HELD) begin
      port_ctrl_write(pair, 1'b0, 1'b0);
      port_now(now);
      if (port_reset_safe(pair, now)) begin
        port_xfer(1'b1, pair_reg(pair, PAIR_CTRL), CTRL_RESET);
        repeat (8) port_read(pair_reg(pair, PAIR_STATUS));
        held++;
      end
    end
    port_wait_run(pair, 4, 4000);

    // Mismatch on one pair, sometimes on a second pair in the same cycle
    port_now(now);
    flip = now + 3 + rng.below(4);
    schedule_fetch_mismatch(pair, flip);
    port_flips[pair].push_back(flip);
    if (second != pair && port_state[second] == PS_RUN && now > port_alt_until[second] + 4 &&
        now >= port_entry[second] + 4 && rng.chance(40)) begin
      schedule_fetch_mismatch(second, flip);
      port_flips[second].push_back(flip);
    end

    // Reads of one pair's registers across the event, in every phase
    repeat (rng.range(10, 24)) begin
      port_read(pair_reg(pair, reads[rng.below(rng.chance(60) ? 3 : 8)]));
    end

    // Pops and clears with a read right after, some refused
    case (rng.below(5))
      0: begin
        port_xfer(1'b1, pair_reg(pair, RECORD_POP), rng.next());
        port_read(pair_reg(pair, RECORD_STATUS));
        port_read(pair_reg(pair, RECORD_W0));
      end
      1: begin
        port_xfer(1'b1, pair_reg(pair, RECORD_POP), rng.next());
        port_read(pair_reg(pair, RECORD_W0));
        port_xfer(1'b1, pair_reg(pair, RECORD_POP), rng.next());
        port_read(pair_reg(pair, RECORD_STATUS));
      end
      2: begin
        port_xfer(1'b1, pair_reg(pair, RECORD_POP), rng.next(), 4'(rng.below(15)));
        port_read(pair_reg(pair, RECORD_STATUS));
        port_xfer(1'b1, pair_reg(pair, RECORD_POP) | APB_ADDR_W'(rng.range(1, 3)), rng.next());
        port_read(pair_reg(pair, RECORD_STATUS));
      end
      3: begin
        port_now(now);
        if (port_reset_safe(pair, now)) begin
          port_xfer(1'b1, pair_reg(pair, PAIR_CTRL), CTRL_CLR_COUNTERS);
          port_read(pair_reg(pair, COUNTER_BASE + 12'h0C));
          port_read(pair_reg(pair, RECORD_STATUS));
        end
      end
      default: begin
        port_read(pair_reg(pair, RECORD_W0));
        port_read(pair_reg(pair, RECORD_W2));
      end
    endcase
    repeat (rng.range(2, 8)) port_read(pair_reg(rng.below(NUM_PAIRS), reads[rng.below(8)]));
  end

  // Empty every queue with a read right after each pop
  for (int p = 0; p < NUM_PAIRS; p++) begin
    repeat (PORT_DEPTH + 1) begin
      port_read(pair_reg(p, RECORD_W0));
      port_xfer(1'b1, pair_reg(p, RECORD_POP), '0);
      port_read(pair_reg(p, RECORD_STATUS));
    end
  end
  if (ROLLBACK_EN) $display("apb_fault_traffic: %0d pairs reset from HELD", held);
  port_finish("apb_fault_traffic", 0, 0);
endtask

task automatic run_apb_port_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "apb_back_to_back":  test_apb_back_to_back();
    "apb_strobes":       test_apb_strobes();
    "apb_access_change": test_apb_access_change();
    "apb_fault_traffic": test_apb_fault_traffic();
    default:             found = 1'b0;
  endcase
endtask

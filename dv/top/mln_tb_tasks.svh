// ============================================================================
// mln_tb_tasks.svh : helper tasks of the top-level tests
// ============================================================================

// ============================================================================
// Register map
// ============================================================================

// verilog_format: off
localparam logic [APB_ADDR_W-1:0] REG_ID             = 12'h000;
localparam logic [APB_ADDR_W-1:0] REG_BUILD          = 12'h004;
localparam logic [APB_ADDR_W-1:0] REG_DEV_BASE_LO    = 12'h010;
localparam logic [APB_ADDR_W-1:0] REG_DEV_BASE_HI    = 12'h014;
localparam logic [APB_ADDR_W-1:0] REG_DEV_MASK_LO    = 12'h018;
localparam logic [APB_ADDR_W-1:0] REG_DEV_MASK_HI    = 12'h01C;
localparam logic [APB_ADDR_W-1:0] REG_ARB_WEIGHT     = 12'h020;
localparam logic [APB_ADDR_W-1:0] REG_BUCKET         = 12'h024;
localparam logic [APB_ADDR_W-1:0] REG_RETRY_WINDOW   = 12'h028;
localparam logic [APB_ADDR_W-1:0] REG_SCRUB_INTERVAL = 12'h02C;
localparam logic [APB_ADDR_W-1:0] REG_PAIR_BASE      = 12'h100;
localparam logic [APB_ADDR_W-1:0] REG_PAIR_STRIDE    = 12'h040;

localparam logic [APB_ADDR_W-1:0] PAIR_CTRL          = 12'h00;
localparam logic [APB_ADDR_W-1:0] PAIR_STATUS        = 12'h04;
localparam logic [APB_ADDR_W-1:0] RECORD_STATUS      = 12'h08;
localparam logic [APB_ADDR_W-1:0] RECORD_W0          = 12'h0C;
localparam logic [APB_ADDR_W-1:0] RECORD_W1          = 12'h10;
localparam logic [APB_ADDR_W-1:0] RECORD_W2          = 12'h14;
localparam logic [APB_ADDR_W-1:0] RECORD_POP         = 12'h18;
localparam logic [APB_ADDR_W-1:0] PAIR_RECOVERY      = 12'h1C;
localparam logic [APB_ADDR_W-1:0] COUNTER_BASE       = 12'h20;

localparam logic [31:0]           ID_VALUE           = 32'h4D4C_4E31;
localparam logic [31:0]           BUILD_VALUE        = {30'h0000_0010, SCRUBBER_EN, ROLLBACK_EN};
localparam logic [31:0]           STATUS_AFTER_RESET = 32'h0000_8000;
localparam logic [31:0]           STATUS_RUNNING     = 32'h0000_8001;
localparam logic [31:0]           STATUS_IRQ_ERROR   = 32'h0002_0000;

localparam logic [31:0]           CTRL_RESET         = 32'h1;
localparam logic [31:0]           CTRL_HOLD          = 32'h2;
localparam logic [31:0]           CTRL_CLR_COUNTERS  = 32'h4;
// verilog_format: on

// Programs, in their default order on pairs 0 to 3
localparam int unsigned NUM_PROGRAMS = 4;

function automatic string program_name(int unsigned index);
  case (index % NUM_PROGRAMS)
    0:       return "detector_seq";
    1:       return "compress";
    2:       return "cache_thrash";
    default: return "device_regs";
  endcase
endfunction

typedef struct {
  mln_event_e        kind;
  logic [7:0]        syndrome;
  logic [WAY_W-1:0]  way;
  logic [SET_W-1:0]  set;
  logic [PAIR_W-1:0] pair;
  logic [ADDR_W-1:0] addr;
} tb_record_t;

function automatic logic [APB_ADDR_W-1:0] pair_reg(int unsigned pair,
                                                   logic [APB_ADDR_W-1:0] offset);
  return REG_PAIR_BASE + APB_ADDR_W'(pair) * REG_PAIR_STRIDE + offset;
endfunction

// ============================================================================
// Programs
// ============================================================================

task automatic load_programs();
  for (int k = 0; k < NUM_PROGRAMS; k++) begin
    string         name;
    mln_tb_program program_h;
    name      = program_name(k);
    program_h = new(name);
    if (!program_h.load({top_dir, "/", name, ".commit"})) begin
      $fatal(1, "program %s could not be loaded (run make top-programs)", name);
    end
    if (!memory.load_hex({top_dir, "/", name, ".hex"})) begin
      $fatal(1, "image of %s could not be loaded", name);
    end
    programs[name] = program_h;
    $display("program %s: %0d instructions, %0d stores", name, program_h.size(),
             program_h.store_count);
  end
endtask

// Takes effect at the pair's next release from reset, and so does the boot
// address that tb_top derives from the program
function automatic void assign_program(int unsigned pair, string name);
  if (name == "") begin
    pair_program[pair] = null;
  end else if (!programs.exists(name)) begin
    $fatal(1, "no program %s", name);
  end else begin
    pair_program[pair] = programs[name];
  end
endfunction

function automatic void assign_all_programs(int unsigned rotation);
  for (int p = 0; p < NUM_PAIRS; p++) begin
    assign_program(p, program_name(p + rotation));
  end
endfunction

function automatic bit cores_done();
  for (int p = 0; p < NUM_PAIRS; p++) begin
    if (pair_program[p] != null && !(core_finished[p][ROLE_MAIN] && core_finished[p][ROLE_SHADOW])) begin
      return 1'b0;
    end
  end
  return 1'b1;
endfunction

// Every assigned program retired, verified and written
task automatic wait_programs(longint unsigned limit = 2_000_000);
  longint unsigned start;
  start            = cycle;
  last_trace_cycle = cycle;
  watch_progress   = 1'b1;
  while (!(cores_done() && u_scoreboard.all_complete())) begin
    @(posedge clk);
    if (cycle - start > limit) begin
      fail($sformatf("programs not finished after %0d cycles", limit));
      for (int p = 0; p < NUM_PAIRS; p++) begin
        $display("pair %0d: main %0d shadow %0d retired, %0d verified", p,
                 core_retired[p][ROLE_MAIN], core_retired[p][ROLE_SHADOW], pair_ref[p].trace_index);
      end
      break;
    end
  end
  watch_progress = 1'b0;
  $display("%0t programs done after %0d cycles", $time, cycle - start);
endtask

// ============================================================================
// Traffic shape
// ============================================================================

function automatic void quiet_traffic();
  l2_ar_ready_pct  = 100;
  l2_aw_ready_pct  = 100;
  l2_w_ready_pct   = 100;
  l2_r_gap_pct     = 0;
  l2_b_gap_pct     = 0;
  l2_b_delay_max   = 1;
  core_gap_percent = 0;
endfunction

// Random backpressure and gaps, drawn once per test from the seed; +QUIET
// keeps the L2 at its plain latency with no backpressure or gap
function automatic void randomize_traffic();
  if ($test$plusargs("QUIET")) begin
    quiet_traffic();
    return;
  end
  l2_ar_ready_pct  = rng.range(40, 100);
  l2_aw_ready_pct  = rng.range(40, 100);
  l2_w_ready_pct   = rng.range(40, 100);
  l2_r_gap_pct     = rng.range(0, 40);
  l2_b_gap_pct     = rng.range(0, 40);
  l2_b_delay_max   = rng.range(1, 12);
  core_gap_percent = rng.range(0, 20);
  $display("traffic: AR %0d%% AW %0d%% W %0d%% ready, R %0d%% B %0d%% gaps, core %0d%% gaps",
           l2_ar_ready_pct, l2_aw_ready_pct, l2_w_ready_pct, l2_r_gap_pct, l2_b_gap_pct,
           core_gap_percent);
endfunction


// ============================================================================
// Shadow fault plans
// ============================================================================

localparam mln_tb_fault_e FAULT_FIELDS[7] = '{
    FAULT_FETCH_ADDR,
    FAULT_DATA_ADDR,
    FAULT_DATA_WDATA,
    FAULT_RETIRE_PC,
    FAULT_RETIRE_NEXT_PC,
    FAULT_RETIRE_VALUE,
    FAULT_RETIRE_DROP
};

// One bit of the field. Fetch addresses keep bits [2:0] at zero.
function automatic bit [63:0] fault_mask(mln_tb_fault_e field);
  case (field)
    FAULT_FETCH_ADDR: return 64'h1 << rng.range(3, ADDR_W - 1);
    FAULT_DATA_ADDR:  return 64'h1 << rng.below(ADDR_W);
    default:          return 64'h1 << rng.below(64);
  endcase
endfunction

// A planned fault fires on the first output of its channel at least offset
// records past the pair's latest restore point (its start for the first).
function automatic void plan_fault(int unsigned pair, mln_tb_fault_e field, int unsigned offset);
  fault_plan[pair].push_back(fault_on_record(field, offset, fault_mask(field)));
endfunction

// Faults in groups of one to three close together, each group far enough
// from the last for the retry count to clear (window is RETRY_WINDOW), so
// that random plans never reach HELD.
function automatic void plan_random_faults(int unsigned pair, int unsigned count,
                                           int unsigned window, int unsigned first_max = 600,
                                           int unsigned gap_max = 2500);
  int unsigned in_group;
  int unsigned group_size;
  fault_plan[pair].delete();
  in_group   = 0;
  group_size = 0;
  for (int unsigned i = 0; i < count; i++) begin
    int unsigned offset;
    if (i == 0) begin
      offset = rng.below(first_max + 1);
    end else if (in_group < group_size) begin
      offset = rng.chance(40) ? 0 : rng.range(1, 6);
    end else begin
      offset   = 2 * window + 16 + rng.below(gap_max + 1);
      in_group = 0;
    end
    if (in_group == 0) group_size = rng.range(1, RETRY_LIMIT);
    in_group++;
    plan_fault(pair, FAULT_FIELDS[rng.below(7)], offset);
  end
endfunction

function automatic void clear_fault_plans();
  for (int p = 0; p < NUM_PAIRS; p++) begin
    fault_plan[p].delete();
    shadow_fault[p].armed = 1'b0;
    faults_fired[p] = 0;
  end
  fault_fields_fired.delete();
endfunction

// ============================================================================
// Reset
// ============================================================================

task automatic wait_cycles(int unsigned count);
  repeat (count) @(posedge clk);
endtask

// Asserted and released inside a cycle, as the input is asynchronous. The
// L2 is reset with the block, so its memory goes back to the program
// images. Returns just after the release.
task automatic block_reset(int unsigned cycles = 8);
  #(HALF_PERIOD * 0.6);
  rst_n = 1'b0;
  memory.reload();
  repeat (cycles) @(posedge clk);
  #(HALF_PERIOD * 0.4);
  rst_n = 1'b1;
endtask

// ============================================================================
// Registers
// ============================================================================

task automatic reg_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
  logic slverr;
  u_apb.write(addr, data, slverr);
  if (slverr !== 1'b0) fail($sformatf("APB write of %h to %h: PSLVERR %b", data, addr, slverr));
endtask

task automatic reg_read(logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);
  logic slverr;
  u_apb.read(addr, data, slverr);
  if (slverr !== 1'b0) fail($sformatf("APB read of %h: PSLVERR %b", addr, slverr));
endtask

task automatic reg_expect(logic [APB_ADDR_W-1:0] addr, logic [31:0] expected,
                          logic [31:0] mask = '1);
  logic [31:0] data;
  reg_read(addr, data);
  if ((data & mask) !== (expected & mask)) begin
    fail($sformatf("register %h reads %h, expected %h under mask %h", addr, data, expected, mask));
  end
endtask

task automatic read_pair_state(int unsigned pair, output mln_pair_state_e state);
  logic [31:0] data;
  reg_read(pair_reg(pair, PAIR_STATUS), data);
  state = mln_pair_state_e'(data[2:0]);
endtask

task automatic read_counter(int unsigned pair, mln_event_e kind, output int unsigned value);
  logic [31:0] data;
  reg_read(pair_reg(pair, COUNTER_BASE + APB_ADDR_W'(4 * (int'(kind) / 2))), data);
  value = 32'(kind[0] ? data[31:16] : data[15:0]);
endtask

// RECOVERY counts rollbacks that entered RESTORE after a mismatch drain and
// the restores of those that reached RUN
task automatic expect_recovery(int unsigned pair, int unsigned rollbacks, int unsigned restores);
  logic [31:0] data;
  reg_read(pair_reg(pair, PAIR_RECOVERY), data);
  if (32'(data[7:0]) != ((rollbacks > 255) ? 255 : rollbacks) ||
      32'(data[15:8]) != ((restores > 255) ? 255 : restores)) begin
    fail($sformatf("pair %0d: RECOVERY %h, expected %0d rollbacks and %0d restores", pair, data,
                   rollbacks, restores));
  end
endtask

// Reads and removes every queued record of a pair
task automatic pop_records(int unsigned pair, output tb_record_t records[$],
                           output int unsigned lost);
  logic [31:0] status;
  logic [31:0] word[3];
  records.delete();
  reg_read(pair_reg(pair, RECORD_STATUS), status);
  lost = 32'(status[15:8]);
  if (32'(status[2:0]) > RECORD_DEPTH)
    fail($sformatf("pair %0d: %0d records queued", pair, status[2:0]));
  if ((status[2:0] != 0) !== irq_error[pair]) begin
    fail($sformatf(
         "pair %0d: %0d records queued with irq_error %b", pair, status[2:0], irq_error[pair]));
  end
  for (int k = 0; k < status[2:0]; k++) begin
    tb_record_t record;
    reg_read(pair_reg(pair, RECORD_W0), word[0]);
    reg_read(pair_reg(pair, RECORD_W1), word[1]);
    reg_read(pair_reg(pair, RECORD_W2), word[2]);
    reg_write(pair_reg(pair, RECORD_POP), 32'h0);
    record.kind     = mln_event_e'(word[0][3:0]);
    record.syndrome = word[0][11:4];
    record.way      = word[0][13:12];
    record.set      = word[0][20:14];
    record.pair     = word[0][25:24];
    record.addr     = {word[2][7:0], word[1]};
    if (word[0][31:26] != '0 || word[0][23:21] != '0 || word[2][31:8] != '0) begin
      fail($sformatf("pair %0d: reserved record bits set: %h %h", pair, word[0], word[2]));
    end
    records.push_back(record);
  end
  reg_expect(pair_reg(pair, RECORD_STATUS), 32'h0, 32'h7);
  reg_expect(pair_reg(pair, RECORD_W0), 32'h0);
  wait_cycles(2);
  if (irq_error[pair] !== 1'b0) fail($sformatf("pair %0d: irq_error high with no record", pair));
endtask

// Values every register shows just after a block reset
task automatic check_reset_registers();
  reg_expect(REG_ID, ID_VALUE);
  reg_expect(REG_BUILD, BUILD_VALUE);
  reg_expect(REG_DEV_BASE_LO, DEVICE_BASE_RESET[31:0]);
  reg_expect(REG_DEV_BASE_HI, 32'(DEVICE_BASE_RESET[39:32]));
  reg_expect(REG_DEV_MASK_LO, DEVICE_MASK_RESET[31:0]);
  reg_expect(REG_DEV_MASK_HI, 32'(DEVICE_MASK_RESET[39:32]));
  reg_expect(REG_ARB_WEIGHT, 32'h0000_1111);
  reg_expect(REG_BUCKET, 32'h0100_0008);
endtask

// Called just after the release, so that the setup phase falls in the
// cycle before the block leaves reset and the access phase in the first
// cycle out of reset. With zero_wait set, that access must need no wait
// state.
task automatic first_access_after_block_reset(bit zero_wait = 1'b0);
  logic [31:0] interval;
  reg_expect(REG_ID, ID_VALUE);
  if (zero_wait && u_apb.wait_states != 0) begin
    fail($sformatf("first APB access after reset took %0d wait states", u_apb.wait_states));
  end
  if ($value$plusargs("SCRUB_INTERVAL=%d", interval)) reg_write(REG_SCRUB_INTERVAL, interval);
  device_base = DEVICE_BASE_RESET;
  device_mask = DEVICE_MASK_RESET;
endtask

task automatic wait_pair_state(int unsigned pair, mln_pair_state_e state,
                               int unsigned limit = 20_000);
  mln_pair_state_e seen;
  int unsigned     polls;
  polls = 0;
  do begin
    read_pair_state(pair, seen);
    polls++;
  end while (seen != state && polls < limit / 4);
  if (seen != state)
    fail($sformatf("pair %0d: state %s, expected %s", pair, seen.name(), state.name()));
endtask

// A pair that saw no fault: no event counted or queued, running, bucket full
task automatic check_no_events(int unsigned pair);
  logic [31:0] data;
  for (int k = 0; k < EVT_TYPES / 2; k++) begin
    reg_read(pair_reg(pair, COUNTER_BASE + APB_ADDR_W'(4 * k)), data);
    if (data != '0) fail($sformatf("pair %0d: COUNTER_%0d reads %h", pair, k, data));
  end
  reg_expect(pair_reg(pair, RECORD_STATUS), 32'h0);
  reg_expect(pair_reg(pair, PAIR_STATUS), STATUS_RUNNING);
endtask

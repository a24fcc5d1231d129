// ============================================================================
// tests_record_model.svh : fault unit reference model and its tests
// ============================================================================

// ============================================================================
// Settings
// ============================================================================

// verilog_format: off
localparam int unsigned     UNIT_DEPTH        = 4;
localparam int unsigned     UNIT_LOST_MAX     = 255;
localparam int unsigned     UNIT_COUNT_MAX    = 65535;
localparam int unsigned     UNIT_TYPES        = 16;
localparam int unsigned     UNIT_SOURCES      = 5;
localparam int unsigned     UNIT_FILL_SOURCE  = 1;
localparam int unsigned     UNIT_STORE_SOURCE = 2;
localparam int unsigned     UNIT_CTRL_SOURCE  = 3;
localparam int unsigned     UNIT_QUIET_CYCLES = 12;
localparam int unsigned     UNIT_ERRORS_SHOWN = 12;
localparam int              UNIT_NO_LAG       = -1;

// Shadow fetch valid inverted in cycle f, compare in f+1, event in f+2
localparam int unsigned     UNIT_MISMATCH_LAG = 2;

// Quantities a crossing watch can follow
localparam int unsigned     UNIT_QTY_LOST     = UNIT_TYPES;

localparam logic [APB_ADDR_W-1:0] UNIT_WINDOW = 12'h03F;
localparam logic [APB_ADDR_W-1:0] UNIT_STORE_COUNTER = COUNTER_BASE + 12'(4 * (EVT_STORE_ERROR / 2));
// verilog_format: on

// ============================================================================
// Model state
// ============================================================================

typedef struct {
  mln_event_e  kind;
  logic [7:0]  syndrome;
  logic [1:0]  way;
  logic [6:0]  set;
  logic [39:0] addr;
  bit          any_way;
} unit_record_t;

typedef struct {
  int unsigned     pair;
  int unsigned     source;
  longint unsigned raised;
  unit_record_t    record;
} unit_event_t;

// A crossing is the cycle in which a quantity of a pair first reaches its
// target; it is visible from the cycle after
typedef struct {
  int unsigned     pair;
  int unsigned     quantity;
  int unsigned     target;
  bit              reached;
  longint unsigned raised;
} unit_watch_t;

typedef struct {
  longint unsigned cycle;
  int unsigned     pair;
  logic [11:0]     offset;
} unit_read_t;

// verilog_format: off
bit              unit_on;
bit              unit_monitor_on;
int              unit_store_lag    = UNIT_NO_LAG;
int              unit_fill_lag     = UNIT_NO_LAG;
unit_record_t    unit_queue        [NUM_PAIRS][$];
int unsigned     unit_lost         [NUM_PAIRS];
int unsigned     unit_count        [NUM_PAIRS][UNIT_TYPES];
unit_event_t     unit_events       [$];
bit              unit_pop_now      [NUM_PAIRS];
bit              unit_pop_next     [NUM_PAIRS];
bit              unit_clear_now    [NUM_PAIRS];
bit              unit_clear_next   [NUM_PAIRS];
bit              unit_fatal_check;
unit_watch_t     unit_watches      [$];
unit_read_t      unit_reads        [$];
longint unsigned unit_clear_acts   [NUM_PAIRS][$];
longint unsigned unit_pop_acts     [NUM_PAIRS][$];
longint unsigned unit_store_raised [NUM_PAIRS][$];
longint unsigned unit_b_cycles     [NUM_PAIRS][$];

// Bus monitor
logic [39:0]     unit_store_addr   [NUM_PAIRS][$];
logic [39:0]     unit_read_addr    [NUM_PAIRS][4];
bit              unit_read_failed  [NUM_PAIRS][4];
int unsigned     unit_store_errors [NUM_PAIRS];
int unsigned     unit_fill_errors  [NUM_PAIRS];
longint unsigned unit_last_b       [NUM_PAIRS];
longint unsigned unit_first_error  [NUM_PAIRS];
longint unsigned unit_first_fill   [NUM_PAIRS];
longint unsigned unit_irq_rise     [NUM_PAIRS];
bit              unit_irq_last     [NUM_PAIRS];

// Results and cases reached
int unsigned     unit_mismatches;
int unsigned     unit_reads_checked;
int unsigned     unit_irq_cycles;
int unsigned     unit_events_seen;
int unsigned     unit_multi_pair;
int unsigned     unit_all_pairs;
int unsigned     unit_multi_source;
int unsigned     unit_lost_events;
int unsigned     unit_pop_meets;
int unsigned     unit_clear_meets;
// verilog_format: on

function automatic void unit_reset_state();
  unit_events.delete();
  unit_watches.delete();
  unit_reads.delete();
  for (int p = 0; p < NUM_PAIRS; p++) begin
    unit_queue[p].delete();
    unit_lost[p]       = 0;
    unit_pop_now[p]    = 1'b0;
    unit_pop_next[p]   = 1'b0;
    unit_clear_now[p]  = 1'b0;
    unit_clear_next[p] = 1'b0;
    unit_clear_acts[p].delete();
    unit_pop_acts[p].delete();
    unit_store_raised[p].delete();
    for (int t = 0; t < UNIT_TYPES; t++) unit_count[p][t] = 0;
  end
endfunction

function automatic void unit_reset_results();
  unit_mismatches    = 0;
  unit_reads_checked = 0;
  unit_irq_cycles    = 0;
  unit_events_seen   = 0;
  unit_multi_pair    = 0;
  unit_all_pairs     = 0;
  unit_multi_source  = 0;
  unit_lost_events   = 0;
  unit_pop_meets     = 0;
  unit_clear_meets   = 0;
endfunction

function automatic void unit_bus_clear();
  for (int p = 0; p < NUM_PAIRS; p++) begin
    unit_store_addr[p].delete();
    unit_b_cycles[p].delete();
    for (int k = 0; k < 4; k++) unit_read_failed[p][k] = 1'b0;
    unit_last_b[p]      = 0;
    unit_first_error[p] = 0;
    unit_first_fill[p]  = 0;
    unit_irq_rise[p]    = 0;
    unit_irq_last[p]    = 1'b0;
  end
endfunction

function automatic void unit_error(string message);
  unit_mismatches++;
  if (unit_mismatches <= UNIT_ERRORS_SHOWN) fail(message);
  else error_count++;
endfunction

function automatic unit_record_t unit_record(mln_event_e kind, logic [7:0] syndrome = '0,
                                             logic [39:0] addr = '0, int unsigned set = 0);
  unit_record_t record;
  record.kind     = kind;
  record.syndrome = syndrome;
  record.way      = '0;
  record.set      = 7'(set);
  record.addr     = addr;
  record.any_way  = 1'b0;
  return record;
endfunction

function automatic void unit_raise(int unsigned pair, int unsigned source, longint unsigned raised,
                                   unit_record_t record);
  unit_events.push_back('{pair: pair, source: source, raised: raised, record: record});
endfunction

// The test places the flip; the event follows from section 6.1
function automatic void unit_raise_mismatch(int unsigned pair, longint unsigned flip_cycle);
  unit_raise(pair, UNIT_CTRL_SOURCE, flip_cycle + UNIT_MISMATCH_LAG,
             unit_record(EVT_MISMATCH, 8'h01));
endfunction

function automatic void unit_watch(int unsigned pair, int unsigned quantity, int unsigned target);
  unit_watches.push_back('{pair: pair, quantity: quantity, target: target, reached: 1'b0,
                           raised: 0});
endfunction

function automatic int unsigned unit_quantity(int unsigned pair, int unsigned quantity);
  return (quantity == UNIT_QTY_LOST) ? unit_lost[pair] : unit_count[pair][quantity];
endfunction

// ============================================================================
// Register words of the model
// ============================================================================

function automatic logic [31:0] unit_head_word(int unsigned pair, int unsigned index,
                                               output logic [31:0] mask);
  unit_record_t record;
  mask = '1;
  if (unit_queue[pair].size() == 0) return '0;
  record = unit_queue[pair][0];
  case (index)
    0: begin
      if (record.any_way) mask[13:12] = '0;
      return {6'b0, 2'(pair), 3'b0, record.set, record.way, record.syndrome, 4'(record.kind)};
    end
    1:       return record.addr[31:0];
    default: return {24'b0, record.addr[39:32]};
  endcase
endfunction

function automatic void unit_check_read(longint unsigned k, logic [APB_ADDR_W-1:0] addr,
                                        logic [31:0] data);
  int unsigned pair;
  logic [11:0] offset;
  logic [31:0] expected;
  logic [31:0] mask;
  string       name;
  if (addr < REG_PAIR_BASE || addr >= REG_PAIR_BASE + NUM_PAIRS * REG_PAIR_STRIDE) return;
  pair     = 32'((addr - REG_PAIR_BASE) / REG_PAIR_STRIDE);
  offset   = addr & UNIT_WINDOW;
  mask     = '1;
  expected = '0;
  case (offset)
    PAIR_STATUS: begin
      name         = "PAIR_STATUS";
      mask         = unit_fatal_check ? 32'h0006_0000 : 32'h0002_0000;
      expected[17] = unit_queue[pair].size() != 0;
    end
    RECORD_STATUS: begin
      name     = "RECORD_STATUS";
      expected = {16'b0, 8'(unit_lost[pair]), 5'b0, 3'(unit_queue[pair].size())};
    end
    RECORD_W0: begin
      name     = "RECORD_W0";
      expected = unit_head_word(pair, 0, mask);
    end
    RECORD_W1: begin
      name     = "RECORD_W1";
      expected = unit_head_word(pair, 1, mask);
    end
    RECORD_W2: begin
      name     = "RECORD_W2";
      expected = unit_head_word(pair, 2, mask);
    end
    RECORD_POP: name = "RECORD_POP";
    default: begin
      int unsigned index;
      if (offset < COUNTER_BASE || offset >= COUNTER_BASE + 4 * (UNIT_TYPES / 2)) return;
      index    = 32'((offset - COUNTER_BASE) / 4);
      name     = $sformatf("COUNTER_%0d", index);
      expected = {16'(unit_count[pair][2*index+1]), 16'(unit_count[pair][2*index])};
    end
  endcase
  unit_reads_checked++;
  unit_reads.push_back('{cycle: k, pair: pair, offset: offset});
  if ((data & mask) !== (expected & mask)) begin
    unit_error($sformatf("pair %0d: %s reads %h in cycle %0d, the model has %h (mask %h)", pair,
                         name, data, k, expected, mask));
  end
endfunction

// A command written in access phase a acts in a+1
function automatic void unit_take_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
  int unsigned pair;
  logic [11:0] offset;
  if (addr < REG_PAIR_BASE || addr >= REG_PAIR_BASE + NUM_PAIRS * REG_PAIR_STRIDE) return;
  pair   = 32'((addr - REG_PAIR_BASE) / REG_PAIR_STRIDE);
  offset = addr & UNIT_WINDOW;
  if (offset == RECORD_POP) unit_pop_next[pair] = 1'b1;
  if (offset == PAIR_CTRL && data[2]) unit_clear_next[pair] = 1'b1;
endfunction

// ============================================================================
// One cycle of the model
// ============================================================================

function automatic void unit_step(longint unsigned k);
  int unsigned pairs_raising;

  // State seen in cycle k
  for (int p = 0; p < NUM_PAIRS; p++) begin
    unit_irq_cycles++;
    if (irq_error[p] !== (unit_queue[p].size() != 0)) begin
      unit_error($sformatf("pair %0d: irq_error %b in cycle %0d with %0d records in the model", p,
                           irq_error[p], k, unit_queue[p].size()));
    end
    if (unit_fatal_check && irq_fatal[p] !== 1'b0) begin
      unit_error($sformatf("pair %0d: irq_fatal %b in cycle %0d, no pair is FENCED or HELD", p,
                           irq_fatal[p], k));
    end
  end
  if (apb_psel === 1'b1 && apb_penable === 1'b1 && apb_pready === 1'b1) begin
    if (apb_pwrite !== 1'b1) unit_check_read(k, apb_paddr, apb_prdata);
    else if (apb_pslverr === 1'b0) unit_take_write(apb_paddr, apb_pwdata);
  end

  // Commands, then the events of the cycle in source order
  pairs_raising = 0;
  for (int p = 0; p < NUM_PAIRS; p++) begin
    unit_event_t raised[$];
    bit          full;
    full = unit_queue[p].size() >= UNIT_DEPTH;
    if (unit_pop_now[p]) begin
      unit_pop_acts[p].push_back(k);
      if (unit_queue[p].size() > 0) void'(unit_queue[p].pop_front());
    end
    if (unit_clear_now[p]) begin
      unit_clear_acts[p].push_back(k);
      unit_lost[p] = 0;
      for (int t = 0; t < UNIT_TYPES; t++) unit_count[p][t] = 0;
    end

    for (int source = 0; source < UNIT_SOURCES; source++) begin
      int taken;
      taken = 0;
      for (int i = 0; i < unit_events.size(); i++) begin
        if (unit_events[i].pair != p || unit_events[i].source != source) continue;
        if (unit_events[i].raised < k) begin
          fail($sformatf("model: pair %0d event %s of cycle %0d left over in cycle %0d", p,
                         unit_events[i].record.kind.name(), unit_events[i].raised, k));
          unit_events.delete(i);
          i--;
        end else if (unit_events[i].raised == k) begin
          if (taken > 0) begin
            fail($sformatf("model: pair %0d has two events of source %0d in cycle %0d", p, source,
                           k));
          end
          taken++;
          raised.push_back(unit_events[i]);
          unit_events.delete(i);
          i--;
        end
      end
    end

    if (raised.size() > 0) pairs_raising++;
    if (raised.size() > 1) unit_multi_source++;
    if (raised.size() > 0 && unit_pop_now[p] && full) unit_pop_meets++;
    if (raised.size() > 0 && unit_clear_now[p]) unit_clear_meets++;
    foreach (raised[i]) begin
      mln_event_e kind;
      kind = raised[i].record.kind;
      unit_events_seen++;
      if (raised[i].source == UNIT_STORE_SOURCE) unit_store_raised[p].push_back(k);
      if (kind == EVT_NONE) continue;
      if (unit_count[p][kind] < UNIT_COUNT_MAX) unit_count[p][kind]++;
      if (unit_queue[p].size() < UNIT_DEPTH) begin
        unit_queue[p].push_back(raised[i].record);
      end else begin
        unit_lost_events++;
        if (unit_lost[p] < UNIT_LOST_MAX) unit_lost[p]++;
      end
    end
  end
  if (pairs_raising > 1) unit_multi_pair++;
  if (pairs_raising == NUM_PAIRS) unit_all_pairs++;

  foreach (unit_watches[i]) begin
    if (!unit_watches[i].reached &&
        unit_quantity(unit_watches[i].pair, unit_watches[i].quantity) >= unit_watches[i].target) begin
      unit_watches[i].reached = 1'b1;
      unit_watches[i].raised  = k;
    end
  end

  for (int p = 0; p < NUM_PAIRS; p++) begin
    unit_pop_now[p]    = unit_pop_next[p];
    unit_clear_now[p]  = unit_clear_next[p];
    unit_pop_next[p]   = 1'b0;
    unit_clear_next[p] = 1'b0;
  end
endfunction

// ============================================================================
// Bus events
// ============================================================================

// Write errors and failed fills are raised a fixed number of cycles after
// their response, which the specification leaves open, so the tests measure
// it once with an empty queue and hold the design to it
function automatic void unit_bus_sample(longint unsigned k);
  if (axi_aw.valid === 1'b1 && axi_aw_ready === 1'b1) begin
    unit_store_addr[axi_aw.id[AXI_ID_W-1:AXI_KIND_W]].push_back(axi_aw.addr);
  end
  if (axi_ar.valid === 1'b1 && axi_ar_ready === 1'b1) begin
    unit_read_addr[axi_ar.id[AXI_ID_W-1:AXI_KIND_W]][axi_ar.id[AXI_KIND_W-1:0]]   = axi_ar.addr;
    unit_read_failed[axi_ar.id[AXI_ID_W-1:AXI_KIND_W]][axi_ar.id[AXI_KIND_W-1:0]] = 1'b0;
  end

  if (axi_b.valid === 1'b1 && axi_b_ready === 1'b1) begin
    int unsigned pair;
    logic [39:0] addr;
    pair           = 32'(axi_b.id[AXI_ID_W-1:AXI_KIND_W]);
    addr           = unit_store_addr[pair].size() > 0 ? unit_store_addr[pair].pop_front() : '0;
    unit_last_b[pair] = k;
    unit_b_cycles[pair].push_back(k);
    if (axi_b.resp[1] === 1'b1) begin
      unit_store_errors[pair]++;
      if (unit_first_error[pair] == 0) unit_first_error[pair] = k;
      if (unit_on) begin
        if (unit_store_lag == UNIT_NO_LAG) fail("model: store error with no raise latency");
        else unit_raise(pair, UNIT_STORE_SOURCE, k + 64'(unit_store_lag),
                        unit_record(EVT_STORE_ERROR, '0, addr));
      end
    end
  end

  if (axi_r.valid === 1'b1 && axi_r_ready === 1'b1) begin
    int unsigned pair;
    int unsigned kind;
    pair = 32'(axi_r.id[AXI_ID_W-1:AXI_KIND_W]);
    kind = 32'(axi_r.id[AXI_KIND_W-1:0]);
    if (axi_r.resp[1] === 1'b1) unit_read_failed[pair][kind] = 1'b1;
    if (axi_r.last === 1'b1 && unit_read_failed[pair][kind]) begin
      logic [39:0]  line;
      unit_record_t record;
      line = {unit_read_addr[pair][kind][39:6], 6'b0};
      if (kind == RD_KIND_DEV) begin
        if (unit_on) fail("model: a device load error, which these tests never cause");
      end else begin
        unit_fill_errors[pair]++;
        if (unit_first_fill[pair] == 0) unit_first_fill[pair] = k;
        if (unit_on) begin
          record         = unit_record(EVT_FILL_ERROR, '0, line, 32'(line[12:6]));
          record.any_way = 1'b1;
          if (unit_fill_lag == UNIT_NO_LAG) fail("model: fill error with no raise latency");
          else unit_raise(pair, UNIT_FILL_SOURCE, k + 64'(unit_fill_lag), record);
        end
      end
      unit_read_failed[pair][kind] = 1'b0;
    end
  end

  for (int p = 0; p < NUM_PAIRS; p++) begin
    if (irq_error[p] === 1'b1 && !unit_irq_last[p] && unit_irq_rise[p] == 0) unit_irq_rise[p] = k;
    unit_irq_last[p] = irq_error[p] === 1'b1;
  end
endfunction

always @(posedge clk) begin
  if (unit_monitor_on) begin
    if (rst_n !== 1'b1) begin
      unit_reset_state();
      unit_bus_clear();
    end else begin
      unit_bus_sample(cycle);
      if (unit_on) unit_step(cycle);
    end
  end
end

// ============================================================================
// Test steps
// ============================================================================

function automatic void unit_hold(int unsigned pair);
  l2_b_hold_until[pair] = NEVER;
endfunction

function automatic void unit_hold_all();
  for (int p = 0; p < NUM_PAIRS; p++) l2_b_hold_until[p] = NEVER;
endfunction

// Write responses of the pair held by the L2; with quiet traffic they
// leave back to back from the release cycle on
function automatic int unsigned unit_held(int unsigned pair);
  int unsigned held;
  held = 0;
  foreach (u_l2.write_rsps[i]) begin
    if (32'(u_l2.write_rsps[i].id[AXI_ID_W-1:AXI_KIND_W]) == pair) held++;
  end
  return held;
endfunction

function automatic bit unit_events_pending(int unsigned pair);
  foreach (unit_events[i]) if (unit_events[i].pair == pair) return 1'b1;
  return 1'b0;
endfunction

// Held until no response of the pair for some cycles and its events raised
task automatic unit_wait_quiet(int unsigned pair);
  next_cycle();
  while (cycle < unit_last_b[pair] + UNIT_QUIET_CYCLES || unit_events_pending(pair)) next_cycle();
endtask

task automatic unit_read(logic [APB_ADDR_W-1:0] addr);
  logic [31:0] data;
  reg_read(addr, data);
endtask

// Every record, status and counter word of a pair, each read checked
task automatic unit_read_pair(int unsigned pair);
  for (int k = 0; k < UNIT_TYPES / 2; k++) unit_read(pair_reg(pair, COUNTER_BASE + 12'(4 * k)));
  unit_read(pair_reg(pair, RECORD_STATUS));
  unit_read(pair_reg(pair, RECORD_W0));
  unit_read(pair_reg(pair, RECORD_W1));
  unit_read(pair_reg(pair, RECORD_W2));
  unit_read(pair_reg(pair, PAIR_STATUS));
  #(HALF_PERIOD * 0.2);
endtask

// Pops every record the model holds, reading each word first
task automatic unit_drain(int unsigned pair);
  int unsigned guard;
  guard = 0;
  while (unit_queue[pair].size() > 0 && guard < 2 * UNIT_DEPTH) begin
    unit_read(pair_reg(pair, RECORD_W0));
    unit_read(pair_reg(pair, RECORD_W1));
    unit_read(pair_reg(pair, RECORD_W2));
    reg_write(pair_reg(pair, RECORD_POP), 32'h0);
    guard++;
  end
  unit_read(pair_reg(pair, RECORD_STATUS));
  unit_read(pair_reg(pair, RECORD_W0));
  #(HALF_PERIOD * 0.2);
endtask

// Returns once the model has taken the clear
task automatic unit_clear_pair(int unsigned pair);
  reg_write(pair_reg(pair, PAIR_CTRL), CTRL_CLR_COUNTERS);
  #(HALF_PERIOD * 0.2);
  next_cycle();
endtask

// Raise latency of write errors: the first failing B response of a pair
// to the cycle before irq_error rises from an empty queue
task automatic unit_measure_store_lag(int unsigned pair, int unsigned limit = 20_000);
  longint unsigned start;
  start = cycle;
  while ((unit_first_error[pair] == 0 || unit_irq_rise[pair] == 0) && cycle < start + limit) begin
    next_cycle();
  end
  if (unit_first_error[pair] == 0 || unit_irq_rise[pair] <= unit_first_error[pair]) begin
    fail($sformatf("pair %0d: no store error raise measured (B in %0d, irq_error in %0d)", pair,
                   unit_first_error[pair], unit_irq_rise[pair]));
    unit_store_lag = 0;
  end else begin
    unit_store_lag = int'(unit_irq_rise[pair] - 1 - unit_first_error[pair]);
  end
  $display("pair %0d: store error raised %0d cycles after its B response", pair, unit_store_lag);
  if (unit_store_lag > 8) fail("store error raise latency above 8 cycles");
endtask

task automatic unit_measure_fill_lag(int unsigned pair, int unsigned limit = 20_000);
  longint unsigned start;
  start = cycle;
  while ((unit_first_fill[pair] == 0 || unit_irq_rise[pair] == 0) && cycle < start + limit) begin
    next_cycle();
  end
  if (unit_first_fill[pair] == 0 || unit_irq_rise[pair] <= unit_first_fill[pair]) begin
    fail($sformatf("pair %0d: no fill error raise measured (last beat in %0d, irq_error in %0d)",
                   pair, unit_first_fill[pair], unit_irq_rise[pair]));
    unit_fill_lag = 0;
  end else begin
    unit_fill_lag = int'(unit_irq_rise[pair] - 1 - unit_first_fill[pair]);
  end
  $display("pair %0d: fill error raised %0d cycles after its last beat", pair, unit_fill_lag);
  if (unit_fill_lag > 8) fail("fill error raise latency above 8 cycles");
endtask

// Every pair quiet, its queue emptied and its counters cleared without the
// model, which then starts from the reset state
task automatic unit_start_model();
  logic [31:0] status;
  logic [31:0] word;
  for (int p = 0; p < NUM_PAIRS; p++) unit_wait_quiet(p);
  for (int p = 0; p < NUM_PAIRS; p++) begin
    int unsigned guard;
    guard = 0;
    reg_read(pair_reg(p, RECORD_STATUS), status);
    while (status[2:0] != 0 && guard < 2 * UNIT_DEPTH) begin
      reg_write(pair_reg(p, RECORD_POP), 32'h0);
      reg_read(pair_reg(p, RECORD_STATUS), status);
      guard++;
    end
    reg_write(pair_reg(p, PAIR_CTRL), CTRL_CLR_COUNTERS);
  end
  wait_cycles(2);
  next_cycle();
  unit_reset_state();
  unit_on = 1'b1;
  for (int p = 0; p < NUM_PAIRS; p++) unit_read_pair(p);
endtask

// Reads of the pairs a test did not drive: nothing counted or queued
task automatic unit_check_others(int unsigned pair);
  for (int p = 0; p < NUM_PAIRS; p++) if (p != pair) unit_read_pair(p);
endtask

// Reads that fell in the window around each crossing, by offset from the
// first cycle in which the crossing is visible
function automatic bit unit_window_covered(unit_watch_t watch, logic [11:0] offset, int low,
                                           int high, output bit [7:0] seen);
  longint unsigned visible;
  seen = '0;
  if (!watch.reached) return 1'b0;
  visible = watch.raised + 1;
  foreach (unit_reads[i]) begin
    longint signed delta;
    if (unit_reads[i].pair != watch.pair || unit_reads[i].offset != offset) continue;
    delta = longint'(unit_reads[i].cycle) - longint'(visible);
    if (delta >= low && delta <= high) seen[delta-low] = 1'b1;
  end
  for (int d = 0; d <= high - low; d++) if (!seen[d]) return 1'b0;
  return 1'b1;
endfunction

function automatic void unit_report();
  $display("model: %0d reads and %0d interrupt cycles checked, %0d mismatches, %0d events",
           unit_reads_checked, unit_irq_cycles, unit_mismatches, unit_events_seen);
  $display("model cases: %0d cycles with several pairs, %0d with all four, %0d with several sources of a pair, %0d events lost, %0d pops and %0d clears meeting an event",
           unit_multi_pair, unit_all_pairs, unit_multi_source, unit_lost_events, unit_pop_meets,
           unit_clear_meets);
endfunction

// A failing store program in one resident line: count stores, each one
// followed by an ALU record in about a third of the cases
function automatic mln_tb_program unit_store_program(string name, int unsigned pair,
                                                     int unsigned count,
                                                     logic [39:0] store_base);
  mln_tb_program program_h;
  logic [39:0]   code;
  int unsigned   slot;
  program_h = corner_program(name);
  code      = corner_line(24 + pair, 8 + 16 * pair);
  corner_loop(program_h, code, 8);
  slot = 0;
  for (int unsigned n = 0; n < count; n++) begin
    corner_store(program_h, code + 40'(8 * (slot % 8)), store_base + 40'(8 * (n % 4096)),
                 64'(n));
    slot++;
    if (rng.chance(30)) begin
      corner_alu(program_h, code + 40'(8 * (slot % 8)));
      slot++;
    end
  end
  corner_loop(program_h, code, 8);
  return program_h;
endfunction

function automatic void unit_fail_stores(logic [39:0] base);
  mln_tb_error_rule_t rule;
  rule.id        = '0;
  rule.id_mask   = '0;
  rule.addr      = base;
  rule.addr_mask = 40'hFF_FF00_0000;
  rule.beat      = 0;
  rule.resp      = AXI_RESP_SLVERR;
  rule.count     = 0;
  l2_write_errors.push_back(rule);
endfunction

task automatic unit_monitor_start();
  unit_monitor_on  = 1'b1;
  unit_on          = 1'b0;
  unit_fatal_check = 1'b1;
  unit_store_lag   = UNIT_NO_LAG;
  unit_fill_lag    = UNIT_NO_LAG;
  unit_reset_state();
  unit_reset_results();
  unit_bus_clear();
  for (int p = 0; p < NUM_PAIRS; p++) begin
    unit_store_errors[p] = 0;
    unit_fill_errors[p]  = 0;
  end
endtask

// ============================================================================
// Tests
// ============================================================================

`include "tests/test_record_carry_sweep.svh"
`include "tests/test_record_clear_meets.svh"
`include "tests/test_record_storm_all.svh"

task automatic run_record_model_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "record_carry_sweep": test_record_carry_sweep();
    "record_clear_meets": test_record_clear_meets();
    "record_storm_all":   test_record_storm_all();
    default:              found = 1'b0;
  endcase
endtask

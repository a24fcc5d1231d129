// ============================================================================
// tests_compare_records.svh : comparator and fault record references, tests
// ============================================================================

// ============================================================================
// Settings
// ============================================================================

// verilog_format: off
localparam int unsigned   LOST_MAX          = 255;
localparam int unsigned   COUNTER_MAX       = 65535;
localparam int unsigned   FETCH_HIT_CYCLES  = 3;

// Priority of the control source when several of its events fall due
localparam int unsigned   CONTROL_MISMATCH  = 0;
localparam int unsigned   CONTROL_TOKEN     = 1;

localparam logic [APB_ADDR_W-1:0] PAIR_WINDOW_MASK = 12'h03F;
// verilog_format: on

// ============================================================================
// Cycle alignment
// ============================================================================

// Test steps run a fifth of a half period after the rising edge, where
// cycle already holds the number of the cycle that has just started. A
// driven value set there is seen by the design for the whole cycle.
task automatic next_cycle();
  @(posedge clk);
  #(HALF_PERIOD * 0.2);
endtask

task automatic wait_cycle(longint unsigned when);
  if (cycle > when) fail($sformatf("step planned for cycle %0d, now %0d", when, cycle));
  while (cycle < when) next_cycle();
endtask

// APB transfer whose access phase falls in cycle access; returns in the
// cycle after it
task automatic apb_at(bit write, logic [APB_ADDR_W-1:0] addr, logic [31:0] data,
                      longint unsigned access, output logic [31:0] rdata);
  logic slverr;
  wait_cycle(access - 1);
  u_apb.transfer(write, addr, data, write ? 4'hF : 4'h0, rdata, slverr, 1'b1);
  #(HALF_PERIOD * 0.2);
  if (slverr !== 1'b0) fail($sformatf("APB access to %h in cycle %0d: PSLVERR", addr, access));
  if (cycle != access + 1) begin
    fail($sformatf("APB access to %h planned for cycle %0d ended in cycle %0d", addr, access,
                   cycle - 1));
  end
endtask

task automatic apb_write_at(logic [APB_ADDR_W-1:0] addr, logic [31:0] data,
                            longint unsigned access);
  logic [31:0] ignored;
  apb_at(1'b1, addr, data, access, ignored);
endtask

task automatic apb_read_at(logic [APB_ADDR_W-1:0] addr, longint unsigned access,
                           output logic [31:0] data);
  apb_at(1'b0, addr, '0, access, data);
endtask

// Flips are kept in cycle order, as the core model takes them from the front
function automatic void schedule_flip(int unsigned pair, mln_tb_flip_t flip);
  int position;
  position = shadow_flips[pair].size();
  while (position > 0 && shadow_flips[pair][position-1].cycle > flip.cycle) position--;
  shadow_flips[pair].insert(position, flip);
endfunction

// The shadow's fetch valid is inverted, so the compare of the next cycle
// differs on the fetch channel whatever both cores present
function automatic void schedule_fetch_mismatch(int unsigned pair, longint unsigned when);
  schedule_flip(pair, output_flip(when, 3'b001, 3'b000));
endfunction

// ============================================================================
// Comparator reference state
// ============================================================================

typedef struct {
  longint unsigned latched;
  bit [2:0]        channels;
} lockstep_mismatch_t;

// verilog_format: off
mln_core_out_t      lockstep_main_history [NUM_PAIRS][3];
mln_core_out_t      lockstep_shadow_last  [NUM_PAIRS];
bit                 lockstep_running      [NUM_PAIRS];
bit                 lockstep_latched      [NUM_PAIRS];
longint unsigned    lockstep_latch_cycle  [NUM_PAIRS];
longint unsigned    lockstep_fence_due    [NUM_PAIRS];
longint unsigned    lockstep_quiet_from   [NUM_PAIRS];
longint unsigned    lockstep_release      [NUM_PAIRS];
longint unsigned    lockstep_fence        [NUM_PAIRS];
int unsigned        lockstep_releases     [NUM_PAIRS];
int unsigned        lockstep_fences       [NUM_PAIRS];
int unsigned        lockstep_trace_count  [NUM_PAIRS];
lockstep_mismatch_t lockstep_mismatches   [NUM_PAIRS][$];
bit                 lockstep_ar_waiting;
// verilog_format: on

localparam longint unsigned NEVER = 64'hFFFF_FFFF_FFFF_FFFF;

// ============================================================================
// Fault record reference
// ============================================================================

// Record queues, lost counts and counters of the four pairs, advanced one
// cycle at a time from events whose raise cycle the test knows. A pop or a
// clear written in access phase a acts in a+1 ahead of that cycle's events,
// and the events of one cycle are pushed in source order. Every APB read of
// a record, status or counter register and every cycle of irq_error_o are
// checked against the state of their cycle.

typedef struct {
  tb_record_t record;
  bit         any_syndrome;
  bit         any_way;
} faults_entry_t;

typedef struct {
  int unsigned     pair;
  int unsigned     source;
  int unsigned     rank;
  longint unsigned due;
  faults_entry_t   entry;
} faults_event_t;

// verilog_format: off
bit              faults_on;
faults_entry_t   faults_queue        [NUM_PAIRS][$];
int unsigned     faults_lost         [NUM_PAIRS];
int unsigned     faults_counts       [NUM_PAIRS][EVT_TYPES];
faults_event_t   faults_pending      [$];
bit              faults_pop_now      [NUM_PAIRS];
bit              faults_pop_next     [NUM_PAIRS];
bit              faults_clear_now    [NUM_PAIRS];
bit              faults_clear_next   [NUM_PAIRS];
int unsigned     faults_irq_errors;
int unsigned     faults_read_errors;

// Cases reached, for the tests to require
int unsigned     faults_events       [NUM_PAIRS];
int unsigned     faults_multi_source;
int unsigned     faults_partial_room;
int unsigned     faults_pop_on_full;
int unsigned     faults_clear_meets;
int unsigned     faults_reads_checked;
// verilog_format: on

function automatic void faults_clear();
  faults_pending.delete();
  for (int p = 0; p < NUM_PAIRS; p++) begin
    faults_queue[p].delete();
    faults_lost[p]       = 0;
    faults_pop_now[p]    = 1'b0;
    faults_pop_next[p]   = 1'b0;
    faults_clear_now[p]  = 1'b0;
    faults_clear_next[p] = 1'b0;
    for (int k = 0; k < EVT_TYPES; k++) faults_counts[p][k] = 0;
  end
endfunction

function automatic void faults_reset_cases();
  for (int p = 0; p < NUM_PAIRS; p++) faults_events[p] = 0;
  faults_multi_source  = 0;
  faults_partial_room  = 0;
  faults_pop_on_full   = 0;
  faults_clear_meets   = 0;
  faults_reads_checked = 0;
  faults_irq_errors    = 0;
  faults_read_errors   = 0;
endfunction

function automatic faults_entry_t faults_entry(mln_event_e kind, int unsigned pair,
                                               logic [7:0] syndrome = '0, int way = 0,
                                               int set = 0, logic [ADDR_W-1:0] addr = '0);
  faults_entry_t entry;
  entry.record.kind     = kind;
  entry.record.syndrome = syndrome;
  entry.record.way      = WAY_W'(way);
  entry.record.set      = SET_W'(set);
  entry.record.pair     = PAIR_W'(pair);
  entry.record.addr     = addr;
  entry.any_syndrome    = 1'b0;
  entry.any_way         = 1'b0;
  return entry;
endfunction

function automatic void faults_raise(int unsigned pair, int unsigned source, longint unsigned due,
                                     faults_entry_t entry, int unsigned rank = 0);
  if (!faults_on) return;
  faults_pending.push_back('{pair: pair, source: source, rank: rank, due: due,
                             entry: entry});
endfunction

function automatic void faults_raise_control(int unsigned pair, longint unsigned due,
                                             int unsigned rank, faults_entry_t entry);
  faults_raise(pair, EVT_SRC_CTRL, due, entry, rank);
endfunction

function automatic string faults_describe(faults_entry_t entry);
  return $sformatf("%s syndrome %s way %s set %0d pair %0d address %h", entry.record.kind.name(),
                   entry.any_syndrome ? "any" : $sformatf("%h", entry.record.syndrome),
                   entry.any_way ? "any" : $sformatf("%0d", entry.record.way), entry.record.set,
                   entry.record.pair, entry.record.addr);
endfunction

// Record words of the head entry, and the bits a read must match
function automatic void faults_head_words(int unsigned pair, output logic [31:0] words[3],
                                          output logic [31:0] masks[3], output bit any_syndrome);
  faults_entry_t entry;
  words        = '{default: '0};
  masks        = '{default: '1};
  any_syndrome = 1'b0;
  if (faults_queue[pair].size() == 0) return;
  entry         = faults_queue[pair][0];
  words[0]      = {6'b0, entry.record.pair, 3'b0, entry.record.set, entry.record.way,
                   entry.record.syndrome, entry.record.kind};
  words[1]      = entry.record.addr[31:0];
  words[2]      = {24'b0, entry.record.addr[39:32]};
  any_syndrome  = entry.any_syndrome;
  if (entry.any_syndrome) masks[0][11:4] = '0;
  if (entry.any_way) masks[0][13:12] = '0;
endfunction

function automatic void faults_read_error(string message);
  faults_read_errors++;
  fail(message);
endfunction

// A read returns the values of its access-phase cycle
function automatic void faults_check_read(longint unsigned k, logic [APB_ADDR_W-1:0] addr,
                                          logic [31:0] data);
  int unsigned                  pair;
  logic        [APB_ADDR_W-1:0] offset;
  logic        [          31:0] expected;
  logic        [          31:0] mask;
  logic        [          31:0] words    [3];
  logic        [          31:0] masks    [3];
  bit                           any_syndrome;
  string                        name;

  if (addr < REG_PAIR_BASE || addr >= REG_PAIR_BASE + NUM_PAIRS * REG_PAIR_STRIDE) return;
  pair   = 32'((addr - REG_PAIR_BASE) / REG_PAIR_STRIDE);
  offset = addr & PAIR_WINDOW_MASK;
  mask   = '1;
  faults_head_words(pair, words, masks, any_syndrome);
  case (offset)
    RECORD_STATUS: begin
      name     = "RECORD_STATUS";
      expected = {16'b0, 8'(faults_lost[pair]), 5'b0, 3'(faults_queue[pair].size())};
    end
    RECORD_W0: begin
      name     = "RECORD_W0";
      expected = words[0];
      mask     = masks[0];
      if (any_syndrome && data[11:4] == '0) begin
        faults_read_error($sformatf("pair %0d: RECORD_W0 %h in cycle %0d with a zero syndrome",
                                    pair, data, k));
      end
    end
    RECORD_W1: begin
      name     = "RECORD_W1";
      expected = words[1];
    end
    RECORD_W2: begin
      name     = "RECORD_W2";
      expected = words[2];
    end
    PAIR_STATUS: begin
      name          = "PAIR_STATUS irq_error";
      mask          = 32'h0002_0000;
      expected      = '0;
      expected[17]  = faults_queue[pair].size() != 0;
    end
    default: begin
      int unsigned index;
      if (offset < COUNTER_BASE || offset >= COUNTER_BASE + 4 * (EVT_TYPES / 2)) return;
      index    = 32'((offset - COUNTER_BASE) / 4);
      name     = $sformatf("COUNTER_%0d", index);
      expected = {16'(faults_counts[pair][2*index+1]), 16'(faults_counts[pair][2*index])};
    end
  endcase
  faults_reads_checked++;
  if ((data & mask) !== (expected & mask)) begin
    faults_read_error($sformatf("pair %0d: %s reads %h in cycle %0d, the reference has %h (mask %h)",
                                pair, name, data, k, expected, mask));
    if (faults_queue[pair].size() > 0) begin
      $display("  reference head: %s", faults_describe(faults_queue[pair][0]));
    end
  end
endfunction

// Commands of a write completed in cycle k act in k+1
function automatic void faults_take_write(longint unsigned k, logic [APB_ADDR_W-1:0] addr,
                                          logic [31:0] data);
  int unsigned                  pair;
  logic        [APB_ADDR_W-1:0] offset;
  if (addr < REG_PAIR_BASE || addr >= REG_PAIR_BASE + NUM_PAIRS * REG_PAIR_STRIDE) return;
  pair   = 32'((addr - REG_PAIR_BASE) / REG_PAIR_STRIDE);
  offset = addr & PAIR_WINDOW_MASK;
  if (offset == RECORD_POP) faults_pop_next[pair] = 1'b1;
  if (offset == PAIR_CTRL && data[2]) faults_clear_next[pair] = 1'b1;
  if (offset == PAIR_CTRL && data[0] && lockstep_running[pair]) lockstep_expect_fence(pair, k + 2);
endfunction

function automatic void faults_step(longint unsigned k);
  // State seen in cycle k
  for (int p = 0; p < NUM_PAIRS; p++) begin
    if (irq_error[p] !== (faults_queue[p].size() != 0)) begin
      faults_irq_errors++;
      if (faults_irq_errors <= 8) begin
        fail($sformatf("pair %0d: irq_error %b in cycle %0d with %0d records in the reference", p,
                       irq_error[p], k, faults_queue[p].size()));
      end
    end
  end
  if (apb_psel === 1'b1 && apb_penable === 1'b1 && apb_pready === 1'b1) begin
    if (apb_pwrite !== 1'b1) faults_check_read(k, apb_paddr, apb_prdata);
    else if (apb_pslverr === 1'b0) faults_take_write(k, apb_paddr, apb_pwdata);
  end

  // Commands and events acting in cycle k
  for (int p = 0; p < NUM_PAIRS; p++) begin
    faults_event_t raised  [$];
    int            control;
    bit            full;
    bit [EVT_SRC_N-1:0] sources;

    full = faults_queue[p].size() >= RECORD_DEPTH;
    if (faults_pop_now[p] && faults_queue[p].size() > 0) void'(faults_queue[p].pop_front());
    if (faults_clear_now[p]) begin
      faults_lost[p] = 0;
      for (int t = 0; t < EVT_TYPES; t++) faults_counts[p][t] = 0;
    end

    // One event per source, the control source by rank
    control = -1;
    for (int i = 0; i < faults_pending.size(); i++) begin
      faults_event_t event_i;
      event_i = faults_pending[i];
      if (event_i.pair != p || event_i.due > k) continue;
      if (event_i.source == EVT_SRC_CTRL) begin
        if (control < 0 || event_i.rank < faults_pending[control].rank) control = i;
      end else if (event_i.due < k) begin
        fail($sformatf("reference: pair %0d event %s due in cycle %0d left over in cycle %0d", p,
                       faults_describe(event_i.entry), event_i.due, k));
        faults_pending.delete(i);
        i--;
      end
    end
    sources = '0;
    for (int source = 0; source < EVT_SRC_N; source++) begin
      for (int i = 0; i < faults_pending.size(); i++) begin
        faults_event_t event_i;
        event_i = faults_pending[i];
        if (event_i.pair != p || event_i.source != source || event_i.due > k) continue;
        if (source == EVT_SRC_CTRL && i != control) continue;
        if (sources[source]) begin
          fail($sformatf("reference: pair %0d has two events of source %0d in cycle %0d", p,
                         source, k));
        end
        sources[source] = 1'b1;
        raised.push_back(event_i);
        faults_pending.delete(i);
        if (control > i) control--;
        i--;
      end
    end

    if (raised.size() > 1) faults_multi_source++;
    if (raised.size() > 1 && faults_queue[p].size() < RECORD_DEPTH &&
        faults_queue[p].size() + raised.size() > RECORD_DEPTH) begin
      faults_partial_room++;
    end
    if (raised.size() > 0 && faults_pop_now[p] && full) faults_pop_on_full++;
    if (raised.size() > 0 && faults_clear_now[p]) faults_clear_meets++;
    foreach (raised[i]) begin
      mln_event_e kind;
      kind = raised[i].entry.record.kind;
      faults_events[p]++;
      if (faults_counts[p][kind] < COUNTER_MAX) faults_counts[p][kind]++;
      if (faults_queue[p].size() < RECORD_DEPTH) faults_queue[p].push_back(raised[i].entry);
      else if (faults_lost[p] < LOST_MAX) faults_lost[p]++;
    end
  end

  for (int p = 0; p < NUM_PAIRS; p++) begin
    faults_pop_now[p]    = faults_pop_next[p];
    faults_clear_now[p]  = faults_clear_next[p];
    faults_pop_next[p]   = 1'b0;
    faults_clear_next[p] = 1'b0;
  end
endfunction

// ============================================================================
// Comparator reference
// ============================================================================

// Built from the core ports alone. The compare of cycle k takes the main
// outputs of k-3 and the shadow outputs of k-1, and only while the pair is
// in RUN (main rst_n high). Valid bits are always compared, other fields
// only under their valid. The first difference latches until the next
// release, fences the pair in the next cycle and raises EVT_MISMATCH there.
// A software pair reset with its access phase in a fences in a+2, and a
// test adds the fences of overdraws it causes.

function automatic void lockstep_clear();
  lockstep_ar_waiting = 1'b0;
  for (int p = 0; p < NUM_PAIRS; p++) begin
    for (int k = 0; k < 3; k++) lockstep_main_history[p][k] = '0;
    lockstep_shadow_last[p] = '0;
    lockstep_running[p]     = 1'b0;
    lockstep_latched[p]     = 1'b0;
    lockstep_latch_cycle[p] = 0;
    lockstep_fence_due[p]   = NEVER;
    lockstep_quiet_from[p]  = 0;
    lockstep_release[p]     = 0;
    lockstep_fence[p]       = 0;
  end
endfunction

function automatic void lockstep_reset_counts();
  for (int p = 0; p < NUM_PAIRS; p++) begin
    lockstep_releases[p]    = 0;
    lockstep_fences[p]      = 0;
    lockstep_trace_count[p] = 0;
    lockstep_mismatches[p].delete();
  end
endfunction

function automatic bit [2:0] lockstep_channels(mln_core_out_t main_out, mln_core_out_t shadow_out);
  bit [2:0] channels;
  channels[CHANNEL_FETCH] = main_out.fetch_req.valid !== shadow_out.fetch_req.valid ||
      (main_out.fetch_req.valid === 1'b1 && main_out.fetch_req !== shadow_out.fetch_req);
  channels[CHANNEL_DATA] = main_out.data_req.valid !== shadow_out.data_req.valid ||
      (main_out.data_req.valid === 1'b1 && main_out.data_req !== shadow_out.data_req);
  channels[CHANNEL_RETIRE] = main_out.retire.valid !== shadow_out.retire.valid ||
      (main_out.retire.valid === 1'b1 && main_out.retire !== shadow_out.retire);
  return channels;
endfunction

function automatic void lockstep_expect_fence(int unsigned pair, longint unsigned when);
  if (when < lockstep_fence_due[pair]) lockstep_fence_due[pair] = when;
endfunction

// One cycle of the reference; k is the cycle that ends at this edge
function automatic void lockstep_sample(longint unsigned k);
  for (int p = 0; p < NUM_PAIRS; p++) begin
    mln_core_in_t main_in;
    bit           running;
    main_in = dcls_core[p][ROLE_MAIN];
    running = main_in.rst_n === 1'b1;

    // Release and fence
    if (running && !lockstep_running[p]) begin
      lockstep_latched[p]    = 1'b0;
      lockstep_fence_due[p]  = NEVER;
      lockstep_quiet_from[p] = NEVER;
      lockstep_release[p]    = k;
      lockstep_releases[p]++;
    end
    if (!running && lockstep_running[p]) begin
      if (k != lockstep_fence_due[p]) begin
        fail($sformatf("pair %0d: fence in cycle %0d, the reference expects %s", p, k,
                       lockstep_fence_due[p] == NEVER ? "none" :
                       $sformatf("cycle %0d", lockstep_fence_due[p])));
      end
      lockstep_fence[p]     = k;
      lockstep_fence_due[p] = NEVER;
      if (k + 1 < lockstep_quiet_from[p]) lockstep_quiet_from[p] = k + 1;
      lockstep_fences[p]++;
    end
    if (running && lockstep_fence_due[p] != NEVER && k >= lockstep_fence_due[p]) begin
      fail($sformatf("pair %0d: still in RUN in cycle %0d, the reference fences it in cycle %0d",
                     p, k, lockstep_fence_due[p]));
      lockstep_fence_due[p] = NEVER;
    end

    // Compare of this cycle
    if (running && !lockstep_latched[p]) begin
      bit [2:0] channels;
      channels = lockstep_channels(lockstep_main_history[p][2], lockstep_shadow_last[p]);
      if (channels != '0) begin
        lockstep_latched[p]     = 1'b1;
        lockstep_latch_cycle[p] = k;
        lockstep_mismatches[p].push_back('{latched: k, channels: channels});
        lockstep_expect_fence(p, k + 1);
        if (k + 1 < lockstep_quiet_from[p]) lockstep_quiet_from[p] = k + 1;
        faults_raise_control(p, k + 1, CONTROL_MISMATCH, faults_entry(EVT_MISMATCH, p, channels));
        if (main_in.fetch_ready !== 1'b0 || main_in.data_ready !== 1'b0) begin
          fail($sformatf("pair %0d: mismatch latched in cycle %0d with fetch_ready %b data_ready %b",
                         p, k, main_in.fetch_ready, main_in.data_ready));
        end
      end
    end

    // No new read from the cycle after the latch or the fence
    if (axi_ar.valid === 1'b1 && !lockstep_ar_waiting &&
        32'(axi_ar.id[AXI_ID_W-1:AXI_KIND_W]) == p && k >= lockstep_quiet_from[p]) begin
      fail($sformatf("pair %0d: read %h presented in cycle %0d, after the latch or fence of %0d", p,
                     axi_ar.addr, k, lockstep_quiet_from[p] - 1));
    end

    if (dcls_trace[p].valid === 1'b1) lockstep_trace_count[p]++;

    lockstep_main_history[p][2] = lockstep_main_history[p][1];
    lockstep_main_history[p][1] = lockstep_main_history[p][0];
    lockstep_main_history[p][0] = core_dcls[p][ROLE_MAIN];
    lockstep_shadow_last[p]     = core_dcls[p][ROLE_SHADOW];
    lockstep_running[p]         = running;
  end
  lockstep_ar_waiting = axi_ar.valid === 1'b1 && axi_ar_ready !== 1'b1;
endfunction

// ============================================================================
// Events of the stimulus
// ============================================================================

// A flipped cache word raises its event three cycles after the first fetch
// of it that is accepted after the flip, when no older fetch waits (section
// 4.4). Fetches answered late show such a wait, and an event whose window
// holds one fails as a stimulus that missed its condition.
typedef struct {
  bit                armed;
  bit                by_set;
  logic [ADDR_W-1:0] addr;
  faults_entry_t     entry;
  longint unsigned   accepted;
  longint unsigned   due;
} fetch_watch_t;

typedef struct {
  logic [ADDR_W-1:0] addr;
  longint unsigned   accepted;
} fetch_open_t;

// verilog_format: off
fetch_watch_t      fetch_watch        [NUM_PAIRS];
fetch_open_t       fetch_open         [NUM_PAIRS][$];
longint unsigned   fetch_last_late    [NUM_PAIRS];

// Store and fill errors from the bus, with the raise latency the test
// measured (the specification gives no cycle for these events)
bit                bus_events_on;
int unsigned       store_error_latency;
int unsigned       fill_error_latency;
logic [ADDR_W-1:0] bus_store_addr     [NUM_PAIRS][$];
logic [ADDR_W-1:0] bus_read_addr      [NUM_PAIRS][RD_SRC_N];
bit                bus_read_failed    [NUM_PAIRS][RD_SRC_N];
int unsigned       bus_store_errors   [NUM_PAIRS];
int unsigned       bus_fill_errors    [NUM_PAIRS];

bit                records_monitor_on;
// verilog_format: on

function automatic void fetch_clear(int unsigned pair);
  fetch_open[pair].delete();
  fetch_watch[pair].armed = 1'b0;
endfunction

function automatic void bus_clear();
  for (int p = 0; p < NUM_PAIRS; p++) begin
    bus_store_addr[p].delete();
    for (int k = 0; k < RD_SRC_N; k++) bus_read_failed[p][k] = 1'b0;
  end
endfunction

function automatic void fetch_sample(longint unsigned k);
  for (int p = 0; p < NUM_PAIRS; p++) begin
    mln_core_in_t  main_in;
    mln_core_out_t main_out;
    main_in  = dcls_core[p][ROLE_MAIN];
    main_out = core_dcls[p][ROLE_MAIN];
    if (main_in.rst_n !== 1'b1) begin
      fetch_open[p].delete();
      continue;
    end
    if (main_in.fetch_rsp.valid === 1'b1 && fetch_open[p].size() > 0) begin
      void'(fetch_open[p].pop_front());
    end
    if (fetch_open[p].size() > 0 && fetch_open[p][0].accepted + FETCH_HIT_CYCLES < k) begin
      fetch_last_late[p] = k;
    end

    // Flipped word: the event of its first fetch
    if (fetch_watch[p].armed && fetch_watch[p].due == 0 && main_out.fetch_req.valid === 1'b1 &&
        main_in.fetch_ready === 1'b1 && (fetch_watch[p].by_set ?
        set_of(main_out.fetch_req.addr) == set_of(fetch_watch[p].addr) :
        main_out.fetch_req.addr === fetch_watch[p].addr)) begin
      fetch_watch[p].accepted = k;
      fetch_watch[p].due      = k + FETCH_HIT_CYCLES;
      if (fetch_watch[p].by_set) fetch_watch[p].entry.record.addr = main_out.fetch_req.addr;
      faults_raise(p, EVT_SRC_FETCH, fetch_watch[p].due, fetch_watch[p].entry);
    end
    if (fetch_watch[p].armed && fetch_watch[p].due == k) begin
      fetch_watch[p].armed = 1'b0;
      if (fetch_last_late[p] + 2 * FETCH_HIT_CYCLES >= k) begin
        fail($sformatf("pair %0d: the flipped word %h was fetched in cycle %0d behind a fetch that waited (cycle %0d), so its event cycle is not defined",
                       p, fetch_watch[p].addr, fetch_watch[p].accepted, fetch_last_late[p]));
      end
    end

    if (main_out.fetch_req.valid === 1'b1 && main_in.fetch_ready === 1'b1) begin
      fetch_open[p].push_back('{addr: main_out.fetch_req.addr, accepted: k});
    end
  end
endfunction

function automatic void bus_sample(longint unsigned k);
  if (axi_aw.valid === 1'b1 && axi_aw_ready === 1'b1) begin
    bus_store_addr[axi_aw.id[AXI_ID_W-1:AXI_KIND_W]].push_back(axi_aw.addr);
  end
  if (axi_ar.valid === 1'b1 && axi_ar_ready === 1'b1) begin
    bus_read_addr[axi_ar.id[AXI_ID_W-1:AXI_KIND_W]][axi_ar.id[AXI_KIND_W-1:0]] = axi_ar.addr;
    bus_read_failed[axi_ar.id[AXI_ID_W-1:AXI_KIND_W]][axi_ar.id[AXI_KIND_W-1:0]] = 1'b0;
  end

  if (axi_b.valid === 1'b1 && axi_b_ready === 1'b1) begin
    int unsigned       pair;
    logic [ADDR_W-1:0] addr;
    pair = 32'(axi_b.id[AXI_ID_W-1:AXI_KIND_W]);
    addr = bus_store_addr[pair].size() > 0 ? bus_store_addr[pair].pop_front() : '0;
    if (axi_b.resp[1] === 1'b1) begin
      bus_store_errors[pair]++;
      if (bus_events_on) begin
        faults_raise(pair, EVT_SRC_STORE, k + store_error_latency,
                     faults_entry(EVT_STORE_ERROR, pair, '0, 0, 0, addr));
      end
    end
  end

  if (axi_r.valid === 1'b1 && axi_r_ready === 1'b1) begin
    int unsigned pair;
    int unsigned kind;
    pair = 32'(axi_r.id[AXI_ID_W-1:AXI_KIND_W]);
    kind = 32'(axi_r.id[AXI_KIND_W-1:0]);
    if (axi_r.resp[1] === 1'b1) bus_read_failed[pair][kind] = 1'b1;
    if (axi_r.last === 1'b1 && bus_read_failed[pair][kind]) begin
      logic [ADDR_W-1:0] line;
      faults_entry_t     entry;
      line = bus_read_addr[pair][kind] & CORNER_LINE_MASK;
      if (kind == RD_KIND_DEV) begin
        if (bus_events_on) fail("reference: a device load error has no raise cycle to expect");
      end else begin
        bus_fill_errors[pair]++;
        if (bus_events_on) begin
          entry         = faults_entry(EVT_FILL_ERROR, pair, '0, 0, int'(set_of(line)), line);
          entry.any_way = 1'b1;
          faults_raise(pair, EVT_SRC_FILL, k + fill_error_latency, entry);
        end
      end
      bus_read_failed[pair][kind] = 1'b0;
    end
  end
endfunction

// ============================================================================
// Monitor
// ============================================================================

// Everything restarts with the block reset, where the design empties its
// queues and counters too
always @(posedge clk) begin
  if (records_monitor_on) begin
    if (rst_n !== 1'b1) begin
      lockstep_clear();
      faults_clear();
      bus_clear();
      for (int p = 0; p < NUM_PAIRS; p++) fetch_clear(p);
    end else begin
      fetch_sample(cycle);
      bus_sample(cycle);
      lockstep_sample(cycle);
      if (faults_on) faults_step(cycle);
    end
  end
end

// Every reference on from the next block reset
function automatic void records_monitor_start();
  records_monitor_on = 1'b1;
  faults_on          = 1'b1;
  bus_events_on      = 1'b0;
  lockstep_clear();
  lockstep_reset_counts();
  faults_clear();
  faults_reset_cases();
  bus_clear();
  for (int p = 0; p < NUM_PAIRS; p++) begin
    fetch_clear(p);
    fetch_last_late[p]  = 0;
    bus_store_errors[p] = 0;
    bus_fill_errors[p]  = 0;
    shadow_flips[p].delete();
  end
endfunction

// ============================================================================
// Test steps
// ============================================================================

function automatic void set_idle_noise(bit on);
  for (int p = 0; p < NUM_PAIRS; p++) idle_noise[p] = on;
endfunction

// First cycle of the next RUN of a pair, or now when it runs
task automatic wait_run_cycle(int unsigned pair, int unsigned limit = 20_000);
  longint unsigned start;
  start = cycle;
  while (dcls_core[pair][ROLE_MAIN].rst_n !== 1'b1 && cycle < start + limit) next_cycle();
  if (dcls_core[pair][ROLE_MAIN].rst_n !== 1'b1) begin
    fail($sformatf("pair %0d: not in RUN after %0d cycles", pair, limit));
  end
endtask

task automatic wait_fence_cycle(int unsigned pair, int unsigned limit = 20_000);
  longint unsigned start;
  start = cycle;
  while (dcls_core[pair][ROLE_MAIN].rst_n === 1'b1 && cycle < start + limit) next_cycle();
  if (dcls_core[pair][ROLE_MAIN].rst_n === 1'b1) begin
    fail($sformatf("pair %0d: still in RUN after %0d cycles", pair, limit));
  end
endtask

// In RUN with count more records verified in the same run
task automatic wait_steady(int unsigned pair, int unsigned count, int unsigned limit = 20_000);
  longint unsigned start;
  start = cycle;
  forever begin
    int unsigned     traces;
    longint unsigned released;
    wait_run_cycle(pair, limit);
    next_cycle();
    traces   = lockstep_trace_count[pair];
    released = lockstep_release[pair];
    while (lockstep_trace_count[pair] < traces + count &&
           dcls_core[pair][ROLE_MAIN].rst_n === 1'b1 && cycle < start + limit) begin
      next_cycle();
    end
    if (dcls_core[pair][ROLE_MAIN].rst_n === 1'b1 && lockstep_release[pair] == released &&
        lockstep_trace_count[pair] >= traces + count && !lockstep_latched[pair]) begin
      return;
    end
    if (cycle >= start + limit) begin
      fail($sformatf("pair %0d: no steady run within %0d cycles", pair, limit));
      return;
    end
  end
endtask

// Flips one or two bits of the cached word at addr while no fetch of it is
// in flight, and arms the watch for its event
task automatic flip_fetch_word(int unsigned pair, logic [ADDR_W-1:0] addr, int unsigned first,
                               int second = -1);
  int            way;
  bit            busy;
  faults_entry_t entry;
  do begin
    busy = 1'b0;
    for (int i = 0; i < fetch_open[pair].size(); i++) begin
      if (fetch_open[pair][i].addr == addr) busy = 1'b1;
    end
    if (busy) next_cycle();
  end while (busy);
  way = corner_way_of(pair, addr);
  if (way < 0) begin
    fail($sformatf("pair %0d: line of %h not resident for its flip", pair, addr));
    return;
  end
  corner_flip_word(pair, way, addr, first);
  if (second >= 0) corner_flip_word(pair, way, addr, second);
  entry              = faults_entry(second >= 0 ? EVT_DATA_DOUBLE : EVT_DATA_SINGLE, pair, '0,
                                    way, int'(set_of(addr)), addr);
  entry.any_syndrome = 1'b1;
  fetch_watch[pair]  = '{armed: 1'b1, by_set: 1'b0, addr: addr, entry: entry, accepted: 0,
                         due: 0};
endtask

// Flips one tag bit of the way that holds the line of addr. The next fetch
// into the set finds the bad parity (section 4.3).
task automatic flip_fetch_tag(int unsigned pair, logic [ADDR_W-1:0] addr, int unsigned position);
  int            way;
  bit            busy;
  faults_entry_t entry;
  do begin
    busy = 1'b0;
    for (int i = 0; i < fetch_open[pair].size(); i++) begin
      if (set_of(fetch_open[pair][i].addr) == set_of(addr)) busy = 1'b1;
    end
    if (busy) next_cycle();
  end while (busy);
  way = corner_way_of(pair, addr);
  if (way < 0) begin
    fail($sformatf("pair %0d: line of %h not resident for its tag flip", pair, addr));
    return;
  end
  backdoor_flip_tag(pair, way, set_of(addr), position);
  entry             = faults_entry(EVT_TAG_PARITY, pair, 8'(1 << way), 0, int'(set_of(addr)));
  fetch_watch[pair] = '{armed: 1'b1, by_set: 1'b1, addr: addr, entry: entry, accepted: 0,
                        due: 0};
endtask

task automatic wait_flip_event(int unsigned pair, int unsigned limit = 5000);
  longint unsigned start;
  start = cycle;
  while (fetch_watch[pair].armed && cycle < start + limit) next_cycle();
  if (fetch_watch[pair].armed) begin
    fail($sformatf("pair %0d: flipped word %h not fetched within %0d cycles", pair,
                   fetch_watch[pair].addr, limit));
    fetch_watch[pair].armed = 1'b0;
  end
endtask

// Pops every record of a pair through the registers, which the reference
// checks word by word
task automatic drain_records(int unsigned pair, output int unsigned popped);
  logic [31:0] status;
  logic [31:0] word;
  popped = 0;
  reg_read(pair_reg(pair, RECORD_STATUS), status);
  while (status[2:0] != 0 && popped < 2 * RECORD_DEPTH) begin
    reg_read(pair_reg(pair, RECORD_W0), word);
    reg_read(pair_reg(pair, RECORD_W1), word);
    reg_read(pair_reg(pair, RECORD_W2), word);
    reg_write(pair_reg(pair, RECORD_POP), 32'h0);
    popped++;
    reg_read(pair_reg(pair, RECORD_STATUS), status);
  end
  #(HALF_PERIOD * 0.2);
endtask

// Every counter and the record status of every pair, each read checked
task automatic read_all_counters();
  logic [31:0] data;
  for (int p = 0; p < NUM_PAIRS; p++) begin
    for (int k = 0; k < EVT_TYPES / 2; k++) begin
      reg_read(pair_reg(p, COUNTER_BASE + APB_ADDR_W'(4 * k)), data);
    end
    reg_read(pair_reg(p, RECORD_STATUS), data);
    reg_read(pair_reg(p, PAIR_STATUS), data);
  end
  #(HALF_PERIOD * 0.2);
endtask

// A pair that ran clean: no count, no record, RUN with a full bucket of
// the given depth
task automatic check_untouched(int unsigned pair, int unsigned depth);
  logic [31:0] data;
  for (int k = 0; k < EVT_TYPES / 2; k++) begin
    reg_read(pair_reg(pair, COUNTER_BASE + APB_ADDR_W'(4 * k)), data);
    if (data != '0) fail($sformatf("pair %0d: COUNTER_%0d reads %h", pair, k, data));
  end
  reg_expect(pair_reg(pair, RECORD_STATUS), 32'h0);
  reg_expect(pair_reg(pair, PAIR_STATUS), {16'h0, 4'(depth), 12'h001});
  #(HALF_PERIOD * 0.2);
endtask

// The reference found no fault in any read or interrupt cycle
function automatic void expect_reference_clean(int unsigned min_reads);
  if (faults_reads_checked < min_reads) begin
    fail($sformatf("only %0d register reads checked against the reference, expected %0d",
                   faults_reads_checked, min_reads));
  end
  $display("reference: %0d reads checked, %0d read and %0d interrupt mismatches",
           faults_reads_checked, faults_read_errors, faults_irq_errors);
endfunction

// ============================================================================
// Tests
// ============================================================================

`include "tests/test_compare_idle_payload.svh"
`include "tests/test_compare_clear_fence.svh"
`include "tests/test_record_edges.svh"
`include "tests/test_record_storm.svh"
`include "tests/test_record_saturation.svh"

task automatic run_compare_records_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "compare_idle_payload": test_compare_idle_payload();
    "compare_clear_fence":  test_compare_clear_fence();
    "record_edges":         test_record_edges();
    "record_storm":         test_record_storm();
    "record_saturation":    test_record_saturation();
    default:                found = 1'b0;
  endcase
endtask

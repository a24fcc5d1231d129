// ============================================================================
// tests_rollback_review.svh : rollback review rows, replay slot and corner cases
// ============================================================================

// ============================================================================
// Addresses and settings
// ============================================================================

// verilog_format: off
localparam logic [ADDR_W-1:0] RBREVIEW_DEVICE_WORD = 40'h00_4000_0400;
localparam logic [63:0]       RBREVIEW_VALUE_FLIP  = 64'h0000_0100_0000_0000;
localparam logic [63:0]       RBREVIEW_FETCH_FLIP  = 64'h40;
localparam int unsigned       RBREVIEW_FAULT_TRIES = 8;
localparam int unsigned       RBREVIEW_DEFER_LAG   = 4;
// verilog_format: on

// ============================================================================
// Monitor records
// ============================================================================

// One restore stream on the main core's port
typedef struct {
  longint unsigned start;
  longint unsigned finish;
  int unsigned     words;
  bit              ordered;
  bit              complete;
  bit [63:0]       value     [GOLDEN_WORDS];
} rbreview_restore_t;

typedef struct {
  longint unsigned cycle;
  logic            value;
} rbreview_level_t;

typedef struct {
  longint unsigned cycle;
  mln_retire_t     retire;
} rbreview_retire_t;

// Expected record; syndrome -1 asks for any nonzero value, set -1 for any set
typedef struct {
  mln_event_e        kind;
  int                syndrome;
  int                set;
  logic [ADDR_W-1:0] addr;
} rbreview_event_t;

// A restore after a block or pair reset brings back the reset state and
// goes to its own queue, so that rbreview_restores holds rollbacks only.
// With the scrubber, a golden error that a restore reported is found again by
// the golden scan, once for a single-bit error that it then writes back, and
// on every sweep for a double-bit error while the pair is held. Those repeats
// are accepted, and records they push out of a full queue may be lost.
bit                rbreview_monitor_on;
bit                rbreview_in_restore    [NUM_PAIRS];
bit                rbreview_rolling       [NUM_PAIRS];
bit                rbreview_released      [NUM_PAIRS];
bit                rbreview_reset_sent    [NUM_PAIRS];
bit                rbreview_running       [NUM_PAIRS] [NUM_ROLES];
rbreview_restore_t rbreview_restores      [NUM_PAIRS] [        $];
rbreview_restore_t rbreview_reset_restores[NUM_PAIRS] [        $];
rbreview_event_t   rbreview_echoes        [NUM_PAIRS] [        $];
int unsigned       rbreview_lost_seen     [NUM_PAIRS];
rbreview_level_t   rbreview_defer         [NUM_PAIRS] [        $];
rbreview_retire_t  rbreview_retires       [NUM_PAIRS] [        $];
rbreview_retire_t  rbreview_traces        [NUM_PAIRS] [        $];
logic [ADDR_W-1:0] rbreview_first_fetch   [NUM_PAIRS] [NUM_ROLES] [$];
longint unsigned   rbreview_restore_reads [NUM_PAIRS];

function automatic void rbreview_clear_logs();
  for (int p = 0; p < NUM_PAIRS; p++) begin
    rbreview_in_restore[p]    = 1'b0;
    rbreview_rolling[p]       = 1'b0;
    rbreview_released[p]      = 1'b0;
    rbreview_reset_sent[p]    = 1'b0;
    rbreview_restore_reads[p] = 0;
    rbreview_restores[p].delete();
    rbreview_reset_restores[p].delete();
    rbreview_echoes[p].delete();
    rbreview_lost_seen[p] = 0;
    rbreview_defer[p].delete();
    rbreview_retires[p].delete();
    rbreview_traces[p].delete();
    for (int r = 0; r < NUM_ROLES; r++) begin
      rbreview_running[p][r] = 1'b0;
      rbreview_first_fetch[p][r].delete();
    end
  end
endfunction

// ============================================================================
// Monitor
// ============================================================================

function automatic rbreview_restore_t rbreview_take_word(rbreview_restore_t episode,
                                                         mln_restore_t word);
  if (32'(word.target) != episode.words) episode.ordered = 1'b0;
  if (32'(word.target) < GOLDEN_WORDS) episode.value[word.target] = word.value;
  episode.words++;
  if (word.last === 1'b1) begin
    episode.complete = 1'b1;
    episode.finish   = cycle;
  end
  return episode;
endfunction

function automatic void rbreview_sample_restore(int unsigned p, mln_restore_t word);
  rbreview_restore_t episode;
  if (!rbreview_in_restore[p]) begin
    episode.start    = cycle;
    episode.finish   = 0;
    episode.words    = 0;
    episode.ordered  = 1'b1;
    episode.complete = 1'b0;
    foreach (episode.value[k]) episode.value[k] = '0;
    rbreview_rolling[p] = rbreview_released[p] && !rbreview_reset_sent[p];
    if (rbreview_rolling[p]) rbreview_restores[p].push_back(episode);
    else rbreview_reset_restores[p].push_back(episode);
    rbreview_in_restore[p] = 1'b1;
  end
  if (rbreview_rolling[p]) begin
    rbreview_restores[p][$] = rbreview_take_word(rbreview_restores[p][$], word);
  end else begin
    rbreview_reset_restores[p][$] = rbreview_take_word(rbreview_reset_restores[p][$], word);
  end
endfunction

function automatic void rbreview_sample_pair(int unsigned p);
  mln_core_in_t  main_in;
  mln_core_out_t main_out;
  main_in  = dcls_core[p][ROLE_MAIN];
  main_out = core_dcls[p][ROLE_MAIN];

  // Restore words, and reads that answer while a restore streams
  if (main_in.rst_n !== 1'b1 && main_in.restore.valid === 1'b1) begin
    rbreview_sample_restore(p, main_in.restore);
  end
  if (rbreview_in_restore[p] && axi_r.valid === 1'b1 && axi_r_ready === 1'b1 &&
      32'(axi_r.id[AXI_ID_W-1:AXI_KIND_W]) == p) begin
    rbreview_restore_reads[p]++;
  end

  // First fetch of each core after each release
  for (int r = 0; r < NUM_ROLES; r++) begin
    if (dcls_core[p][r].rst_n !== 1'b1) begin
      rbreview_running[p][r] = 1'b0;
    end else if (!rbreview_running[p][r]) begin
      rbreview_running[p][r] = 1'b1;
      if (r == ROLE_MAIN) begin
        rbreview_released[p]   = 1'b1;
        rbreview_reset_sent[p] = 1'b0;
      end
      rbreview_first_fetch[p][r].push_back(core_dcls[p][r].fetch_req.valid === 1'b1 ?
                                           core_dcls[p][r].fetch_req.addr : '1);
    end
  end

  // Interrupt deferral level and retirements while running
  if (main_in.rst_n === 1'b1) begin
    rbreview_in_restore[p] = 1'b0;
    if (rbreview_defer[p].size() == 0 || rbreview_defer[p][$].value !== main_in.irq_defer) begin
      rbreview_defer[p].push_back('{cycle: cycle, value: main_in.irq_defer});
    end
    if (main_out.retire.valid === 1'b1) begin
      rbreview_retires[p].push_back('{cycle: cycle, retire: main_out.retire});
    end
  end
  if (dcls_trace[p].valid === 1'b1) begin
    rbreview_traces[p].push_back('{cycle: cycle, retire: dcls_trace[p]});
  end
endfunction

always @(negedge clk) begin
  if (rbreview_monitor_on && rst_n === 1'b1) begin
    for (int p = 0; p < NUM_PAIRS; p++) rbreview_sample_pair(p);
  end
end

// ============================================================================
// Monitor queries
// ============================================================================

// Cycle of the main core's record at pc from cycle from on, 0 when none
function automatic longint unsigned rbreview_retire_cycle(int unsigned pair, logic [63:0] pc,
                                                          longint unsigned from);
  for (int i = 0; i < rbreview_retires[pair].size(); i++) begin
    if (rbreview_retires[pair][i].cycle >= from && rbreview_retires[pair][i].retire.pc == pc &&
        rbreview_retires[pair][i].retire.last === 1'b1) begin
      return rbreview_retires[pair][i].cycle;
    end
  end
  return 0;
endfunction

function automatic int unsigned rbreview_record_total(mln_tb_program program_h);
  int unsigned total;
  total = 0;
  foreach (program_h.records[i]) total += record_count(program_h.records[i]);
  return total;
endfunction

function automatic int unsigned rbreview_traces_at(int unsigned pair, logic [63:0] pc);
  int unsigned count;
  count = 0;
  for (int i = 0; i < rbreview_traces[pair].size(); i++) begin
    if (rbreview_traces[pair][i].retire.pc == pc) count++;
  end
  return count;
endfunction

// Device reads of one address, by request cycle
function automatic int unsigned rbreview_device_reads(int unsigned pair, logic [ADDR_W-1:0] addr,
                                                      longint unsigned from = 0,
                                                      longint unsigned to = '1);
  int unsigned count;
  count = 0;
  foreach (corner_reads[i]) begin
    if (corner_reads[i].pair == pair && corner_reads[i].kind == RD_KIND_DEV &&
        corner_reads[i].issued && corner_reads[i].addr == addr && corner_reads[i].request >= from &&
        corner_reads[i].request < to) begin
      count++;
    end
  end
  if (corner_open_valid[pair][RD_KIND_DEV] && corner_open[pair][RD_KIND_DEV].issued &&
      corner_open[pair][RD_KIND_DEV].addr == addr) begin
    count++;
  end
  return count;
endfunction

function automatic int unsigned rbreview_writes_to(int unsigned pair, logic [ADDR_W-1:0] addr,
                                                   longint unsigned from = 0,
                                                   longint unsigned to = '1);
  int unsigned count;
  count = 0;
  foreach (corner_writes[i]) begin
    if (corner_writes[i].pair == pair && corner_writes[i].addr == addr &&
        corner_writes[i].cycle >= from && corner_writes[i].cycle < to) begin
      count++;
    end
  end
  return count;
endfunction

// Level of irq_defer in one cycle of RUN
function automatic logic rbreview_defer_at(int unsigned pair, longint unsigned when);
  logic level;
  level = 1'bx;
  for (int i = 0; i < rbreview_defer[pair].size(); i++) begin
    if (rbreview_defer[pair][i].cycle > when) break;
    level = rbreview_defer[pair][i].value;
  end
  return level;
endfunction

// First cycle in [from, to) with irq_defer at level, 0 when none
function automatic longint unsigned rbreview_defer_find(int unsigned pair, logic level,
                                                        longint unsigned from,
                                                        longint unsigned to);
  if (rbreview_defer_at(pair, from) === level) return from;
  for (int i = 0; i < rbreview_defer[pair].size(); i++) begin
    if (rbreview_defer[pair][i].cycle > from && rbreview_defer[pair][i].cycle < to &&
        rbreview_defer[pair][i].value === level) begin
      return rbreview_defer[pair][i].cycle;
    end
  end
  return 0;
endfunction

// ============================================================================
// Expected golden state from a log
// ============================================================================

// State after the first count instructions of a log
function automatic void rbreview_log_state(mln_tb_program program_h, int unsigned count,
                                           logic [63:0] boot,
                                           output bit [63:0] state[GOLDEN_WORDS]);
  foreach (state[k]) state[k] = '0;
  state[RESTORE_PC] = boot;
  for (int unsigned i = 0; i < count && i < program_h.size(); i++) begin
    mln_tb_commit_t rec;
    rec = program_h.records[i];
    if (rec.rd_file == RD_X && rec.rd_index != 0) begin
      state[int'(RESTORE_X_BASE)+rec.rd_index] = rec.rd_value;
    end
    if (rec.rd_file == RD_F) state[int'(RESTORE_F_BASE)+rec.rd_index] = rec.rd_value;
    for (int unsigned k = 0; k < rec.csr_count && k < RECORDS_MAX; k++) begin
      state[int'(RESTORE_CSR_BASE)+int'(rec.csr_slot[k])] = rec.csr_value[k];
    end
    state[RESTORE_PC] = rec.next_pc;
  end
  state[RESTORE_COUNT] = 64'(count);
endfunction

function automatic void rbreview_check_restore(int unsigned pair, int unsigned index,
                                               bit [63:0] expected[GOLDEN_WORDS], string what);
  rbreview_restore_t episode;
  int unsigned       wrong;
  if (index >= rbreview_restores[pair].size()) begin
    fail($sformatf("pair %0d %s: restore %0d never seen", pair, what, index));
    return;
  end
  episode = rbreview_restores[pair][index];
  if (!episode.complete || !episode.ordered || episode.words != GOLDEN_WORDS) begin
    fail($sformatf(
         "pair %0d %s: restore of %0d words, ordered %b, final word %b",
         pair, what, episode.words, episode.ordered, episode.complete));
  end
  wrong = 0;
  for (int k = 0; k < GOLDEN_WORDS; k++) begin
    if (episode.value[k] !== expected[k]) begin
      wrong++;
      if (wrong <= 4) begin
        fail($sformatf("pair %0d %s: restored word %0d is %h, expected %h", pair, what, k,
                       episode.value[k], expected[k]));
      end
    end
  end
endfunction

// The last restore after a reset holds the reset state of boot
function automatic void rbreview_check_reset_restore(int unsigned pair, logic [63:0] boot,
                                                     string what);
  rbreview_restore_t episode;
  if (rbreview_reset_restores[pair].size() == 0) begin
    fail($sformatf("pair %0d %s: no restore after the reset", pair, what));
    return;
  end
  episode = rbreview_reset_restores[pair][$];
  if (!episode.complete || !episode.ordered || episode.words != GOLDEN_WORDS) begin
    fail($sformatf("pair %0d %s: reset restore of %0d words, ordered %b, final word %b", pair,
                   what, episode.words, episode.ordered, episode.complete));
  end
  for (int k = 0; k < GOLDEN_WORDS; k++) begin
    logic [63:0] expected;
    expected = (k == RESTORE_PC) ? boot : '0;
    if (episode.value[k] !== expected) begin
      fail($sformatf("pair %0d %s: reset restore word %0d is %h, expected %h", pair, what, k,
                     episode.value[k], expected));
    end
  end
endfunction

// ============================================================================
// Test steps
// ============================================================================

task automatic rbreview_start(int unsigned pair, mln_tb_program program_h, bit others_run);
  corner_background(pair, program_h, others_run);
  rbreview_monitor_on = 1'b0;
  rbreview_clear_logs();
  rbreview_monitor_on = 1'b1;
  corner_start();
endtask

task automatic rbreview_pair_reset(int unsigned pair);
  rbreview_reset_sent[pair] = 1'b1;
  corner_pair_reset(pair);
endtask

task automatic rbreview_wait_restore(int unsigned pair, int unsigned index,
                                     int unsigned limit = 200_000);
  longint unsigned start;
  start = cycle;
  while (rbreview_restores[pair].size() <= index && cycle < start + limit) @(posedge clk);
  if (rbreview_restores[pair].size() <= index) begin
    fail($sformatf("pair %0d: restore %0d not started within %0d cycles", pair, index, limit));
  end
endtask

task automatic rbreview_wait_runs(int unsigned pair, int unsigned runs,
                                  int unsigned limit = 200_000);
  longint unsigned start;
  start = cycle;
  while (corner_runs[pair].size() < runs && cycle < start + limit) @(posedge clk);
  if (corner_runs[pair].size() < runs) begin
    fail($sformatf("pair %0d: %0d releases, expected %0d", pair, corner_runs[pair].size(), runs));
  end
endtask

// Next fall of the main core's rst_n, waiting for its release first
task automatic rbreview_wait_fence(int unsigned pair, int unsigned limit = 200_000);
  longint unsigned start;
  start = cycle;
  while (dcls_core[pair][ROLE_MAIN].rst_n !== 1'b1 && cycle < start + limit) @(posedge clk);
  while (dcls_core[pair][ROLE_MAIN].rst_n === 1'b1 && cycle < start + limit) @(posedge clk);
  if (dcls_core[pair][ROLE_MAIN].rst_n === 1'b1) fail($sformatf("pair %0d: never fenced", pair));
endtask

// Shadow fault on the next fetch the main core presents from now on. A try
// that meets no fetch in the shadow's cycle is repeated.
task automatic rbreview_fault_next_fetch(int unsigned pair, output longint unsigned fault_cycle);
  fault_cycle = 0;
  for (int unsigned attempt = 0; attempt < RBREVIEW_FAULT_TRIES; attempt++) begin
    longint unsigned start;
    bit              found;
    found = 1'b0;
    start = cycle;
    while (!found && cycle < start + 5000) begin
      @(negedge clk);
      if (dcls_core[pair][ROLE_MAIN].rst_n === 1'b1 &&
          core_dcls[pair][ROLE_MAIN].fetch_req.valid === 1'b1) begin
        fault_cycle        = cycle + 2;
        shadow_fault[pair] = fault_in_cycle(FAULT_FETCH_ADDR, fault_cycle, RBREVIEW_FETCH_FLIP);
        found              = 1'b1;
      end
    end
    if (!found) break;
    corner_wait_until(fault_cycle + 6);
    if (dcls_core[pair][ROLE_MAIN].rst_n !== 1'b1) return;
  end
  fail($sformatf("pair %0d: no fetch-channel mismatch could be forced", pair));
  fault_cycle = 0;
endtask

// The shadow core presents a retire record for one cycle, whatever its
// reset, which the comparator would flag if it were on.
mln_core_out_t rbreview_glitch;

task automatic rbreview_shadow_glitch(int unsigned pair);
  rbreview_glitch              = '0;
  rbreview_glitch.retire.valid = 1'b1;
  rbreview_glitch.retire.last  = 1'b1;
  rbreview_glitch.retire.pc    = 64'hDEAD_0000;
  @(negedge clk);
  case (pair)
    0: force g_pair[0].g_role[ROLE_SHADOW].u_core.core_o = rbreview_glitch;
    1: force g_pair[1].g_role[ROLE_SHADOW].u_core.core_o = rbreview_glitch;
    2: force g_pair[2].g_role[ROLE_SHADOW].u_core.core_o = rbreview_glitch;
    default: force g_pair[3].g_role[ROLE_SHADOW].u_core.core_o = rbreview_glitch;
  endcase
  @(negedge clk);
  case (pair)
    0: release g_pair[0].g_role[ROLE_SHADOW].u_core.core_o;
    1: release g_pair[1].g_role[ROLE_SHADOW].u_core.core_o;
    2: release g_pair[2].g_role[ROLE_SHADOW].u_core.core_o;
    default: release g_pair[3].g_role[ROLE_SHADOW].u_core.core_o;
  endcase
endtask

task automatic rbreview_status(int unsigned pair, output mln_pair_state_e state,
                               output int unsigned retries, output bit unusable,
                               output bit fatal);
  logic [31:0] data;
  reg_read(pair_reg(pair, PAIR_STATUS), data);
  state    = mln_pair_state_e'(data[2:0]);
  retries  = 32'(data[5:4]);
  unusable = data[16];
  fatal    = data[18];
endtask

// Retry count after the given commits since the last of the rollbacks, or
// -1 where the count is too close to the window to call
function automatic int rbreview_retries_left(int unsigned commits, int unsigned rollbacks);
  if (commits + 2 >= 32'(RETRY_WINDOW_RESET) && commits <= 32'(RETRY_WINDOW_RESET) + 2) return -1;
  return (commits > 32'(RETRY_WINDOW_RESET)) ? 0 : int'(rollbacks);
endfunction

task automatic rbreview_expect_status(int unsigned pair, mln_pair_state_e state, int retries,
                                      string what);
  mln_pair_state_e seen;
  int unsigned     seen_retries;
  bit              unusable;
  bit              fatal;
  bit              fatal_expected;
  rbreview_status(pair, seen, seen_retries, unusable, fatal);
  fatal_expected = state inside {PAIR_HELD, PAIR_FENCED};
  if (seen != state || (retries >= 0 && seen_retries != retries) || fatal != fatal_expected ||
      (state == PAIR_RUN && unusable)) begin
    fail($sformatf(
         "pair %0d %s: %s, retries %0d, unusable %b, irq_fatal %b; expected %s, retries %0d",
         pair, what, seen.name(), seen_retries, unusable, fatal, state.name(), retries));
  end
endtask

// Queued records against the expected ones in any order, and no other
function automatic bit rbreview_is_echo(int unsigned pair, tb_record_t record);
  for (int e = 0; e < rbreview_echoes[pair].size(); e++) begin
    if (record.kind == rbreview_echoes[pair][e].kind &&
        record.set == SET_W'(rbreview_echoes[pair][e].set)) begin
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

function automatic bit rbreview_echo_floods(int unsigned pair);
  for (int e = 0; e < rbreview_echoes[pair].size(); e++) begin
    if (rbreview_echoes[pair][e].kind == EVT_GOLDEN_DOUBLE) return 1'b1;
  end
  return 1'b0;
endfunction

// Queued records against the expected ones in any order, and no other
task automatic rbreview_expect_records(int unsigned pair, rbreview_event_t expected[$],
                                       string what);
  tb_record_t  records[$];
  int unsigned lost;
  bit          used   [];
  if (SCRUBBER_EN) begin
    foreach (expected[e]) begin
      if (expected[e].kind inside {EVT_GOLDEN_SINGLE, EVT_GOLDEN_DOUBLE}) begin
        rbreview_echoes[pair].push_back(expected[e]);
      end
    end
  end
  pop_records(pair, records, lost);
  used = new[records.size()];
  if (rbreview_echo_floods(pair)) rbreview_lost_seen[pair] = lost;
  if (lost != rbreview_lost_seen[pair]) begin
    fail($sformatf("pair %0d %s: %0d records lost", pair, what, lost));
  end
  foreach (expected[e]) begin
    bit found;
    found = 1'b0;
    foreach (records[i]) begin
      if (used[i] || records[i].kind != expected[e].kind || records[i].pair != pair) continue;
      if (records[i].addr !== expected[e].addr) continue;
      if (expected[e].set >= 0 && records[i].set != SET_W'(expected[e].set)) continue;
      if (expected[e].syndrome >= 0 && records[i].syndrome != 8'(expected[e].syndrome)) continue;
      if (expected[e].syndrome < 0 && records[i].syndrome == '0) continue;
      used[i] = 1'b1;
      found   = 1'b1;
      break;
    end
    if (!found) begin
      fail($sformatf("pair %0d %s: no %s record with syndrome %0d set %0d address %h", pair, what,
                     expected[e].kind.name(), expected[e].syndrome, expected[e].set,
                     expected[e].addr));
    end
  end
  foreach (records[i]) begin
    if (!used[i] && !rbreview_is_echo(pair, records[i])) begin
      fail($sformatf("pair %0d %s: unexpected %s record, syndrome %h way %0d set %0d address %h",
                     pair, what, records[i].kind.name(), records[i].syndrome, records[i].way,
                     records[i].set, records[i].addr));
    end
  end
endtask

// Event counters, with repeats of the golden errors that the scrubber finds
// again counted as at least the expected number
task automatic rbreview_expect_counters(int unsigned pair, int unsigned expected[EVT_TYPES]);
  for (int k = 1; k < EVT_TYPES; k++) begin
    int unsigned value;
    mln_event_e  kind;
    bit          echoed;
    kind   = mln_event_e'(k);
    echoed = 1'b0;
    for (int e = 0; e < rbreview_echoes[pair].size(); e++) begin
      if (rbreview_echoes[pair][e].kind == kind) echoed = 1'b1;
    end
    read_counter(pair, kind, value);
    if (echoed ? (value < expected[k]) : (value != expected[k])) begin
      fail($sformatf("pair %0d: %0d %s, expected %s%0d", pair, value, kind.name(),
                     echoed ? "at least " : "", expected[k]));
    end
  end
endtask

function automatic rbreview_event_t rbreview_event(mln_event_e kind, int syndrome = 0, int set = 0,
                                                   logic [ADDR_W-1:0] addr = '0);
  return '{kind: kind, syndrome: syndrome, set: set, addr: addr};
endfunction

// Both cores' first fetch after the last release
function automatic void rbreview_check_first_fetch(int unsigned pair, logic [63:0] pc, string what);
  for (int r = 0; r < NUM_ROLES; r++) begin
    logic [ADDR_W-1:0] seen;
    if (rbreview_first_fetch[pair][r].size() == 0) begin
      fail($sformatf("pair %0d %s: core %0d never released", pair, what, r));
      continue;
    end
    seen = rbreview_first_fetch[pair][r][$];
    if (seen !== {pc[ADDR_W-1:3], 3'b000}) begin
      fail($sformatf("pair %0d %s: core %0d first fetch at %h, expected %h", pair, what, r, seen,
                     {pc[ADDR_W-1:3], 3'b000}));
    end
  end
endfunction

// Golden word flips, one call per bit
task automatic rbreview_flip(int unsigned pair, int unsigned target, int unsigned position);
  $display("%0t pair %0d: golden word %0d bit %0d flipped", $time, pair, target, position);
  backdoor_golden_flip(pair, target, position);
endtask

task automatic rbreview_flip_delta(int unsigned pair, int unsigned position);
  $display("%0t pair %0d: retire count delta bit %0d flipped", $time, pair, position);
  backdoor_golden_flip_delta(pair, position);
endtask

// ============================================================================
// Tests
// ============================================================================

`include "tests/test_rbreview_r3_replay_slverr.svh"
`include "tests/test_rbreview_r4_third_record.svh"
`include "tests/test_rbreview_r5_golden_double.svh"
`include "tests/test_rbreview_r8_retire_count.svh"
`include "tests/test_rbreview_s3_reset_state.svh"
`include "tests/test_rbreview_s4_replay_slot.svh"
`include "tests/test_rbreview_s4_trap_at_load.svh"
`include "tests/test_rbreview_write_burst.svh"
`include "tests/test_rbreview_second_error.svh"
`include "tests/test_rbreview_replay_diverge.svh"
`include "tests/test_rbreview_replay_multi_record.svh"
`include "tests/test_golden_writeback.svh"
`include "tests/test_store_buffer_full.svh"
`include "tests/test_second_error_drain.svh"
`include "tests/test_mismatch_storm.svh"
`include "tests/test_scrub_reset_restore.svh"
`include "tests/test_golden_flip_storm.svh"
`include "tests/test_golden_reset_writeback.svh"

task automatic run_rollback_review_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "rbreview_r3_replay_slverr":  test_rbreview_r3_replay_slverr();
    "rbreview_r4_third_record":   test_rbreview_r4_third_record();
    "rbreview_r5_golden_double":  test_rbreview_r5_golden_double();
    "rbreview_r8_retire_count":   test_rbreview_r8_retire_count();
    "rbreview_s3_reset_state":    test_rbreview_s3_reset_state();
    "rbreview_s4_replay_slot":    test_rbreview_s4_replay_slot();
    "rbreview_s4_trap_at_load":   test_rbreview_s4_trap_at_load();
    "rbreview_write_burst":       test_rbreview_write_burst();
    "rbreview_second_error":      test_rbreview_second_error();
    "rbreview_replay_diverge":    test_rbreview_replay_diverge();
    "rbreview_replay_multi_record": test_rbreview_replay_multi_record();
    "golden_writeback":           test_golden_writeback();
    "store_buffer_full":          test_store_buffer_full();
    "second_error_drain":         test_second_error_drain();
    "mismatch_storm":             test_mismatch_storm(1'b0);
    "mismatch_storm_busy":        test_mismatch_storm(1'b1);
    "scrub_reset_restore":        test_scrub_reset_restore();
    "golden_flip_storm":          test_golden_flip_storm();
    "golden_reset_writeback":     test_golden_reset_writeback();
    default:                      found = 1'b0;
  endcase
  if (found && corner_probe_errors != 0) begin
    foreach (corner_probe_notes[i]) $display("monitor: %s", corner_probe_notes[i]);
    fail($sformatf("%0d bus or fetch events did not match the probe", corner_probe_errors));
  end
endtask

// ============================================================================
// tests_ar_fence.svh : read offers around fences, backpressure and a storm
// ============================================================================

// verilog_format: off
localparam logic [ADDR_W-1:0] OFFER_CODE_BASE      = 40'h00_9C00_0000;
localparam logic [ADDR_W-1:0] OFFER_CODE_STRIDE    = 40'h00_0010_0000;
localparam logic [ADDR_W-1:0] OFFER_ROUND_STRIDE   = 40'h00_0000_2000;
localparam logic [ADDR_W-1:0] OFFER_DEVICE_BASE    = 40'h00_4003_0000;
localparam logic [ADDR_W-1:0] OFFER_DEVICE_STRIDE  = 40'h00_0000_1000;
localparam int unsigned       OFFER_ROUNDS         = 64;

// Transfer forms of the specification, in the AXI4 encodings
localparam int unsigned       OFFER_KIND_DEVICE    = 2;
localparam logic [1:0]        OFFER_BURST_INCR     = 2'b01;
localparam logic [1:0]        OFFER_BURST_WRAP     = 2'b10;
localparam logic [3:0]        OFFER_CACHE_FILL     = 4'b1111;
localparam logic [3:0]        OFFER_CACHE_DEVICE   = 4'b0000;
localparam logic [2:0]        OFFER_PROT_FILL      = 3'b100;
localparam logic [2:0]        OFFER_PROT_DEVICE    = 3'b000;

// Earliest release after the end of a read owed by a drain: the drain ends
// one cycle after the beat (two after a clean fill, whose last row is
// written in the cycle after its beat), and RUN follows 17 cycles later
localparam int unsigned       OFFER_DRAIN_BEAT     = 18;
localparam int unsigned       OFFER_DRAIN_ROW      = 19;
localparam int unsigned       OFFER_DRAIN_FENCE    = 18;

// Known waits, with the margins of ar_contention
localparam int unsigned       OFFER_MISS_DELAY     = 3;
localparam int unsigned       OFFER_FETCH_MARGIN   = 4;
localparam int unsigned       OFFER_BEAT_MARGIN    = 12;
localparam int unsigned       OFFER_LOAD_MARGIN    = 8;
localparam int unsigned       OFFER_TRACE_MARGIN   = 4;
localparam int unsigned       OFFER_GRANT_BOUND    = 3;
localparam int unsigned       OFFER_VICTIM_FILL    = 48;

// One token and no refill within a test, so that the second failed fill
// of a pair overdraws
localparam logic [31:0]       OFFER_ONE_TOKEN      = 32'hFFFF_0001;
localparam int unsigned       OFFER_RETRY_LIMIT    = 3;

// State codes of PAIR_STATUS
localparam int unsigned       OFFER_STATE_HELD     = 4;
localparam int unsigned       OFFER_STATE_FENCED   = 5;
// verilog_format: on

typedef enum int {
  OFFER_CAUSE_NONE,
  OFFER_CAUSE_RESET,
  OFFER_CAUSE_MISMATCH,
  OFFER_CAUSE_OTHER
} offer_cause_e;

typedef struct {
  bit                valid;
  bit                issued;
  bit                error;
  bit                demand;
  bit                owed;
  int unsigned       epoch;
  int unsigned       beats;
  logic [ADDR_W-1:0] addr;
  logic [       7:0] len;
  longint unsigned   offer;
  longint unsigned   handshake;
  longint unsigned   first_error;
  longint unsigned   first_beat;
  longint unsigned   own_grant;
  int unsigned       foreign_beats;
} offer_read_t;

typedef struct {
  logic [ADDR_W-1:0] addr;
  longint unsigned   accept;
} offer_fetch_t;

// ============================================================================
// Monitor state
// ============================================================================

bit                       offer_on;
int unsigned              offer_reset_age;
logic        [ADDR_W-1:0] offer_window        [NUM_PAIRS];

// Reads by ID and the last R beat of each pair
offer_read_t              offer_reads         [NUM_PAIRS] [RD_SRC_N];
longint unsigned          offer_last_beat     [NUM_PAIRS];
bit                       offer_ar_waiting;
bit                       offer_expect_ar;

// Pair state seen at the ports
bit                       offer_run           [NUM_PAIRS];
longint unsigned          offer_release       [NUM_PAIRS];
longint unsigned          offer_fence         [NUM_PAIRS];
offer_cause_e             offer_fence_cause   [NUM_PAIRS];
longint unsigned          offer_latch         [NUM_PAIRS];
longint unsigned          offer_reset_due     [NUM_PAIRS];
bit                       offer_clear_due     [NUM_PAIRS];
int unsigned              offer_owed          [NUM_PAIRS];
longint unsigned          offer_floor         [NUM_PAIRS];
int unsigned              offer_epoch         [NUM_PAIRS];

// Cache, bucket and proof state of each pair's epoch (up to a pair clear)
bit                       offer_clean         [NUM_PAIRS] [bit [ADDR_W-7:0]];
int unsigned              offer_line_reads    [NUM_PAIRS] [bit [ADDR_W-7:0]];
longint unsigned          offer_proven        [NUM_PAIRS];
longint unsigned          offer_failed        [NUM_PAIRS];
longint unsigned          offer_demoted       [NUM_PAIRS];
int unsigned              offer_spent         [NUM_PAIRS];
bit                       offer_overdrawn     [NUM_PAIRS];
int unsigned              offer_retry         [NUM_PAIRS];
bit                       offer_expect_held   [NUM_PAIRS];

// Core requests of the current run
offer_fetch_t             offer_fetches       [NUM_PAIRS] [$];
bit                       offer_demanded      [NUM_PAIRS] [bit [ADDR_W-7:0]];
bit                       offer_load_waiting  [NUM_PAIRS];
bit                       offer_load_read     [NUM_PAIRS];
mln_data_req_t            offer_load          [NUM_PAIRS];
longint unsigned          offer_load_accept   [NUM_PAIRS];
int unsigned              offer_load_need     [NUM_PAIRS];
longint unsigned          offer_load_caught   [NUM_PAIRS];
int unsigned              offer_finals_retired[NUM_PAIRS];
int unsigned              offer_finals_traced [NUM_PAIRS];
bit                       offer_replay_skip   [NUM_PAIRS];

// Comparator built from the ports: main outputs of the last three cycles
mln_core_out_t            offer_main_history  [NUM_PAIRS] [3];
mln_core_out_t            offer_shadow_prev   [NUM_PAIRS];
bit                       offer_shadow_run    [NUM_PAIRS];

// Known waits at the end of the previous cycle and grants seen by each
bit                       offer_wait_device   [NUM_PAIRS];
bit                       offer_wait_any      [NUM_PAIRS];
bit                       offer_waiting       [NUM_PAIRS];
int unsigned              offer_wait_count    [NUM_PAIRS];

// Fresh misses, accepted with only hits ahead and no read open, request
// their read three cycles later
longint unsigned          offer_fresh         [NUM_PAIRS] [bit [ADDR_W-7:0]];
bit                       offer_latency_on;
int unsigned              offer_latency_worst [NUM_PAIRS];
int unsigned              offer_latency_count [NUM_PAIRS];
int unsigned              offer_latency_over  [NUM_PAIRS];
int unsigned              offer_grant_worst   [NUM_PAIRS];
longint unsigned          offer_own_grant     [NUM_PAIRS];

// Expected event counts
int unsigned              offer_events        [NUM_PAIRS] [EVT_TYPES];

// Stimulus reached
int unsigned              offer_count         [NUM_PAIRS] [RD_SRC_N];
int unsigned              offer_prefetches    [NUM_PAIRS];
int unsigned              offer_held_cycles   [NUM_PAIRS];
int unsigned              offer_at_fence      [4];
int unsigned              offer_held_fence    [4];
int unsigned              offer_before_latch;
int unsigned              offer_demoted_grants;
int unsigned              offer_bound_reached;
int unsigned              offer_free_checks;
int unsigned              offer_fences        [4];
int unsigned              offer_device_first;
int unsigned              offer_gap_hist      [4];

// ============================================================================
// Independent decode
// ============================================================================

function automatic logic [ADDR_W-1:0] offer_code(int unsigned pair);
  return OFFER_CODE_BASE + ADDR_W'(pair) * OFFER_CODE_STRIDE;
endfunction

// Code window of each pair, its own program's unless a test moves it
function automatic void offer_default_windows();
  for (int p = 0; p < NUM_PAIRS; p++) offer_window[p] = offer_code(p);
endfunction

function automatic logic [ADDR_W-1:0] offer_device(int unsigned pair);
  return OFFER_DEVICE_BASE + ADDR_W'(pair) * OFFER_DEVICE_STRIDE;
endfunction

// Device region test of the register map section
function automatic bit offer_in_device(logic [ADDR_W-1:0] addr);
  return ((addr ^ device_base) & device_mask) == '0;
endfunction

function automatic logic [2:0] offer_size_code(mln_size_e size);
  return 3'(size);
endfunction

function automatic bit offer_open(int unsigned pair);
  for (int k = 0; k < RD_SRC_N; k++) if (offer_reads[pair][k].valid) return 1'b1;
  return 1'b0;
endfunction

function automatic bit offer_any_proven(int unsigned except, longint unsigned when);
  for (int q = 0; q < NUM_PAIRS; q++) begin
    if (q != except && offer_proven[q] != 0 && offer_proven[q] <= when) return 1'b1;
  end
  return 1'b0;
endfunction

// Demoted pairs, and failed pairs that are not proven while another is,
// get a grant only with no read in flight
function automatic bit offer_restricted(int unsigned pair, longint unsigned when);
  if (offer_demoted[pair] != 0 && when >= offer_demoted[pair]) return 1'b1;
  return offer_failed[pair] != 0 && when >= offer_failed[pair] &&
         (offer_proven[pair] == 0 || offer_proven[pair] > when) && offer_any_proven(pair, when);
endfunction

// ============================================================================
// Monitor steps
// ============================================================================

function automatic void offer_clear_epoch(int unsigned pair);
  offer_epoch[pair]++;
  offer_clean[pair].delete();
  offer_line_reads[pair].delete();
  offer_fresh[pair].delete();
  offer_proven[pair]    = 0;
  offer_failed[pair]    = 0;
  offer_demoted[pair]   = 0;
  offer_spent[pair]     = 0;
  offer_retry[pair]     = 0;
endfunction

function automatic void offer_clear_run(int unsigned pair);
  offer_fetches[pair].delete();
  offer_fresh[pair].delete();
  offer_load_waiting[pair] = 1'b0;
  offer_load_read[pair]    = 1'b0;
  offer_wait_device[pair]  = 1'b0;
  offer_wait_any[pair]     = 1'b0;
  offer_waiting[pair]      = 1'b0;
  offer_wait_count[pair]   = 0;
endfunction

function automatic void offer_clear();
  for (int p = 0; p < NUM_PAIRS; p++) begin
    offer_clear_run(p);
    offer_clear_epoch(p);
    offer_demanded[p].delete();
    offer_run[p]            = 1'b0;
    offer_release[p]        = 0;
    offer_fence[p]          = 0;
    offer_fence_cause[p]    = OFFER_CAUSE_NONE;
    offer_latch[p]          = 0;
    offer_reset_due[p]      = 0;
    offer_clear_due[p]      = 1'b0;
    offer_owed[p]           = 0;
    offer_floor[p]          = 0;
    offer_last_beat[p]      = 0;
    offer_overdrawn[p]      = 1'b0;
    offer_expect_held[p]    = 1'b0;
    offer_replay_skip[p]    = 1'b0;
    offer_finals_retired[p] = 0;
    offer_finals_traced[p]  = 0;
    offer_shadow_run[p]     = 1'b0;
    offer_shadow_prev[p]    = '0;
    for (int h = 0; h < 3; h++) offer_main_history[p][h] = '0;
    for (int k = 0; k < RD_SRC_N; k++) offer_reads[p][k] = '{default: 0};
  end
  offer_ar_waiting = 1'b0;
  offer_expect_ar  = 1'b0;
endfunction

// Token takes of the bucket model: depth D, no refill within the test
function automatic void offer_take(int unsigned pair, int unsigned depth);
  if (offer_spent[pair] >= depth) begin
    if (!offer_overdrawn[pair]) offer_events[pair][EVT_TOKEN_FENCE]++;
    offer_overdrawn[pair]   = 1'b1;
    offer_expect_held[pair] = 1'b0;
  end else begin
    offer_spent[pair]++;
  end
endfunction

// First cycle of a read on AR; its grant was in the cycle before
function automatic void offer_new(longint unsigned now);
  int unsigned       pair;
  int unsigned       kind;
  longint unsigned   grant;
  logic [ADDR_W-7:0] line;
  bit                demand;
  int                oldest;
  offer_read_t       read;

  pair  = 32'(axi_ar.id[AXI_ID_W-1:AXI_KIND_W]);
  kind  = 32'(axi_ar.id[AXI_KIND_W-1:0]);
  grant = now - 1;
  line  = axi_ar.addr[ADDR_W-1:6];
  if (kind >= RD_SRC_N) begin
    fail($sformatf("read of %h with the unused ID %h", axi_ar.addr, axi_ar.id));
    return;
  end
  offer_count[pair][kind]++;

  // Granted only in RUN, before the mismatch latch and never twice per ID
  if (!offer_run[pair]) begin
    fail($sformatf("pair %0d: read of %h on ID %h granted in cycle %0d outside RUN (fence %0d)",
                   pair, axi_ar.addr, axi_ar.id, grant, offer_fence[pair]));
  end
  if (offer_latch[pair] != 0 && grant >= offer_latch[pair]) begin
    fail($sformatf("pair %0d: read of %h granted in cycle %0d, mismatch latched in %0d", pair,
                   axi_ar.addr, grant, offer_latch[pair]));
  end
  if (offer_reads[pair][kind].valid) begin
    fail($sformatf("pair %0d: read of %h on ID %h while the read of %h offered in %0d is open",
                   pair, axi_ar.addr, axi_ar.id, offer_reads[pair][kind].addr,
                   offer_reads[pair][kind].offer));
  end

  // Fields against the request of the pair named by the ID
  demand = 1'b0;
  if (kind == OFFER_KIND_DEVICE) begin
    if (!offer_load_waiting[pair] || offer_load_read[pair]) begin
      fail($sformatf("pair %0d: device read of %h with no unread device load", pair,
                     axi_ar.addr));
    end else if (axi_ar.addr !== offer_load[pair].addr ||
                 axi_ar.size !== offer_size_code(offer_load[pair].size)) begin
      fail($sformatf("pair %0d: device read of %h size %0d, the load waiting is %h size %0d",
                     pair, axi_ar.addr, axi_ar.size, offer_load[pair].addr,
                     offer_size_code(offer_load[pair].size)));
    end
    if ((axi_ar.addr & ~(OFFER_DEVICE_STRIDE - 1)) !== offer_device(pair)) begin
      fail($sformatf("device read of %h with the ID of pair %0d", axi_ar.addr, pair));
    end
    if (axi_ar.len !== 8'd0 || axi_ar.burst !== OFFER_BURST_INCR ||
        axi_ar.cache !== OFFER_CACHE_DEVICE || axi_ar.prot !== OFFER_PROT_DEVICE) begin
      fail($sformatf("pair %0d: device read of %h with len %0d burst %0d cache %b prot %b",
                     pair, axi_ar.addr, axi_ar.len, axi_ar.burst, axi_ar.cache, axi_ar.prot));
    end
    offer_load_read[pair] = 1'b1;
  end else begin
    if (axi_ar.len !== 8'd3 || axi_ar.size !== 3'd4 || axi_ar.burst !== OFFER_BURST_WRAP ||
        axi_ar.cache !== OFFER_CACHE_FILL || axi_ar.prot !== OFFER_PROT_FILL ||
        axi_ar.addr[4:0] !== 5'd0) begin
      fail($sformatf("pair %0d: fill of %h with len %0d size %0d burst %0d cache %b prot %b",
                     pair, axi_ar.addr, axi_ar.len, axi_ar.size, axi_ar.burst, axi_ar.cache,
                     axi_ar.prot));
    end
    if ((axi_ar.addr & ~(OFFER_CODE_STRIDE - 1)) !== offer_window[pair] ||
        offer_in_device({line, 6'b0})) begin
      fail($sformatf("fill of %h with the ID of pair %0d", axi_ar.addr, pair));
    end
    oldest = -1;
    foreach (offer_fetches[pair][i]) begin
      if (offer_fetches[pair][i].addr[ADDR_W-1:6] == line) begin
        oldest = i;
        break;
      end
    end
    if (oldest >= 0 && offer_fetches[pair][oldest].addr[5] == axi_ar.addr[5]) begin
      demand = 1'b1;
    end else if (axi_ar.addr[5] == 1'b0 && offer_demanded[pair].exists(line - 1)) begin
      offer_prefetches[pair]++;
      if (offer_proven[pair] == 0 || offer_proven[pair] > grant) begin
        fail($sformatf("pair %0d: prefetch of %h granted in cycle %0d by an unproven pair", pair,
                       axi_ar.addr, grant));
      end
    end else begin
      fail($sformatf("pair %0d: fill of %h serves no waiting fetch and no prefetch", pair,
                     axi_ar.addr));
    end
    for (int k = 0; k < RD_SRC_N; k++) begin
      if (k != OFFER_KIND_DEVICE && offer_reads[pair][k].valid &&
          offer_reads[pair][k].addr[ADDR_W-1:6] == line) begin
        fail($sformatf("pair %0d: second fill of line %h while one is open", pair, {line, 6'b0}));
      end
    end
    if (offer_clean[pair].exists(line)) begin
      fail($sformatf("pair %0d: fill of line %h, which a clean fill brought", pair, {line, 6'b0}));
    end
    if (!offer_line_reads[pair].exists(line)) offer_line_reads[pair][line] = 0;
    offer_line_reads[pair][line]++;
  end

  // A restricted pair has no read in flight, and a demoted one sees no pair waiting
  if (offer_restricted(pair, grant)) begin
    offer_demoted_grants++;
    if (offer_open(pair) || offer_last_beat[pair] >= grant) begin
      fail($sformatf("pair %0d: demoted or held pair granted in cycle %0d with a read in flight",
                     pair, grant));
    end
    if (offer_demoted[pair] != 0 && grant >= offer_demoted[pair]) begin
      for (int q = 0; q < NUM_PAIRS; q++) begin
        if (q != pair && offer_wait_any[q]) begin
          fail($sformatf("pair %0d: demoted pair granted in cycle %0d while pair %0d waits", pair,
                         grant, q));
        end
      end
    end
  end

  // Inside the pair the device load goes first
  if (offer_wait_device[pair] && kind != OFFER_KIND_DEVICE) begin
    fail($sformatf("pair %0d: fill of %h granted in cycle %0d before the waiting device load",
                   pair, axi_ar.addr, grant));
  end
  if (offer_wait_device[pair] && kind == OFFER_KIND_DEVICE) offer_device_first++;

  // Every waiting pair within four grants, its own included
  for (int q = 0; q < NUM_PAIRS; q++) begin
    if (q == pair || !offer_waiting[q]) continue;
    offer_wait_count[q]++;
    if (offer_wait_count[q] == OFFER_GRANT_BOUND) offer_bound_reached++;
    if (offer_wait_count[q] > OFFER_GRANT_BOUND) begin
      fail($sformatf("pair %0d waits through %0d grants to other pairs (grant %0d to pair %0d)",
                     q, offer_wait_count[q], grant, pair));
    end
  end
  offer_wait_count[pair] = 0;

  read             = '{default: 0};
  read.valid       = 1'b1;
  read.demand      = demand;
  read.epoch       = offer_epoch[pair];
  read.addr        = axi_ar.addr;
  read.len         = axi_ar.len;
  read.offer       = now;
  read.own_grant   = offer_own_grant[pair];
  offer_reads[pair][kind] = read;
  offer_own_grant[pair]   = grant;
endfunction

function automatic void offer_beat(longint unsigned now, int unsigned depth);
  int unsigned       pair;
  int unsigned       kind;
  offer_read_t       read;
  logic [ADDR_W-7:0] line;

  pair = 32'(axi_r.id[AXI_ID_W-1:AXI_KIND_W]);
  kind = 32'(axi_r.id[AXI_KIND_W-1:0]);
  if (kind >= RD_SRC_N || !offer_reads[pair][kind].valid || !offer_reads[pair][kind].issued) begin
    fail($sformatf("R beat on ID %h with no read issued", axi_r.id));
    return;
  end
  read = offer_reads[pair][kind];
  line = read.addr[ADDR_W-1:6];
  if (read.beats == 0) read.first_beat = now;
  read.beats++;

  // Beats of other reads while this one has begun
  for (int q = 0; q < NUM_PAIRS; q++) begin
    for (int k = 0; k < RD_SRC_N; k++) begin
      if ((q != pair || k != kind) && offer_reads[q][k].valid && offer_reads[q][k].beats != 0) begin
        offer_reads[q][k].foreign_beats++;
      end
    end
  end
  if (axi_r.resp[1] === 1'b1 && !read.error) begin
    read.error       = 1'b1;
    read.first_error = now;
    if (kind != OFFER_KIND_DEVICE) begin
      offer_events[pair][EVT_FILL_ERROR]++;
      if (read.epoch == offer_epoch[pair]) begin
        if (offer_failed[pair] == 0) offer_failed[pair] = now + 1;
        // A failed demand fill takes a token in the cycle after its error beat
        if (read.demand) begin
          if (offer_demoted[pair] == 0) offer_demoted[pair] = now + 1;
          offer_take(pair, depth);
        end
      end
    end
  end
  if (axi_r.last !== 1'b1) begin
    offer_reads[pair][kind] = read;
    return;
  end

  // Last beat
  if (read.beats != 32'(read.len) + 1) begin
    fail($sformatf("pair %0d: read of %h ended after %0d beats, len %0d", pair, read.addr,
                   read.beats, read.len));
  end
  offer_last_beat[pair] = now;
  // A clean fill proves the pair also when it ends in a drain
  if (kind != OFFER_KIND_DEVICE && read.epoch == offer_epoch[pair] && !read.error &&
      offer_proven[pair] == 0) begin
    offer_proven[pair] = now + 1;
  end
  if (kind != OFFER_KIND_DEVICE && read.epoch == offer_epoch[pair] && !read.owed) begin
    if (!read.error) begin
      offer_clean[pair][line] = 1'b1;
      // With ARREADY always high a read is granted in every cycle, so a
      // waiting pair is granted within four cycles of its request or of its
      // own last grant, which can serve its device load first. The
      // whole fill latency also holds the R beats of other reads, which the
      // L2 interleaves at random, and is reported only.
      if (offer_latency_on && offer_fresh[pair].exists(line)) begin
        int unsigned latency;
        int unsigned grant_delay;
        latency     = 32'(now + 1 - offer_fresh[pair][line]);
        grant_delay = 32'(read.offer - 1 - ((read.own_grant >= offer_fresh[pair][line]) ?
                                             read.own_grant + 1 : offer_fresh[pair][line]));
        offer_latency_count[pair]++;
        if (latency > offer_latency_worst[pair]) offer_latency_worst[pair] = latency;
        if (grant_delay > offer_grant_worst[pair]) offer_grant_worst[pair] = grant_delay;
        if (latency > OFFER_VICTIM_FILL) offer_latency_over[pair]++;
        if (latency > OFFER_VICTIM_FILL || grant_delay > OFFER_GRANT_BOUND) begin
          $display("pair %0d: fill of %h requested in %0d, AR +%0d, first beat +%0d, last beat +%0d, %0d beats of other reads between",
                   pair, read.addr, offer_fresh[pair][line], read.offer - offer_fresh[pair][line],
                   read.first_beat - offer_fresh[pair][line], now - offer_fresh[pair][line],
                   read.foreign_beats);
        end
        if (grant_delay > OFFER_GRANT_BOUND) begin
          fail($sformatf("pair %0d: fill of %h requested in %0d granted %0d cycles later", pair,
                         read.addr, offer_fresh[pair][line], grant_delay));
        end
      end
    end
  end
  offer_fresh[pair].delete(line);
  if (read.owed) begin
    longint unsigned floor;
    floor = now + ((kind != OFFER_KIND_DEVICE && !read.error) ? OFFER_DRAIN_ROW : OFFER_DRAIN_BEAT);
    if (floor > offer_floor[pair]) offer_floor[pair] = floor;
    offer_owed[pair]--;
  end
  offer_reads[pair][kind] = '{default: 0};
endfunction

// Main core leaves RUN
function automatic void offer_fenced(int unsigned pair, longint unsigned now);
  offer_cause_e cause;
  if (offer_latch[pair] != 0 && now == offer_latch[pair] + 1) cause = OFFER_CAUSE_MISMATCH;
  else if (offer_reset_due[pair] == now) cause = OFFER_CAUSE_RESET;
  else cause = OFFER_CAUSE_OTHER;
  if (offer_latch[pair] != 0 && now > offer_latch[pair] + 1) begin
    fail($sformatf("pair %0d: mismatch latched in %0d, fence in %0d", pair, offer_latch[pair],
                   now));
  end
  offer_fence[pair]       = now;
  offer_fence_cause[pair] = cause;
  offer_fences[cause]++;
  offer_floor[pair] = now + OFFER_DRAIN_FENCE;

  // Reads granted before the fence are issued, and the drain waits for them
  for (int k = 0; k < RD_SRC_N; k++) begin
    if (!offer_reads[pair][k].valid) continue;
    offer_reads[pair][k].owed = 1'b1;
    offer_owed[pair]++;
    if (offer_reads[pair][k].offer == now) offer_at_fence[cause]++;
    else if (!offer_reads[pair][k].issued) offer_held_fence[cause]++;
  end

  // A mismatch drain at the retry limit ends in HELD
  if (cause == OFFER_CAUSE_MISMATCH && ROLLBACK_EN && offer_retry[pair] >= OFFER_RETRY_LIMIT &&
      !offer_overdrawn[pair]) begin
    offer_expect_held[pair] = 1'b1;
  end
  offer_clear_run(pair);
endfunction

// Main core back in RUN
function automatic void offer_released(int unsigned pair, longint unsigned now);
  bit cleared;
  if (offer_fence[pair] != 0) begin
    if (offer_owed[pair] != 0) begin
      fail($sformatf("pair %0d: released in %0d with %0d reads granted before its fence open",
                     pair, now, offer_owed[pair]));
    end
    if (now < offer_floor[pair]) begin
      fail($sformatf("pair %0d: released in %0d, before the drain could end (%0d at the earliest)",
                     pair, now, offer_floor[pair]));
    end
  end
  cleared = offer_fence[pair] == 0 || offer_clear_due[pair] || !ROLLBACK_EN;
  if (cleared) begin
    offer_clear_epoch(pair);
  end else begin
    offer_retry[pair]++;
    if (offer_fence_cause[pair] == OFFER_CAUSE_MISMATCH && offer_expect_held[pair]) begin
      fail($sformatf("pair %0d: released after its mismatch at the retry limit", pair));
    end
  end
  offer_replay_skip[pair] = ROLLBACK_EN && !cleared;
  offer_release[pair]     = now;
  offer_clear_due[pair]   = 1'b0;
  offer_latch[pair]       = 0;
  offer_overdrawn[pair]   = 1'b0;
  offer_expect_held[pair] = 1'b0;
  offer_finals_retired[pair] = 0;
  offer_finals_traced[pair]  = 0;
  offer_demanded[pair].delete();
  offer_clear_run(pair);
endfunction

function automatic bit offer_outputs_differ(mln_core_out_t main_out, mln_core_out_t shadow_out);
  if (main_out.fetch_req.valid !== shadow_out.fetch_req.valid ||
      main_out.data_req.valid !== shadow_out.data_req.valid ||
      main_out.retire.valid !== shadow_out.retire.valid) begin
    return 1'b1;
  end
  if (main_out.fetch_req.valid === 1'b1 && main_out.fetch_req !== shadow_out.fetch_req) return 1'b1;
  if (main_out.data_req.valid === 1'b1 && main_out.data_req !== shadow_out.data_req) return 1'b1;
  return main_out.retire.valid === 1'b1 && main_out.retire !== shadow_out.retire;
endfunction

function automatic void offer_sample_pair(int unsigned p, longint unsigned now);
  mln_core_in_t  main_in;
  mln_core_out_t main_out;
  bit            running;
  main_in  = dcls_core[p][ROLE_MAIN];
  main_out = core_dcls[p][ROLE_MAIN];
  running  = main_in.rst_n === 1'b1;

  // A software reset fences a running pair two cycles after its access phase
  if (offer_reset_due[p] == now && offer_run[p] && running) begin
    fail($sformatf("pair %0d: no fence in cycle %0d after the pair reset", p, now));
  end
  if (offer_run[p] && !running) offer_fenced(p, now);
  if (!offer_run[p] && running) offer_released(p, now);
  offer_run[p] = running;

  // The compare of cycle k takes the main output of k-3 and the shadow's of k-1
  if (running && offer_latch[p] == 0 && offer_shadow_run[p] &&
      offer_outputs_differ(offer_main_history[p][2], offer_shadow_prev[p])) begin
    offer_latch[p] = now;
    offer_events[p][EVT_MISMATCH]++;
    for (int k = 0; k < RD_SRC_N; k++) begin
      if (offer_reads[p][k].valid && offer_reads[p][k].offer == now) offer_before_latch++;
    end
  end
  offer_main_history[p][2] = offer_main_history[p][1];
  offer_main_history[p][1] = offer_main_history[p][0];
  offer_main_history[p][0] = main_out;
  offer_shadow_prev[p]     = core_dcls[p][ROLE_SHADOW];
  offer_shadow_run[p]      = dcls_core[p][ROLE_SHADOW].rst_n === 1'b1;

  if (dcls_trace[p].valid === 1'b1 && dcls_trace[p].last === 1'b1) offer_finals_traced[p]++;
  if (!running) return;

  // Fetches in order, the responses of a cycle before its accept
  if (main_in.fetch_rsp.valid === 1'b1 && offer_fetches[p].size() > 0) begin
    void'(offer_fetches[p].pop_front());
  end
  if (main_out.fetch_req.valid === 1'b1 && main_in.fetch_ready === 1'b1) begin
    logic [ADDR_W-7:0] line;
    bit                only_hits;
    line      = main_out.fetch_req.addr[ADDR_W-1:6];
    only_hits = 1'b1;
    foreach (offer_fetches[p][i]) begin
      if (!offer_clean[p].exists(offer_fetches[p][i].addr[ADDR_W-1:6])) only_hits = 1'b0;
    end
    if (only_hits && !offer_open(p) &&
        !offer_line_reads[p].exists(line) && !offer_clean[p].exists(line) &&
        !offer_restricted(p, now) && offer_latch[p] == 0 &&
        offer_last_beat[p] + OFFER_FETCH_MARGIN <= now && !offer_fresh[p].exists(line)) begin
      offer_fresh[p][line] = now + OFFER_MISS_DELAY;
    end
    offer_fetches[p].push_back('{addr: main_out.fetch_req.addr, accept: now});
    offer_demanded[p][line] = 1'b1;
  end

  // Device load and the records ahead of it
  if (main_in.load_rsp.valid === 1'b1) begin
    offer_load_waiting[p] = 1'b0;
    offer_replay_skip[p]  = 1'b0;
  end
  if (main_out.retire.valid === 1'b1 && main_out.retire.last === 1'b1) offer_finals_retired[p]++;
  if (main_out.data_req.valid === 1'b1 && main_in.data_ready === 1'b1 &&
      main_out.data_req.load === 1'b1) begin
    offer_load_waiting[p] = 1'b1;
    offer_load_read[p]    = 1'b0;
    offer_load[p]         = main_out.data_req;
    offer_load_accept[p]  = now;
    offer_load_need[p]    = offer_finals_retired[p];
    offer_load_caught[p]  = 0;
  end
  if (offer_load_waiting[p] && offer_load_caught[p] == 0 &&
      offer_finals_traced[p] >= offer_load_need[p]) begin
    offer_load_caught[p] = now;
  end
endfunction

// Reads a pair is known to have waiting at the arbiter at the end of this
// cycle. Each rule holds only after the latest cycle the specification
// allows, so the set can miss reads but never holds one that is not there.
function automatic void offer_known_waits(int unsigned p, longint unsigned now);
  bit line_wait;
  offer_wait_device[p] = 1'b0;
  line_wait            = 1'b0;
  if (offer_run[p] && offer_latch[p] == 0 && !offer_restricted(p, now)) begin
    if (offer_load_waiting[p] && !offer_load_read[p] && !offer_replay_skip[p] &&
        offer_load_accept[p] + OFFER_LOAD_MARGIN <= now && offer_load_caught[p] != 0 &&
        offer_load_caught[p] + OFFER_TRACE_MARGIN <= now) begin
      offer_wait_device[p] = 1'b1;
    end
    // A fresh miss from its request cycle, any other miss once it is old
    foreach (offer_fresh[p][line]) begin
      if (offer_fresh[p][line] <= now && !offer_line_reads[p].exists(line)) line_wait = 1'b1;
    end
    if (!line_wait && !offer_open(p) && (offer_last_beat[p] == 0 ||
                           offer_last_beat[p] + OFFER_BEAT_MARGIN <= now)) begin
      foreach (offer_fetches[p][i]) begin
        logic [ADDR_W-7:0] line;
        line = offer_fetches[p][i].addr[ADDR_W-1:6];
        if (offer_clean[p].exists(line)) continue;
        line_wait = offer_fetches[p][i].accept + OFFER_FETCH_MARGIN <= now &&
                    !offer_line_reads[p].exists(line);
        break;
      end
    end
  end
  offer_wait_any[p] = offer_wait_device[p] || line_wait;
  if (offer_wait_any[p]) begin
    if (!offer_waiting[p]) offer_wait_count[p] = 0;
    offer_waiting[p] = 1'b1;
  end else begin
    offer_waiting[p] = 1'b0;
  end
endfunction

function automatic void offer_sample(int unsigned depth);
  longint unsigned now;
  bit              any_wait;
  now = cycle;

  if (rst_n !== 1'b1) offer_reset_age = 0;
  else if (offer_reset_age < 1000) offer_reset_age++;
  if (offer_reset_age <= 2) begin
    offer_clear();
    return;
  end

  // The AR register was free with a read waiting
  if (offer_expect_ar && axi_ar.valid !== 1'b1) begin
    fail($sformatf("no AR in cycle %0d, although the AR register was free and a read waited",
                   now));
  end

  // Software pair resets, from the completed access phase
  if (apb_psel === 1'b1 && apb_penable === 1'b1 && apb_pready === 1'b1 && apb_pwrite === 1'b1 &&
      apb_pslverr === 1'b0 && apb_pwdata[0] === 1'b1) begin
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (apb_paddr == pair_reg(p, PAIR_CTRL)) begin
        offer_reset_due[p] = now + 2;
        offer_clear_due[p] = 1'b1;
      end
    end
  end

  // Offers and handshakes
  if (axi_ar.valid === 1'b1 && !offer_ar_waiting) offer_new(now);
  if (axi_ar.valid === 1'b1 && axi_ar.id[AXI_KIND_W-1:0] != 2'd3) begin
    int unsigned p;
    int unsigned k;
    p = 32'(axi_ar.id[AXI_ID_W-1:AXI_KIND_W]);
    k = 32'(axi_ar.id[AXI_KIND_W-1:0]);
    if (axi_ar_ready === 1'b1) begin
      if (offer_reads[p][k].valid) begin
        offer_reads[p][k].issued    = 1'b1;
        offer_reads[p][k].handshake = now;
      end
    end else begin
      offer_held_cycles[p]++;
    end
  end
  offer_ar_waiting = axi_ar.valid === 1'b1 && axi_ar_ready !== 1'b1;

  if (axi_r.valid === 1'b1 && axi_r_ready === 1'b1) offer_beat(now, depth);

  // Core ports, then the waits the next cycle owes an AR to
  for (int p = 0; p < NUM_PAIRS; p++) offer_sample_pair(p, now);
  any_wait = 1'b0;
  for (int p = 0; p < NUM_PAIRS; p++) begin
    offer_known_waits(p, now);
    any_wait |= offer_wait_any[p];
  end
  offer_expect_ar = any_wait && axi_ar.valid !== 1'b1;
  if (offer_expect_ar) offer_free_checks++;
endfunction

int unsigned offer_depth = 8;

always @(posedge clk) begin
  if (offer_on) offer_sample(offer_depth);
end

function automatic void offer_reset_stats();
  for (int p = 0; p < NUM_PAIRS; p++) begin
    for (int k = 0; k < RD_SRC_N; k++) offer_count[p][k] = 0;
    for (int e = 0; e < EVT_TYPES; e++) offer_events[p][e] = 0;
    offer_prefetches[p]    = 0;
    offer_held_cycles[p]   = 0;
    offer_latency_worst[p] = 0;
    offer_latency_count[p] = 0;
    offer_latency_over[p]  = 0;
    offer_grant_worst[p]   = 0;
    offer_own_grant[p]     = 0;
  end
  for (int c = 0; c < 4; c++) begin
    offer_at_fence[c]   = 0;
    offer_held_fence[c] = 0;
    offer_fences[c]     = 0;
  end
  offer_before_latch   = 0;
  offer_demoted_grants = 0;
  offer_bound_reached  = 0;
  offer_free_checks    = 0;
  offer_device_first   = 0;
endfunction

// ============================================================================
// Programs
// ============================================================================

// A home line looped first proves the pair. Each round enters a fresh line
// at a random word, runs into the next line, which a prefetch can bring,
// mostly ends with a device load of 1 to 8 bytes and then loops in the home
// line. Every fresh line sits in a set of its own, so no fill evicts a line
// the program still uses.
function automatic mln_tb_program offer_program(int unsigned pair, string name,
                                                output logic [ADDR_W-1:0] lines[$]);
  mln_tb_program               program_h;
  logic          [ADDR_W-1:0] code;
  int unsigned                 sizes     [4] = '{1, 2, 4, 8};
  int unsigned                 loads;

  program_h = corner_program(name);
  code      = offer_code(pair);
  loads     = 0;
  lines.delete();
  corner_loop(program_h, code, 2);

  for (int unsigned round = 0; round < OFFER_ROUNDS; round++) begin
    logic        [ADDR_W-1:0] line;
    logic        [ADDR_W-1:0] word;
    int unsigned              first;
    int unsigned              tail;
    int unsigned              home;

    line  = code + OFFER_ROUND_STRIDE * ADDR_W'(round + 1) +
            ADDR_W'(CORNER_LINE_BYTES) * ADDR_W'((5 * round) % CACHE_SETS);
    lines.push_back(line);
    first = rng.below(8);
    tail  = rng.below(7);
    corner_words(program_h, line, first, 8 - first);
    corner_words(program_h, line + ADDR_W'(CORNER_LINE_BYTES), 0, tail);

    if (rng.chance(75)) begin
      int unsigned size;
      size = sizes[loads % 4];
      word = offer_device(pair) + ADDR_W'(16 * (loads % 200));
      corner_put(word, {rng.next(), rng.next()});
      corner_put(word + 8, {rng.next(), rng.next()});
      ar_device_load(program_h, line + ADDR_W'(CORNER_LINE_BYTES + 8 * tail),
                     word + ADDR_W'(size * rng.below(16 / size)), size);
      loads++;
    end

    home = rng.below(25);
    corner_words(program_h, code, rng.below(8), home);
  end
  return program_h;
endfunction

// Failed fills of one fresh line, on a beat after the critical half. The
// first takes the only token and the refetch of the rest of the line
// overdraws it, and so again in the run after the pair reset.
function automatic void offer_plan_overdraw(int unsigned pair, logic [ADDR_W-1:0] line);
  mln_tb_error_rule_t rule;
  rule.id        = AXI_ID_W'(pair << AXI_KIND_W);
  rule.id_mask   = 4'b1110;
  rule.addr      = line;
  rule.addr_mask = CORNER_LINE_MASK;
  rule.beat      = rng.range(2, 3);
  rule.resp      = rng.chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
  rule.count     = 4;
  l2_read_errors.push_back(rule);
endfunction

// ============================================================================
// Shared steps
// ============================================================================

task automatic offer_wait_mid(longint unsigned when);
  while (cycle < when) @(negedge clk);
endtask

// Pairs that are fenced or held are reset by software, and the expected
// state is checked first
task automatic offer_reset_fatal();
  for (int p = 0; p < NUM_PAIRS; p++) begin
    mln_pair_state_e state;
    if (irq_fatal[p] !== 1'b1) continue;
    read_pair_state(p, state);
    if (offer_expect_held[p] && 32'(state) != OFFER_STATE_HELD) begin
      fail($sformatf("pair %0d: state %0d after its mismatch at the retry limit, expected HELD",
                     p, state));
    end else if (!offer_expect_held[p] && 32'(state) != OFFER_STATE_FENCED) begin
      fail($sformatf("pair %0d: state %0d with irq_fatal, expected FENCED", p, state));
    end
    if (32'(state) == OFFER_STATE_HELD) offer_events[p][EVT_HELD]++;
    offer_expect_held[p] = 1'b0;
    reg_write(pair_reg(p, PAIR_CTRL), CTRL_RESET);
  end
endtask

// Every counter of a pair against the events the monitor expects
task automatic offer_check_counters();
  for (int p = 0; p < NUM_PAIRS; p++) begin
    int unsigned expected[EVT_TYPES];
    foreach (expected[k]) expected[k] = offer_events[p][k];
    $display("pair %0d: %0d mismatches, %0d fill errors, %0d token fences, %0d held expected", p,
             expected[EVT_MISMATCH], expected[EVT_FILL_ERROR], expected[EVT_TOKEN_FENCE],
             expected[EVT_HELD]);
    corner_expect_counters(p, expected);
  end
endtask

function automatic void offer_report(string label);
  for (int p = 0; p < NUM_PAIRS; p++) begin
    $display("%s: pair %0d offers %0d + %0d fills (%0d prefetches), %0d device, %0d cycles held on AR",
             label, p, offer_count[p][0], offer_count[p][1], offer_prefetches[p],
             offer_count[p][OFFER_KIND_DEVICE], offer_held_cycles[p]);
  end
  $display("%s: fences by reset %0d, mismatch %0d, other %0d; offered in the fence cycle %0d/%0d/%0d, held on AR across it %0d/%0d/%0d, offered in the latch cycle %0d",
           label, offer_fences[OFFER_CAUSE_RESET], offer_fences[OFFER_CAUSE_MISMATCH],
           offer_fences[OFFER_CAUSE_OTHER], offer_at_fence[OFFER_CAUSE_RESET],
           offer_at_fence[OFFER_CAUSE_MISMATCH], offer_at_fence[OFFER_CAUSE_OTHER],
           offer_held_fence[OFFER_CAUSE_RESET], offer_held_fence[OFFER_CAUSE_MISMATCH],
           offer_held_fence[OFFER_CAUSE_OTHER], offer_before_latch);
  $display("%s: %0d restricted grants, %0d waits of three grants, %0d cycles owing an AR, %0d device loads first",
           label, offer_demoted_grants, offer_bound_reached, offer_free_checks,
           offer_device_first);
endfunction

task automatic offer_start(mln_tb_program program_h[NUM_PAIRS], logic [31:0] bucket);
  for (int p = 0; p < NUM_PAIRS; p++) assign_program(p, program_h[p].name);
  offer_reset_stats();
  offer_on = 1'b1;
  block_reset();
  first_access_after_block_reset();
  reg_write(REG_BUCKET, bucket);
  offer_depth = 32'(bucket[3:0]);
  if (ROLLBACK_EN) reg_write(REG_RETRY_WINDOW, 32'h0);
endtask

// Runs until every program has retired, been verified and written,
// resetting pairs that an overdraw fenced or the retry limit held
task automatic offer_finish(longint unsigned limit = 400_000);
  longint unsigned start;
  start = cycle;
  l2_ar_hold = 1'b0;
  while (!(cores_done() && u_scoreboard.all_complete())) begin
    wait_cycles(64);
    offer_reset_fatal();
    if (cycle - start > limit) begin
      fail($sformatf("programs not finished after %0d cycles", limit));
      for (int p = 0; p < NUM_PAIRS; p++) begin
        $display("pair %0d: main %0d shadow %0d retired, %0d verified", p,
                 core_retired[p][ROLE_MAIN], core_retired[p][ROLE_SHADOW],
                 pair_ref[p].trace_index);
      end
      break;
    end
  end
  $display("%0t programs done after %0d cycles", $time, cycle - start);
endtask

// ============================================================================
// Tests
// ============================================================================

`include "tests/test_ar_fence.svh"
`include "tests/test_ar_backpressure.svh"
`include "tests/test_ar_storm.svh"

task automatic run_ar_fence_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "ar_fence":        test_ar_fence();
    "ar_backpressure": test_ar_backpressure();
    "ar_storm":        test_ar_storm();
    default:           found = 1'b0;
  endcase
endtask

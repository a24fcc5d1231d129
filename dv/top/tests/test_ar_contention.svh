// ============================================================================
// test_ar_contention.svh : AR grants of four pairs under held ARREADY
// ============================================================================

// verilog_format: off
localparam logic [ADDR_W-1:0] CONTENTION_CODE_BASE     = 40'h00_9600_0000;
localparam logic [ADDR_W-1:0] CONTENTION_CODE_STRIDE   = 40'h00_0010_0000;
localparam logic [ADDR_W-1:0] CONTENTION_ROUND_STRIDE  = 40'h00_0000_2000;
localparam logic [ADDR_W-1:0] CONTENTION_DEVICE_BASE   = 40'h00_4001_0000;
localparam logic [ADDR_W-1:0] CONTENTION_DEVICE_STRIDE = 40'h00_0000_1000;
localparam int unsigned       CONTENTION_ROUNDS        = 28;
localparam int unsigned       CONTENTION_PRELUDE       = 6;
localparam int unsigned       CONTENTION_ERROR_PAIR    = 3;
localparam int unsigned       CONTENTION_ERROR_ROUND   = CONTENTION_ROUNDS + 4;
localparam logic [31:0]       CONTENTION_WEIGHTS       = 32'h0000_1114;

// Cycles after which a request is known to wait at the arbiter
localparam int unsigned       CONTENTION_MISS_DELAY    = 3;
localparam int unsigned       CONTENTION_FETCH_MARGIN  = 4;
localparam int unsigned       CONTENTION_BEAT_MARGIN   = 12;
localparam int unsigned       CONTENTION_LOAD_MARGIN   = 8;
localparam int unsigned       CONTENTION_TRACE_MARGIN  = 4;

// Release after the block reset, cycle 0 being the first cycle out of it
localparam int unsigned       CONTENTION_RELEASE_BASE  = 16;
localparam int unsigned       CONTENTION_RELEASE_FIRST = 148;
localparam int unsigned       CONTENTION_RELEASE_LAST  = 150;

// Least stimulus a run must reach
localparam int unsigned       CONTENTION_MIN_EXACT     = 40;
localparam int unsigned       CONTENTION_MIN_ORDER     = 20;
localparam int unsigned       CONTENTION_MIN_BUSY      = 4;
localparam int unsigned       CONTENTION_MIN_LONG      = 8;
localparam int unsigned       CONTENTION_MIN_BOUND     = 10;
// verilog_format: on

// ============================================================================
// Monitor state
// ============================================================================

typedef struct {
  bit                open;
  bit                error;
  logic [ADDR_W-7:0] line;
  longint unsigned   grant;
} contention_read_t;

typedef struct {
  logic [ADDR_W-1:0] addr;
  longint unsigned   accept;
} contention_fetch_t;

// Reads known to wait at the arbiter at the end of one cycle
typedef struct {
  bit                any;
  bit                device;
  bit                line_valid;
  logic [ADDR_W-7:0] line;
} contention_waits_t;

bit                       contention_on;
bit                       contention_order_on;
int unsigned              contention_weight          [NUM_PAIRS];
int unsigned              contention_reset_age;
longint unsigned          contention_cycle0;
bit                       contention_running         [NUM_PAIRS];
longint unsigned          contention_release         [NUM_PAIRS];
longint unsigned          contention_first_ar;
bit                       contention_ar_waiting;
longint unsigned          contention_offer_start;
bit                       contention_expect_ar;
int                       contention_last_pair;
int                       contention_run_pair;
int unsigned              contention_run_length;
int unsigned              contention_run_others;
contention_waits_t        contention_waits           [NUM_PAIRS];
bit                       contention_waiting         [NUM_PAIRS];
int unsigned              contention_others_granted  [NUM_PAIRS];
int unsigned              contention_grants_in_run;

contention_read_t         contention_reads           [NUM_PAIRS] [RD_SRC_N];
longint unsigned          contention_last_beat       [NUM_PAIRS];
contention_fetch_t        contention_fetches         [NUM_PAIRS] [$];
bit                       contention_fetched         [NUM_PAIRS] [bit [ADDR_W-7:0]];
int unsigned              contention_line_reads      [NUM_PAIRS] [bit [ADDR_W-7:0]];
int unsigned              contention_line_failures   [NUM_PAIRS] [bit [ADDR_W-7:0]];
bit                       contention_line_clean      [NUM_PAIRS] [bit [ADDR_W-7:0]];
bit                       contention_exact           [NUM_PAIRS];
longint unsigned          contention_exact_from      [NUM_PAIRS];
logic        [ADDR_W-7:0] contention_exact_line      [NUM_PAIRS];
bit                       contention_load_waiting    [NUM_PAIRS];
bit                       contention_load_read       [NUM_PAIRS];
longint unsigned          contention_load_accept     [NUM_PAIRS];
int unsigned              contention_load_need       [NUM_PAIRS];
longint unsigned          contention_load_caught     [NUM_PAIRS];
int unsigned              contention_finals_retired  [NUM_PAIRS];
int unsigned              contention_finals_traced   [NUM_PAIRS];
longint unsigned          contention_demoted_from    [NUM_PAIRS];

// Stimulus reached
int unsigned              contention_cold_starts;
int unsigned              contention_exact_count;
int unsigned              contention_free_checks;
int unsigned              contention_order_checks;
int unsigned              contention_busy_grants;
int unsigned              contention_bound_reached;
int unsigned              contention_weighted_runs;
int unsigned              contention_demoted_grants;
int unsigned              contention_device_first;
int unsigned              contention_long_waits;
int unsigned              contention_refused         [NUM_PAIRS] [2];
int unsigned              contention_sizes           [NUM_PAIRS] [4];
bit                       contention_stalls_on;

// ============================================================================
// Monitor helpers
// ============================================================================

function automatic logic [ADDR_W-1:0] contention_code(int unsigned pair);
  return CONTENTION_CODE_BASE + ADDR_W'(pair) * CONTENTION_CODE_STRIDE;
endfunction

function automatic logic [ADDR_W-1:0] contention_device(int unsigned pair);
  return CONTENTION_DEVICE_BASE + ADDR_W'(pair) * CONTENTION_DEVICE_STRIDE;
endfunction

function automatic bit contention_demoted(int unsigned pair, longint unsigned when);
  return contention_demoted_from[pair] != 0 && when >= contention_demoted_from[pair];
endfunction

function automatic bit contention_open(int unsigned pair);
  for (int k = 0; k < RD_SRC_N; k++) if (contention_reads[pair][k].open) return 1'b1;
  return 1'b0;
endfunction

function automatic void contention_clear_pair(int unsigned pair);
  contention_fetches[pair].delete();
  contention_exact[pair]        = 1'b0;
  contention_load_waiting[pair] = 1'b0;
  contention_load_read[pair]    = 1'b0;
  contention_waits[pair]        = '{default: 0};
  contention_waiting[pair]      = 1'b0;
endfunction

// Block reset: the caches and fill slots are empty and the round-robin
// order starts again at pair 0
function automatic void contention_clear();
  for (int p = 0; p < NUM_PAIRS; p++) begin
    contention_clear_pair(p);
    contention_running[p]        = 1'b0;
    contention_release[p]        = 0;
    contention_last_beat[p]      = 0;
    contention_demoted_from[p]   = 0;
    contention_finals_retired[p] = 0;
    contention_finals_traced[p]  = 0;
    contention_others_granted[p] = 0;
    contention_fetched[p].delete();
    contention_line_reads[p].delete();
    contention_line_failures[p].delete();
    contention_line_clean[p].delete();
    for (int k = 0; k < RD_SRC_N; k++) contention_reads[p][k] = '{default: 0};
  end
  contention_first_ar      = 0;
  contention_ar_waiting    = 1'b0;
  contention_expect_ar     = 1'b0;
  contention_last_pair     = NUM_PAIRS - 1;
  contention_run_pair      = -1;
  contention_run_length    = 0;
  contention_grants_in_run = 0;
endfunction

// A fetch whose line was never read, accepted while the pair has no read
// open and only hits ahead of it, requests its read three cycles later
function automatic bit contention_fresh_miss(int unsigned pair, logic [ADDR_W-1:0] addr);
  logic [ADDR_W-7:0] line;
  line = addr[ADDR_W-1:6];
  if (contention_line_reads[pair].exists(line) || contention_open(pair)) return 1'b0;
  if (contention_demoted(pair, cycle)) return 1'b0;
  if (contention_last_beat[pair] != 0 &&
      contention_last_beat[pair] + CONTENTION_FETCH_MARGIN > cycle) begin
    return 1'b0;
  end
  if (contention_exact[pair] && !contention_line_reads[pair].exists(contention_exact_line[pair])) begin
    return 1'b0;
  end
  foreach (contention_fetches[pair][i]) begin
    if (!contention_line_clean[pair].exists(contention_fetches[pair][i].addr[ADDR_W-1:6])) begin
      return 1'b0;
    end
  end
  return 1'b1;
endfunction

// Reads a pair is known to have waiting at the arbiter in this cycle. Each
// rule holds only after the latest cycle the specification allows for the
// request, so the set may miss reads but never holds one that is not there.
function automatic contention_waits_t contention_known_waits(int unsigned pair);
  contention_waits_t waits;
  waits = '{default: 0};
  if (!contention_running[pair] || contention_demoted(pair, cycle)) return waits;

  // Device load: compared, every older record committed, not yet read
  if (contention_load_waiting[pair] && !contention_load_read[pair] &&
      contention_load_accept[pair] + CONTENTION_LOAD_MARGIN <= cycle &&
      contention_load_caught[pair] != 0 &&
      contention_load_caught[pair] + CONTENTION_TRACE_MARGIN <= cycle) begin
    waits.device = 1'b1;
  end

  // Fresh miss from its request cycle on
  if (contention_exact[pair] && contention_exact_from[pair] <= cycle &&
      !contention_line_reads[pair].exists(contention_exact_line[pair])) begin
    waits.line_valid = 1'b1;
    waits.line       = contention_exact_line[pair];
  end else if (!contention_open(pair) && (contention_last_beat[pair] == 0 ||
               contention_last_beat[pair] + CONTENTION_BEAT_MARGIN <= cycle)) begin
    // Oldest fetch that is no hit, replayed long enough ago
    foreach (contention_fetches[pair][i]) begin
      contention_fetch_t fetch;
      fetch = contention_fetches[pair][i];
      if (contention_line_clean[pair].exists(fetch.addr[ADDR_W-1:6])) continue;
      if (fetch.accept + CONTENTION_FETCH_MARGIN <= cycle &&
          !contention_line_reads[pair].exists(fetch.addr[ADDR_W-1:6])) begin
        waits.line_valid = 1'b1;
        waits.line       = fetch.addr[ADDR_W-1:6];
      end
      break;
    end
  end
  waits.any = waits.device || waits.line_valid;
  return waits;
endfunction

// ============================================================================
// Grant checks
// ============================================================================

// A read first offered in cycle g + 1 was granted in cycle g, whose known
// waiting reads are in contention_waits
function automatic void contention_grant(longint unsigned grant);
  int unsigned       pair;
  int unsigned       kind;
  int unsigned       others;
  logic [ADDR_W-7:0] line;
  bit                demoted;

  pair    = 32'(axi_ar.id[AXI_ID_W-1:AXI_KIND_W]);
  kind    = 32'(axi_ar.id[AXI_KIND_W-1:0]);
  line    = axi_ar.addr[ADDR_W-1:6];
  demoted = contention_demoted(pair, grant);
  if (kind >= RD_SRC_N) return;
  contention_grants_in_run++;

  // First read after the block reset: the lowest pair of those released
  // first, four cycles after its release, since round-robin starts at pair 0
  if (contention_first_ar == 0) begin
    int first_pair;
    first_pair = -1;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (contention_running[p] && (first_pair < 0 ||
                                    contention_release[p] < contention_release[first_pair])) begin
        first_pair = p;
      end
    end
    contention_first_ar = cycle;
    if (first_pair >= 0 && int'(pair) == first_pair &&
        cycle == contention_release[first_pair] + CONTENTION_MISS_DELAY + 1) begin
      contention_cold_starts++;
    end else begin
      fail($sformatf("first read after the block reset from pair %0d, %0d cycles out of reset",
                     pair, cycle - contention_cycle0));
    end
  end

  // Own address range of the pair named by the ID
  if (kind == RD_KIND_DEV) begin
    if ((axi_ar.addr & ~(CONTENTION_DEVICE_STRIDE - 1)) !== contention_device(pair)) begin
      fail($sformatf("device read of %h with the ID of pair %0d", axi_ar.addr, pair));
    end
    if (!contention_load_waiting[pair] || contention_load_read[pair]) begin
      fail($sformatf("pair %0d: device read of %h with no unread device load", pair, axi_ar.addr));
    end
    contention_load_read[pair] = 1'b1;
    contention_sizes[pair][axi_ar.size[1:0]]++;
  end else begin
    if ((axi_ar.addr & ~(CONTENTION_CODE_STRIDE - 1)) !== contention_code(pair)) begin
      fail($sformatf("fill of %h with the ID of pair %0d", axi_ar.addr, pair));
    end
    for (int k = 0; k < RD_SRC_N; k++) begin
      if (k != RD_KIND_DEV && contention_reads[pair][k].open &&
          contention_reads[pair][k].line == line) begin
        fail($sformatf("pair %0d: second fill of line %h while the first is open", pair, line));
      end
    end
    if (contention_line_clean[pair].exists(line)) begin
      fail($sformatf("pair %0d: fill of line %h, which a clean fill already brought", pair, line));
    end
    if (!contention_line_reads[pair].exists(line)) contention_line_reads[pair][line] = 0;
    contention_line_reads[pair][line]++;
  end
  if (contention_reads[pair][kind].open) begin
    fail($sformatf("pair %0d: read on ID %h while its previous read is open", pair, axi_ar.id));
  end

  others = 0;
  for (int q = 0; q < NUM_PAIRS; q++) if (q != pair && contention_waits[q].any) others++;
  if (others >= 3) contention_busy_grants++;

  if (demoted) begin
    // Demoted: one read in flight, and only while no pair waits
    contention_demoted_grants++;
    if (contention_open(pair) || contention_last_beat[pair] >= grant) begin
      fail($sformatf("pair %0d: demoted pair granted in cycle %0d with a read in flight", pair,
                     grant));
    end
    if (others != 0) begin
      fail($sformatf("pair %0d: demoted pair granted in cycle %0d while %0d pairs wait", pair,
                     grant, others));
    end
    contention_last_pair = -1;
  end else begin
    // Inside the pair: device load, then the demand of the oldest waiting fetch
    if (contention_waits[pair].device && kind != RD_KIND_DEV) begin
      fail($sformatf("pair %0d: fill of %h granted before the waiting device load", pair,
                     axi_ar.addr));
    end else if (contention_waits[pair].line_valid && kind != RD_KIND_DEV &&
                 line != contention_waits[pair].line) begin
      fail($sformatf("pair %0d: fill of %h granted while the fetch of line %h waits", pair,
                     axi_ar.addr, {contention_waits[pair].line, 6'b0}));
    end
    if (contention_waits[pair].device && contention_waits[pair].line_valid) begin
      contention_device_first++;
    end

    // With every weight at 1, the next waiting pair after the last grant
    if (contention_order_on && contention_last_pair >= 0) begin
      int first;
      first = -1;
      for (int step = 1; step <= NUM_PAIRS && first < 0; step++) begin
        int q;
        q = (contention_last_pair + step) % NUM_PAIRS;
        if (contention_waits[q].any) first = q;
      end
      if (first >= 0) begin
        int position_granted;
        int position_first;
        position_granted = (int'(pair) - contention_last_pair - 1 + 2 * NUM_PAIRS) % NUM_PAIRS;
        position_first   = (first - contention_last_pair - 1 + 2 * NUM_PAIRS) % NUM_PAIRS;
        if (position_granted > position_first) begin
          fail($sformatf(
               "grant in cycle %0d to pair %0d after pair %0d passes over waiting pair %0d",
               grant, pair, contention_last_pair, first));
        end
        if (others + (contention_waits[pair].any ? 1 : 0) >= 2) contention_order_checks++;
      end
    end
    contention_last_pair = pair;
  end

  // Every waiting pair within four grants, its own included
  for (int q = 0; q < NUM_PAIRS; q++) begin
    if (q == pair || !contention_waiting[q] || !contention_waits[q].any) continue;
    contention_others_granted[q]++;
    if (contention_others_granted[q] == 3) contention_bound_reached++;
    if (contention_others_granted[q] > 3) begin
      fail($sformatf("pair %0d waits through %0d grants to other pairs (cycle %0d)", q,
                     contention_others_granted[q], grant));
    end
  end
  contention_others_granted[pair] = 0;
  contention_waiting[pair]        = 1'b0;

  // Consecutive grants: two at most while the three other pairs wait
  if (int'(pair) == contention_run_pair) begin
    contention_run_length++;
  end else begin
    contention_run_pair   = pair;
    contention_run_length = 1;
    contention_run_others = others;
  end
  if (contention_run_length >= 3 && contention_run_others >= 3) begin
    fail($sformatf("pair %0d gets grant %0d in a row while the three other pairs wait", pair,
                   contention_run_length));
  end
  if (contention_run_length == 2 && contention_run_others >= 1 && contention_weight[pair] > 1) begin
    contention_weighted_runs++;
  end

  if (kind != RD_KIND_DEV && contention_exact[pair] && line == contention_exact_line[pair]) begin
    contention_exact[pair] = 1'b0;
  end
  contention_reads[pair][kind] = '{open: 1'b1, error: 1'b0, line: line, grant: grant};
endfunction

// ============================================================================
// Monitor
// ============================================================================

function automatic void contention_sample_pair(int unsigned p);
  mln_core_in_t  main_in;
  mln_core_out_t main_out;
  main_in  = dcls_core[p][ROLE_MAIN];
  main_out = core_dcls[p][ROLE_MAIN];

  // Release after the block reset, at its specified cycle
  if (main_in.rst_n !== 1'b1) begin
    if (contention_running[p]) fail($sformatf("pair %0d: main core reset in mid-run", p));
    contention_running[p] = 1'b0;
    contention_clear_pair(p);
    return;
  end
  if (!contention_running[p]) begin
    longint unsigned age;
    contention_running[p] = 1'b1;
    contention_release[p] = cycle;
    age                   = cycle - contention_cycle0;
    if (ROLLBACK_EN ? (age < CONTENTION_RELEASE_FIRST || age > CONTENTION_RELEASE_LAST) :
                      age != CONTENTION_RELEASE_BASE) begin
      fail($sformatf("pair %0d released in cycle %0d after the block reset", p, age));
    end
  end

  // Fetches in order of acceptance, answered in order
  if (main_in.fetch_rsp.valid === 1'b1) begin
    if (contention_fetches[p].size() == 0) begin
      fail($sformatf("pair %0d: fetch answer with no fetch open", p));
    end else begin
      void'(contention_fetches[p].pop_front());
    end
  end
  if (main_out.fetch_req.valid === 1'b1 && main_in.fetch_ready === 1'b1) begin
    if (contention_fresh_miss(p, main_out.fetch_req.addr)) begin
      contention_exact[p]      = 1'b1;
      contention_exact_from[p] = cycle + CONTENTION_MISS_DELAY;
      contention_exact_line[p] = main_out.fetch_req.addr[ADDR_W-1:6];
      contention_exact_count++;
    end
    contention_fetches[p].push_back('{addr: main_out.fetch_req.addr, accept: cycle});
    contention_fetched[p][main_out.fetch_req.addr[ADDR_W-1:6]] = 1'b1;
  end

  // Device load and the records ahead of it
  if (main_in.load_rsp.valid === 1'b1) contention_load_waiting[p] = 1'b0;
  if (main_out.retire.valid === 1'b1 && main_out.retire.last === 1'b1) begin
    contention_finals_retired[p]++;
  end
  if (main_out.data_req.valid === 1'b1 && main_in.data_ready === 1'b1) begin
    if (main_out.data_req.load !== 1'b1) begin
      fail($sformatf("pair %0d: store in a load-only program", p));
    end
    contention_load_waiting[p] = 1'b1;
    contention_load_read[p]    = 1'b0;
    contention_load_accept[p]  = cycle;
    contention_load_need[p]    = contention_finals_retired[p];
    contention_load_caught[p]  = 0;
  end
  if (dcls_trace[p].valid === 1'b1 && dcls_trace[p].last === 1'b1) contention_finals_traced[p]++;
  if (contention_load_waiting[p] && contention_load_caught[p] == 0 &&
      contention_finals_traced[p] >= contention_load_need[p]) begin
    contention_load_caught[p] = cycle;
  end
endfunction

function automatic void contention_sample();
  bit new_offer;

  // Block reset, as the scoreboard counts it
  if (rst_n !== 1'b1) contention_reset_age = 0;
  else if (contention_reset_age < 1000) contention_reset_age++;
  if (contention_reset_age <= 2) begin
    contention_clear();
    return;
  end
  if (contention_reset_age == 3) contention_cycle0 = cycle;

  // A read waited in the cycle before with the AR register free
  if (contention_expect_ar && axi_ar.valid !== 1'b1) begin
    fail($sformatf("no AR in cycle %0d, although the AR register was free and a read waited",
                   cycle));
  end

  // Offers, handshakes and read beats
  new_offer = axi_ar.valid === 1'b1 && !contention_ar_waiting;
  if (new_offer) begin
    int unsigned pair;
    bit          device;
    pair                   = 32'(axi_ar.id[AXI_ID_W-1:AXI_KIND_W]);
    device                 = axi_ar.id[AXI_KIND_W-1:0] == 2'(RD_KIND_DEV);
    contention_offer_start = cycle;
    contention_grant(cycle - 1);
    if (axi_ar_ready !== 1'b1) contention_refused[pair][device]++;
  end
  if (axi_ar.valid === 1'b1 && axi_ar_ready === 1'b1 && cycle >= contention_offer_start + 16) begin
    contention_long_waits++;
  end
  contention_ar_waiting = axi_ar.valid === 1'b1 && axi_ar_ready !== 1'b1;

  if (axi_r.valid === 1'b1 && axi_r_ready === 1'b1) begin
    int unsigned p;
    int unsigned k;
    p = 32'(axi_r.id[AXI_ID_W-1:AXI_KIND_W]);
    k = 32'(axi_r.id[AXI_KIND_W-1:0]);
    if (k < RD_SRC_N && contention_reads[p][k].open) begin
      if (axi_r.resp[1] === 1'b1) begin
        contention_reads[p][k].error = 1'b1;
        // A failed demand fill takes a token, and the pair counts as demoted
        // from that take
        if (k != RD_KIND_DEV && contention_demoted_from[p] == 0) begin
          contention_demoted_from[p] = cycle + 1;
        end
      end
      if (axi_r.last === 1'b1) begin
        contention_reads[p][k].open = 1'b0;
        contention_last_beat[p]     = cycle;
        if (k != RD_KIND_DEV) begin
          logic [ADDR_W-7:0] line;
          line = contention_reads[p][k].line;
          if (!contention_reads[p][k].error) contention_line_clean[p][line] = 1'b1;
          else if (!contention_line_failures[p].exists(line)) contention_line_failures[p][line] = 1;
          else contention_line_failures[p][line]++;
        end
      end
    end
  end

  // Core ports
  for (int p = 0; p < NUM_PAIRS; p++) contention_sample_pair(p);

  // Known waiting reads, and the AR the next cycle owes them
  contention_expect_ar = 1'b0;
  for (int p = 0; p < NUM_PAIRS; p++) begin
    contention_waits[p] = contention_known_waits(p);
    if (contention_waits[p].any) begin
      if (!contention_waiting[p]) begin
        contention_waiting[p]        = 1'b1;
        contention_others_granted[p] = 0;
      end
      if (axi_ar.valid !== 1'b1) contention_expect_ar = 1'b1;
    end else begin
      contention_waiting[p] = 1'b0;
    end
  end
  if (contention_expect_ar) contention_free_checks++;
endfunction

always @(posedge clk) begin
  if (contention_on) contention_sample();
end

// ============================================================================
// Programs
// ============================================================================

// Each round enters a fresh line at a random word, runs into the next line,
// which the prefetch brings, and mostly ends with a device load of 1 to 8
// bytes. Every line sits in its own set, so no fill evicts a line the
// program still uses.
function automatic mln_tb_program contention_program(int unsigned pair, string name,
                                                     int unsigned first_round, int unsigned rounds,
                                                     output int unsigned round_start[$]);
  mln_tb_program               program_h;
  logic          [ADDR_W-1:0] code;
  int unsigned                 sizes     [4] = '{1, 2, 4, 8};
  int unsigned                 loads;

  program_h = corner_program(name);
  code      = contention_code(pair);
  loads     = first_round;
  round_start.delete();

  // A clean fill first, as an unproven pair makes no prefetch
  corner_loop(program_h, code + ADDR_W'(CORNER_LINE_BYTES) * ADDR_W'(first_round), 2);

  for (int unsigned round = first_round; round < first_round + rounds; round++) begin
    logic        [ADDR_W-1:0] line;
    logic        [ADDR_W-1:0] word;
    int unsigned              first;
    int unsigned              tail;
    int unsigned              size;

    round_start.push_back(program_h.size());
    line  = code + CONTENTION_ROUND_STRIDE * ADDR_W'(round + 1) +
            ADDR_W'(CORNER_LINE_BYTES) * ADDR_W'((5 * round) % CACHE_SETS);
    first = (pair == CONTENTION_ERROR_PAIR && round == CONTENTION_ERROR_ROUND) ? 0 : rng.below(8);
    tail  = rng.below(7);
    corner_words(program_h, line, first, 8 - first);
    corner_words(program_h, line + ADDR_W'(CORNER_LINE_BYTES), 0, tail);

    if (rng.chance(75)) begin
      size = sizes[loads % 4];
      word = contention_device(pair) + ADDR_W'(16 * loads);
      corner_put(word, {rng.next(), rng.next()});
      corner_put(word + 8, {rng.next(), rng.next()});
      ar_device_load(program_h, line + ADDR_W'(CORNER_LINE_BYTES + 8 * tail),
                     word + ADDR_W'(size * rng.below(16 / size)), size);
      loads++;
    end
  end
  return program_h;
endfunction

// ============================================================================
// Stimulus
// ============================================================================

// Long holds of ARREADY, so that every pair queues reads behind the one held
task automatic contention_stalls();
  while (contention_stalls_on) begin
    wait_cycles(rng.range(40, 260));
    @(negedge clk);
    l2_ar_hold = contention_stalls_on;
    wait_cycles(rng.range(50, 160));
    @(negedge clk);
    l2_ar_hold = 1'b0;
  end
endtask

// Block reset while a read of pair 0, 1 or 2 is held on AR, so that a
// round-robin order kept across the reset would not start at pair 0
task automatic contention_reset_with_held_read();
  bit held;
  held = 1'b0;
  for (int attempt = 0; attempt < 50 && !held; attempt++) begin
    @(negedge clk);
    l2_ar_hold = 1'b1;
    repeat (40) begin
      @(negedge clk);
      if (axi_ar.valid === 1'b1 && axi_ar_ready !== 1'b1) break;
    end
    held = axi_ar.valid === 1'b1 && axi_ar.id[AXI_ID_W-1:AXI_KIND_W] != 2'(NUM_PAIRS - 1);
    if (!held) begin
      l2_ar_hold = 1'b0;
      wait_cycles(rng.range(1, 4));
    end
  end
  if (!held) fail("no read of pair 0, 1 or 2 held on AR before the block reset");

  // ARVALID drops as soon as the reset is asserted
  fork
    block_reset(rng.range(3, 10));
    begin
      #(HALF_PERIOD * 0.7);
      if (axi_ar.valid !== 1'b0) begin
        fail($sformatf("AR valid %b just after the reset assertion", axi_ar.valid));
      end
    end
  join
  l2_ar_hold = 1'b0;
endtask

// ============================================================================
// Test
// ============================================================================

task automatic test_ar_contention();
  mln_tb_program      prelude      [NUM_PAIRS];
  mln_tb_program      main_program [NUM_PAIRS];
  int unsigned        round_start  [NUM_PAIRS] [$];
  int unsigned        unused       [$];
  logic  [ADDR_W-1:0] error_line;
  mln_tb_error_rule_t rule;
  int unsigned        expected     [EVT_TYPES];
  tb_record_t         records      [$];
  int unsigned        lost;

  for (int p = 0; p < NUM_PAIRS; p++) begin
    prelude[p] = contention_program(p, $sformatf("contention_prelude_%0d", p),
                                    2 * CONTENTION_ROUNDS + 8, CONTENTION_PRELUDE, unused);
    main_program[p] = contention_program(p, $sformatf("contention_%0d", p), 0,
                                         2 * CONTENTION_ROUNDS, round_start[p]);
    contention_weight[p] = 1;
  end

  // One demand fill of the error pair fails on its third beat, after the
  // fetch that started it was answered from the first beat
  error_line = main_program[CONTENTION_ERROR_PAIR].records[
      round_start[CONTENTION_ERROR_PAIR][CONTENTION_ERROR_ROUND]].pc[ADDR_W-1:0] & CORNER_LINE_MASK;
  rule.id        = AXI_ID_W'(CONTENTION_ERROR_PAIR << AXI_KIND_W);
  rule.id_mask   = 4'b1100;
  rule.addr      = error_line;
  rule.addr_mask = CORNER_LINE_MASK;
  rule.beat      = 2;
  rule.resp      = AXI_RESP_SLVERR;
  rule.count     = 1;
  l2_read_errors.delete();
  l2_read_errors.push_back(rule);

  randomize_traffic();
  l2_ar_ready_pct   = rng.range(50, 100);
  l2_ar_refuse_pct  = 30;
  l2_ar_stretch_max = 5;
  l2_read_extra_max = 16;
  $display("ARREADY %0d%%, first cycle refused in %0d%% of the offers, R gaps %0d%%",
           l2_ar_ready_pct, l2_ar_refuse_pct, l2_r_gap_pct);

  // Cold start, then a block reset with a read held on AR
  for (int p = 0; p < NUM_PAIRS; p++) assign_program(p, prelude[p].name);
  contention_order_on = 1'b1;
  contention_on       = 1'b1;
  block_reset();
  first_access_after_block_reset();
  reg_write(REG_BUCKET, CORNER_SLOW_REFILL);
  while (contention_grants_in_run < 12) @(posedge clk);
  for (int p = 0; p < NUM_PAIRS; p++) assign_program(p, main_program[p].name);
  contention_reset_with_held_read();
  first_access_after_block_reset();
  reg_write(REG_BUCKET, CORNER_SLOW_REFILL);

  // Every weight at 1, then pair 0 at 4
  contention_stalls_on = 1'b1;
  fork
    contention_stalls();
    begin
      corner_wait_retired(0, round_start[0][CONTENTION_ROUNDS]);
      contention_order_on = 1'b0;
      reg_write(REG_ARB_WEIGHT, CONTENTION_WEIGHTS);
      for (int p = 0; p < NUM_PAIRS; p++) contention_weight[p] = CONTENTION_WEIGHTS[4*p+:3];
      wait_programs();
      contention_stalls_on = 1'b0;
    end
  join
  l2_ar_hold    = 1'b0;
  contention_on = 1'b0;

  // Every fetched line read once clean, failed reads only before that
  for (int p = 0; p < NUM_PAIRS; p++) begin
    foreach (contention_line_reads[p][line]) begin
      int unsigned failures;
      failures = contention_line_failures[p].exists(line) ? contention_line_failures[p][line] : 0;
      if (contention_fetched[p].exists(line) ? (!contention_line_clean[p].exists(line) ||
                                                contention_line_reads[p][line] != failures + 1) :
                                               contention_line_reads[p][line] > 1) begin
        fail($sformatf("pair %0d: line %h read %0d times with %0d failures", p, {line, 6'b0},
                       contention_line_reads[p][line], failures));
      end
      if (failures != 0 && !(p == CONTENTION_ERROR_PAIR && {line, 6'b0} == error_line)) begin
        fail($sformatf("pair %0d: failed read of line %h", p, {line, 6'b0}));
      end
    end
    foreach (contention_fetched[p][line]) begin
      if (!contention_line_clean[p].exists(line)) begin
        fail($sformatf("pair %0d: fetched line %h never read clean", p, {line, 6'b0}));
      end
    end
  end

  // Stimulus reached
  $display("ar_contention: %0d cold starts, %0d fresh misses, %0d cycles owing an AR, %0d grants in turn order, %0d with three pairs waiting",
           contention_cold_starts, contention_exact_count, contention_free_checks,
           contention_order_checks, contention_busy_grants);
  $display("ar_contention: %0d weighted pairs of grants, %0d demoted grants, %0d device loads before fills, %0d offers held 16 cycles or more, %0d waits of three grants",
           contention_weighted_runs, contention_demoted_grants, contention_device_first,
           contention_long_waits, contention_bound_reached);
  if (contention_cold_starts != 2) begin
    fail($sformatf("%0d cold starts checked, expected 2", contention_cold_starts));
  end
  if (contention_exact_count < CONTENTION_MIN_EXACT ||
      contention_order_checks < CONTENTION_MIN_ORDER ||
      contention_busy_grants < CONTENTION_MIN_BUSY ||
      contention_long_waits < CONTENTION_MIN_LONG ||
      contention_bound_reached < CONTENTION_MIN_BOUND) begin
    fail("arbitration stimulus below its minimum");
  end
  if (contention_weighted_runs == 0) fail("pair 0 never took two grants in a row at weight 4");
  if (contention_demoted_grants == 0) fail("demoted pair never granted");
  if (l2_read_errors.size() != 0) fail("planned fill error not reached");
  for (int p = 0; p < NUM_PAIRS; p++) begin
    $display("pair %0d: first cycle refused %0d fill, %0d device, device reads %0d/%0d/%0d/%0d of 1/2/4/8 bytes",
             p, contention_refused[p][0], contention_refused[p][1], contention_sizes[p][0],
             contention_sizes[p][1], contention_sizes[p][2], contention_sizes[p][3]);
    if (contention_refused[p][0] == 0 || contention_refused[p][1] == 0) begin
      fail($sformatf("pair %0d: no refused first cycle on a fill or a device read", p));
    end
    for (int k = 0; k < 4; k++) begin
      if (contention_sizes[p][k] == 0) begin
        fail($sformatf("pair %0d: no device read of size %0d", p, k));
      end
    end
  end

  // Only the planned failure, which left its pair demoted
  for (int p = 0; p < NUM_PAIRS; p++) if (p != CONTENTION_ERROR_PAIR) check_no_events(p);
  expected = '{default: 0};
  expected[EVT_FILL_ERROR] = 1;
  corner_expect_counters(CONTENTION_ERROR_PAIR, expected);
  corner_expect_bucket(CONTENTION_ERROR_PAIR, CORNER_FULL_BUCKET - 1, "after the failed fill");
  pop_records(CONTENTION_ERROR_PAIR, records, lost);
  if (records.size() != 1 || lost != 0) begin
    fail($sformatf("pair %0d: %0d records and %0d lost, expected one", CONTENTION_ERROR_PAIR,
                   records.size(), lost));
  end else begin
    corner_check_record(CONTENTION_ERROR_PAIR, records[0], EVT_FILL_ERROR, 0, -1,
                        set_of(error_line), error_line, "failed fill");
  end
endtask

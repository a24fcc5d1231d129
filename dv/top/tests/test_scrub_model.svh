// ============================================================================
// test_scrub_model.svh : scrubber reference model and monitors
// ============================================================================

// ============================================================================
// Registers and figures
// ============================================================================

// verilog_format: off
localparam logic [APB_ADDR_W-1:0] RECOVERY               = 12'h1C;

localparam int unsigned           SCRUB_INTERVAL_RESET   = 64;
localparam int unsigned           SCRUB_GOLDEN_WAIT      = 5;
localparam int unsigned           SCRUB_MEET_WINDOW      = 8;
localparam int unsigned           SCRUB_FIND_SLACK       = 8;
localparam int unsigned           SCRUB_POLL_CYCLES      = 3;
localparam int unsigned           SCRUB_RESTART_MAX      = 120;
localparam int unsigned           SCRUB_FULL_BUCKET      = 8;

localparam int unsigned           STATUS_GOLDEN_UNUSABLE = 16;
localparam int unsigned           STATUS_IRQ_FATAL       = 18;
// verilog_format: on

// ============================================================================
// Reference model
// ============================================================================

// Transaction-level scrubber of one pair. Each row is requested in the
// cycle after the previous acknowledge and turns forced N cycles later, so
// with the fetch port busy in every cycle a row takes exactly N + 1 cycles,
// rows 0 to 255 in turn. In the full build the golden scan waits for the
// last cache events and then takes targets 0 to 80, one per cycle. A sweep ends with its count in RECOVERY, and the next one starts
// in the same cycle.
class tb_scrub_ref;
  bit          rollback;
  int unsigned interval;

  function new(bit rollback);
    this.rollback = rollback;
    interval      = SCRUB_INTERVAL_RESET;
  endfunction

  function int unsigned pipe_depth();
    return rollback ? SCRUB_GOLDEN_WAIT : 0;
  endfunction

  function int unsigned golden_time();
    return rollback ? GOLDEN_WORDS + pipe_depth() : 0;
  endfunction

  // Requirement: 256 x (N + 1) + 81 plus the pipeline depth
  function int unsigned sweep_bound();
    return CACHE_ROWS * (interval + 1) + GOLDEN_WORDS + pipe_depth();
  endfunction

  // Sweep with every row waiting for its forced read, and no finding or
  // pause in it
  function int unsigned sweep_time();
    return CACHE_ROWS * (interval + 1) + golden_time();
  endfunction

  // Fetches accepted back to back: at most N while rows are read, and at
  // most once a sweep N plus the golden scan
  function int unsigned run_limit();
    return interval;
  endfunction

  function int unsigned run_limit_at_wrap();
    return interval + golden_time() + 4;
  endfunction

  // A fault planted at cycle f is reported within one sweep, the event
  // latency and a few cycles for the events of the sweep itself
  function longint unsigned deadline(longint unsigned planted);
    return planted + sweep_time() + SCRUB_FIND_SLACK;
  endfunction

  // ---------------------------------------------------------------------------
  // Expected records
  // ---------------------------------------------------------------------------

  // Data finding: the way's tag as read, the row, bits [4:0] zero
  function logic [ADDR_W-1:0] data_address(logic [ADDR_W-1:0] addr);
    return {addr[ADDR_W-1:LINE_OFFSET_W-1], 5'b0};
  endfunction

  // Tag finding: the row only, since the tags cannot be trusted
  function logic [ADDR_W-1:0] tag_address(int unsigned row);
    return ADDR_W'(row) << (LINE_OFFSET_W - 1);
  endfunction

  function void check_data(int unsigned pair, tb_record_t record, int unsigned way,
                           logic [ADDR_W-1:0] addr, string what);
    corner_check_record(pair, record, EVT_SCRUB_DATA, -1, int'(way), int'(set_of(addr)),
                        data_address(addr), what);
  endfunction

  // The set has two rows, and the first of them read after the flip
  // reports it
  function void check_tag(int unsigned pair, tb_record_t record, logic [CACHE_WAYS-1:0] ways,
                          int unsigned set, string what);
    logic [ADDR_W-1:0] addr;
    addr = (record.addr == tag_address(2 * set + 1)) ? tag_address(2 * set + 1) :
        tag_address(2 * set);
    corner_check_record(pair, record, EVT_SCRUB_TAG, int'(ways), 0, int'(set), addr, what);
  endfunction

  function void check_golden(int unsigned pair, tb_record_t record, mln_event_e kind,
                             int unsigned target, string what);
    corner_check_record(pair, record, kind, -1, 0, int'(target), '0, what);
  endfunction
endclass

// ============================================================================
// Monitor
// ============================================================================

typedef struct {
  longint unsigned cycle;
  int unsigned     count;
} scrub_sweep_t;

typedef struct {
  longint unsigned last;
  int unsigned     length;
} scrub_run_t;

typedef struct {
  longint unsigned   cycle;
  logic [ADDR_W-1:0] addr;
} scrub_stall_t;

bit              scrub_monitor_on;
bit              scrub_log_stalls;
int unsigned     scrub_run_watch  [NUM_PAIRS];
int unsigned     scrub_run_now    [NUM_PAIRS];
scrub_run_t      scrub_long_runs  [NUM_PAIRS][$];
scrub_stall_t    scrub_stalls     [NUM_PAIRS][$];
longint unsigned scrub_accepted   [NUM_PAIRS];
longint unsigned scrub_presented  [NUM_PAIRS];
longint unsigned scrub_irq_rise   [NUM_PAIRS][$];
bit              scrub_irq_prev   [NUM_PAIRS];
scrub_sweep_t    scrub_sweeps     [NUM_PAIRS][$];
bit              scrub_poll_on    [NUM_PAIRS];
bit              scrub_poll_busy  [NUM_PAIRS];
bit              scrub_poll_pause;

function automatic void scrub_clear_logs();
  for (int p = 0; p < NUM_PAIRS; p++) begin
    scrub_run_watch[p] = '1;
    scrub_run_now[p]   = 0;
    scrub_long_runs[p].delete();
    scrub_stalls[p].delete();
    scrub_accepted[p]  = 0;
    scrub_presented[p] = 0;
    scrub_irq_rise[p].delete();
    scrub_irq_prev[p]  = 1'b0;
    scrub_sweeps[p].delete();
  end
endfunction

// A run of fetches accepted in consecutive cycles ends at the first cycle of
// RUN without an accept. Only runs longer than the watch length are kept.
function automatic void scrub_sample_pair(int unsigned p);
  mln_core_in_t  main_in;
  mln_core_out_t main_out;
  bit            presented;
  bit            accepted;
  main_in  = dcls_core[p][ROLE_MAIN];
  main_out = core_dcls[p][ROLE_MAIN];

  presented = main_in.rst_n === 1'b1 && main_out.fetch_req.valid === 1'b1;
  accepted  = presented && main_in.fetch_ready === 1'b1;
  if (presented) scrub_presented[p]++;
  if (accepted) begin
    scrub_accepted[p]++;
    scrub_run_now[p]++;
  end else begin
    if (scrub_run_now[p] > scrub_run_watch[p]) begin
      scrub_long_runs[p].push_back('{last: cycle - 1, length: scrub_run_now[p]});
    end
    scrub_run_now[p] = 0;
  end
  if (presented && !accepted && scrub_log_stalls) begin
    scrub_stalls[p].push_back('{cycle: cycle, addr: main_out.fetch_req.addr});
  end

  if (irq_error[p] === 1'b1 && !scrub_irq_prev[p]) scrub_irq_rise[p].push_back(cycle);
  scrub_irq_prev[p] = irq_error[p] === 1'b1;
endfunction

always @(posedge clk) begin
  if (scrub_monitor_on && rst_n === 1'b1) begin
    for (int p = 0; p < NUM_PAIRS; p++) scrub_sample_pair(p);
  end
end

// Closes the run in progress, for a window that ends inside it
function automatic void scrub_close_run(int unsigned p);
  if (scrub_run_now[p] > scrub_run_watch[p]) begin
    scrub_long_runs[p].push_back('{last: cycle, length: scrub_run_now[p]});
  end
endfunction

// ============================================================================
// Sweep count
// ============================================================================

// Polls RECOVERY of one pair back to back and logs each new sweep count
// with the cycle in which it was first read. Other register accesses of the
// tests pause it, because the requester serves whoever asks first.
task automatic scrub_poll(int unsigned pair);
  logic [31:0] data;
  logic        slverr;
  int          last;
  last = -1;
  while (scrub_poll_on[pair]) begin
    if (scrub_poll_pause) begin
      @(posedge clk);
      continue;
    end
    scrub_poll_busy[pair] = 1'b1;
    u_apb.read(pair_reg(pair, RECOVERY), data, slverr);
    scrub_poll_busy[pair] = 1'b0;
    if (slverr !== 1'b0) begin
      fail($sformatf("pair %0d: RECOVERY read ends with PSLVERR", pair));
      scrub_poll_on[pair] = 1'b0;
    end else if (int'(data[31:16]) != last) begin
      scrub_sweeps[pair].push_back('{cycle: cycle, count: 32'(data[31:16])});
      last = int'(data[31:16]);
    end
  end
endtask

task automatic scrub_poll_start(int unsigned pair);
  scrub_poll_on[pair] = 1'b1;
  fork
    scrub_poll(pair);
  join_none
endtask

task automatic scrub_poll_stop(int unsigned pair);
  scrub_poll_on[pair] = 1'b0;
  wait_cycles(2 * SCRUB_POLL_CYCLES);
endtask

task automatic scrub_apb_claim();
  scrub_poll_pause = 1'b1;
  for (int p = 0; p < NUM_PAIRS; p++) begin
    while (scrub_poll_busy[p]) @(posedge clk);
  end
endtask

task automatic scrub_apb_release();
  scrub_poll_pause = 1'b0;
endtask

task automatic scrub_read_sweeps(int unsigned pair, output int unsigned count);
  logic [31:0] data;
  reg_read(pair_reg(pair, RECOVERY), data);
  count = 32'(data[31:16]);
endtask

// Sweeps that both started and ended inside [from, to]
typedef struct {
  int unsigned count;
  int unsigned shortest;
  int unsigned longest;
  real         mean;
} scrub_sweep_stats_t;

function automatic scrub_sweep_stats_t scrub_sweep_stats(int unsigned pair, longint unsigned from,
                                                         longint unsigned to);
  scrub_sweep_stats_t stats;
  longint unsigned    total;
  stats = '{count: 0, shortest: '1, longest: 0, mean: 0.0};
  total = 0;
  for (int i = 1; i < scrub_sweeps[pair].size(); i++) begin
    scrub_sweep_t earlier;
    scrub_sweep_t later;
    int unsigned  length;
    earlier = scrub_sweeps[pair][i-1];
    later   = scrub_sweeps[pair][i];
    if (earlier.cycle < from || later.cycle > to) continue;
    if (later.count != earlier.count + 1) begin
      fail($sformatf(
           "pair %0d: sweep count went from %0d to %0d between cycles %0d and %0d",
           pair,
           earlier.count,
           later.count,
           earlier.cycle,
           later.cycle
           ));
      continue;
    end
    length = 32'(later.cycle - earlier.cycle);
    stats.count++;
    total += length;
    if (length < stats.shortest) stats.shortest = length;
    if (length > stats.longest) stats.longest = length;
  end
  if (stats.count > 0) stats.mean = real'(total) / real'(stats.count);
  return stats;
endfunction

// ============================================================================
// Findings
// ============================================================================

// Waits for irq_error of a pair with an empty record queue. Returns the
// cycle of the event, one before the first cycle with the interrupt high.
task automatic scrub_wait_event(int unsigned pair, longint unsigned limit,
                                output longint unsigned raised, output bit seen);
  longint unsigned start;
  start = cycle;
  seen  = 1'b0;
  while (cycle < start + limit) begin
    @(posedge clk);
    if (irq_error[pair] === 1'b1) begin
      seen   = 1'b1;
      raised = cycle - 1;
      return;
    end
  end
  raised = 0;
endtask

// Pops the queue and expects exactly the given number of records
task automatic scrub_take_records(int unsigned pair, int unsigned expected,
                                  output tb_record_t records[$], input string what);
  int unsigned lost;
  wait_cycles(16);
  pop_records(pair, records, lost);
  if (records.size() != expected || lost != 0) begin
    fail($sformatf(
         "pair %0d %s: %0d records and %0d lost, expected %0d",
         pair,
         what,
         records.size(),
         lost,
         expected
         ));
    foreach (records[i]) begin
      $display("  record %s syndrome %h way %0d set %0d address %h", records[i].kind.name(),
               records[i].syndrome, records[i].way, records[i].set, records[i].addr);
    end
  end
endtask

task automatic scrub_set_interval(tb_scrub_ref model, int unsigned interval);
  scrub_apb_claim();
  reg_write(REG_SCRUB_INTERVAL, 32'(interval));
  scrub_apb_release();
  model.interval = interval;
endtask

// Tokens and demotion of a pair that no scrub finding may touch
task automatic scrub_expect_full_bucket(int unsigned pair, string what);
  corner_expect_bucket(pair, SCRUB_FULL_BUCKET, what);
endtask

// Records of a half line: one per word, the hot loops stay in one row
function automatic void scrub_half_loop(mln_tb_program program_h, logic [ADDR_W-1:0] line,
                                        int unsigned half, int unsigned iterations);
  for (int unsigned i = 0; i < iterations; i++) begin
    corner_words(program_h, line, 4 * half, 4);
  end
endfunction

// Lines the core must fetch again once found, and lines it must not
function automatic void scrub_expect_reads(int unsigned pair, logic [ADDR_W-1:0] line,
                                           int unsigned expected, longint unsigned from,
                                           longint unsigned to, string what,
                                           bit refetch_ok = 1'b0);
  int unsigned reads;
  reads = corner_count_reads(pair, line, from, to);
  if (reads != expected) begin
    fail($sformatf(
         "pair %0d %s: line %h read %0d times, expected %0d", pair, what, line, reads, expected));
  end
  foreach (corner_reads[i]) begin
    corner_read_t read;
    read = corner_reads[i];
    if (read.pair != pair || !read.issued || read.request < from || read.request >= to) continue;
    if (read.kind == RD_KIND_DEV || !corner_same_line(read.addr, line)) continue;
    if (read.cls == RD_CLASS_REFETCH && !refetch_ok) begin
      fail($sformatf("pair %0d %s: line %h read as an error refetch", pair, what, line));
    end
  end
endfunction

// Last cycle up to the given one in which the main core's fetch was held
function automatic int scrub_stall_before(int unsigned pair, longint unsigned upto);
  for (int i = scrub_stalls[pair].size() - 1; i >= 0; i--) begin
    if (scrub_stalls[pair][i].cycle <= upto) return i;
  end
  return -1;
endfunction

function automatic int scrub_stall_at(int unsigned pair, longint unsigned when);
  for (int i = 0; i < scrub_stalls[pair].size(); i++) begin
    if (scrub_stalls[pair][i].cycle == when) return i;
  end
  return -1;
endfunction

// Returns during the given cycle, just after the edge that opens it
task automatic scrub_enter_cycle(longint unsigned when);
  while (cycle < when) begin
    @(posedge clk);
    #(HALF_PERIOD / 8.0);
  end
endtask

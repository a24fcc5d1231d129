// ============================================================================
// mln_icache_tb.sv : instruction cache testbench and reference model
// ============================================================================

module mln_icache_tb;
  import mln_pkg::*;
  import mln_icache_tb_pkg::*;

  // ==========================================================================
  // Clock and reset
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic                            ctrl_icache_run = 1'b0;
  logic                            ctrl_icache_block = 1'b0;
  logic                            ctrl_icache_flush = 1'b0;
  logic                            ctrl_icache_clear = 1'b0;
  logic                            icache_ctrl_busy;
  mln_cfg_t                        cfg;
  mln_fetch_req_t                  core_icache_req = '0;
  logic                            icache_core_ready;
  mln_fetch_rsp_t                  icache_core_rsp;
  mln_rd_req_t    [FILL_SLOTS-1:0] icache_arb_rd_req;
  logic           [FILL_SLOTS-1:0] arb_icache_grant;
  mln_rd_rsp_t                     axi_icache_rd_rsp = '0;
  logic           [           1:0] icache_arb_token_take;
  mln_scrub_req_t                  scrub_icache_req = '0;
  logic                            icache_scrub_ack;
  mln_event_t                      icache_fcu_fetch_event;
  mln_event_t                      icache_fcu_fill_event;
  mln_event_t                      icache_fcu_scrub_event;

  mln_icache #(
      .PAIR_ID(0)
  ) dut (
      .clk_i                   (clk),
      .rst_ni                  (rst_n),
      .ctrl_icache_run_i       (ctrl_icache_run),
      .ctrl_icache_block_i     (ctrl_icache_block),
      .ctrl_icache_flush_i     (ctrl_icache_flush),
      .ctrl_icache_clear_i     (ctrl_icache_clear),
      .icache_ctrl_busy_o      (icache_ctrl_busy),
      .cfg_i                   (cfg),
      .core_icache_req_i       (core_icache_req),
      .icache_core_ready_o     (icache_core_ready),
      .icache_core_rsp_o       (icache_core_rsp),
      .icache_arb_rd_req_o     (icache_arb_rd_req),
      .arb_icache_grant_i      (arb_icache_grant),
      .arb_icache_proven_i     (1'b1),
      .reset_icache_ready_i    (rst_n),
      .axi_icache_rd_rsp_i     (axi_icache_rd_rsp),
      .icache_arb_token_take_o (icache_arb_token_take),
      .scrub_icache_req_i      (scrub_icache_req),
      .icache_scrub_ack_o      (icache_scrub_ack),
      .icache_fcu_fetch_event_o(icache_fcu_fetch_event),
      .icache_fcu_fill_event_o (icache_fcu_fill_event),
      .icache_fcu_scrub_event_o(icache_fcu_scrub_event)
  );

  bind mln_icache mln_icache_port_checker u_port_checker (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .ctrl_icache_run_i       (ctrl_icache_run_i),
      .ctrl_icache_block_i     (ctrl_icache_block_i),
      .ctrl_icache_flush_i     (ctrl_icache_flush_i),
      .ctrl_icache_clear_i     (ctrl_icache_clear_i),
      .icache_ctrl_busy_o      (icache_ctrl_busy_o),
      .cfg_i                   (cfg_i),
      .core_icache_req_i       (core_icache_req_i),
      .icache_core_ready_o     (icache_core_ready_o),
      .icache_core_rsp_o       (icache_core_rsp_o),
      .icache_arb_rd_req_o     (icache_arb_rd_req_o),
      .arb_icache_grant_i      (arb_icache_grant_i),
      .axi_icache_rd_rsp_i     (axi_icache_rd_rsp_i),
      .icache_arb_token_take_o (icache_arb_token_take_o),
      .scrub_icache_req_i      (scrub_icache_req_i),
      .icache_scrub_ack_o      (icache_scrub_ack_o),
      .icache_fcu_fetch_event_o(icache_fcu_fetch_event_o),
      .icache_fcu_fill_event_o (icache_fcu_fill_event_o),
      .icache_fcu_scrub_event_o(icache_fcu_scrub_event_o)
  );

  // ==========================================================================
  // Testbench state
  // ==========================================================================

  logic               [          63:0] mem_key;
  cycle_t                              cycle;
  int                                  errors;
  string                               test_name;
  longint unsigned                     next_fetch_id;

  // Fetch driver
  addr_t                               fetch_todo           [         $];
  int                                  fetch_rate;
  bit                                  fetch_accepted;

  // Scrub driver
  mln_scrub_req_t                      scrub_todo           [         $];
  bit                                  forced_late_seen;

  // Scripted R beats, scrubber requests and fetches, one step per cycle
  mln_script_step_t                    script               [         $];
  bit                                  manual_beats;

  // Fill responder knobs
  bit                                  grant_hold;
  int                                  grant_delay_max;
  int                                  latency_min;
  int                                  latency_max;
  int                                  latency_l2_percent;
  int                                  gap_max;
  int                                  fill_error_percent;
  bit                                  foreign_beats;
  mln_fill_plan_t                      fill_plans           [    line_t];

  // Fill responder state
  logic               [FILL_SLOTS-1:0] grant_allow;
  bit                                  grant_prefer;
  mln_burst_t                          burst                [FILL_SLOTS];
  bit                                  req_pending          [FILL_SLOTS];
  mln_rd_req_t                         req_seen             [FILL_SLOTS];
  int                                  req_wait             [FILL_SLOTS];
  int                                  req_delay            [FILL_SLOTS];
  cycle_t                              last_fill_activity;

  // Reference model
  mln_fetch_rec_t                      outstanding          [         $];
  mln_fetch_rec_t                      flushed              [         $];
  cycle_t                              flush_cycle;
  cycle_t                              last_event_cycle;
  mln_line_rec_t                       lines                [    line_t];
  line_t                               set_lines            [CACHE_SETS]       [$];
  mln_corruption_t                     corrupt              [longint unsigned];
  logic               [CACHE_WAYS-1:0] tag_corrupt          [CACHE_SETS];
  cycle_t                              tag_flip_cycle       [CACHE_SETS];
  cycle_t                              tag_wipe_cycle       [CACHE_SETS];
  mln_report_t                         word_report          [longint unsigned];
  mln_report_t                         tag_report           [int];
  mln_scrub_finding_t                  scrub_findings       [         $];
  cycle_t                              scrub_read_cycle     [         $];
  int                                  scrub_read_row       [         $];
  int                                  refetch_way          [    line_t];
  line_t                               recent_miss          [         $];
  mln_failed_fill_t                    failed_fills         [         $];
  mln_fill_check_t                     fill_checks          [         $];
  cycle_t                              probe_drop           [    line_t];
  cycle_t                              miss_cycle           [    line_t];
  cycle_t                              req_cycle            [FILL_SLOTS];
  mln_event_t                          fetch_event_log      [         $];
  mln_event_t                          scrub_event_log      [         $];
  bit                                  run_q;
  bit                                  flush_q;
  bit                                  clear_q;
  bit                                  rst_q;

  // Tokens and statistics
  longint unsigned                     tokens_seen;
  longint unsigned                     tokens_expected;
  longint unsigned                     token_slack;
  cycle_t                              fill_token_cycle     [         $];
  longint unsigned                     stat_accepted;
  longint unsigned                     stat_answered;
  longint unsigned                     stat_hits;
  longint unsigned                     stat_strict;
  longint unsigned                     stat_expect_event;
  longint unsigned                     stat_fills           [         4];
  longint unsigned                     stat_fill_errors;
  longint unsigned                     stat_events          [        16];
  longint unsigned                     stat_error_rsp;
  longint unsigned                     stat_flips;
  longint unsigned                     stat_scrub_reads;
  longint unsigned                     stat_scrub_findings;
  longint unsigned                     stat_forced_late;
  cycle_t                              last_accept_cycle;
  cycle_t                              last_scrub_ack_cycle;
  int                                  last_latency;
  cycle_t                              stall_start;
  int                                  stall_cycles;
  bit                                  stall_idle;
  int                                  strict_latency_min;
  int                                  strict_latency_max;

  // Fetches that must not hit a line or set being invalidated
  bit                                  guard_armed;
  bit                                  guard_by_set;
  line_t                               guard_line;
  addr_t                               guard_trigger;
  int                                  guard_row;
  cycle_t                              guard_from;
  cycle_t                              guard_refill         [    line_t];
  int                                  guard_checked;
  cycle_t                              guard_accept;
  line_t                               guard_exempt;

  // ==========================================================================
  // Failure reporting
  // ==========================================================================

  function automatic void fail(input string message);
    errors++;
    $error("[%s cycle %0d] %s", test_name, cycle, message);
    if (errors >= ERROR_LIMIT) begin
      $fatal(1, "FAIL %s: stopped after %0d errors", test_name, errors);
    end
  endfunction

  function automatic logic [XLEN-1:0] mem(input addr_t addr);
    return mem_word(mem_key, addr);
  endfunction

  function automatic bit in_device(input addr_t addr);
    return in_device_region({addr[ADDR_W-1:LINE_OFFSET_W], LINE_OFFSET_W'(0)}, cfg.device_base,
                            cfg.device_mask);
  endfunction

  // ==========================================================================
  // Array backdoor
  // ==========================================================================

  function automatic logic [ROW_BITS-1:0] data_row_read(input int way, input int row);
    case (way)
      0:       return dut.g_way[0].u_data_ram.backdoor_read(row);
      1:       return dut.g_way[1].u_data_ram.backdoor_read(row);
      2:       return dut.g_way[2].u_data_ram.backdoor_read(row);
      default: return dut.g_way[3].u_data_ram.backdoor_read(row);
    endcase
  endfunction

  task automatic data_bit_flip(input int way, input int row, input int position);
    case (way)
      0:       dut.g_way[0].u_data_ram.backdoor_flip(row, position);
      1:       dut.g_way[1].u_data_ram.backdoor_flip(row, position);
      2:       dut.g_way[2].u_data_ram.backdoor_flip(row, position);
      default: dut.g_way[3].u_data_ram.backdoor_flip(row, position);
    endcase
  endtask

  function automatic logic [TAG_ENTRY_W-1:0] tag_read(input int way, input int set);
    case (way)
      0:       return dut.g_way[0].u_tag_ram.backdoor_read(set);
      1:       return dut.g_way[1].u_tag_ram.backdoor_read(set);
      2:       return dut.g_way[2].u_tag_ram.backdoor_read(set);
      default: return dut.g_way[3].u_tag_ram.backdoor_read(set);
    endcase
  endfunction

  task automatic tag_bit_flip(input int way, input int set, input int position);
    case (way)
      0:       dut.g_way[0].u_tag_ram.backdoor_flip(set, position);
      1:       dut.g_way[1].u_tag_ram.backdoor_flip(set, position);
      2:       dut.g_way[2].u_tag_ram.backdoor_flip(set, position);
      default: dut.g_way[3].u_tag_ram.backdoor_flip(set, position);
    endcase
  endtask

  // Ways whose tag entry holds the line with good parity
  function automatic logic [CACHE_WAYS-1:0] ways_holding(input line_t line);
    logic [ CACHE_WAYS-1:0] ways;
    logic [      TAG_W-1:0] tag;
    logic [TAG_ENTRY_W-1:0] entry;
    tag  = tag_of(line_addr(line));
    ways = '0;
    for (int w = 0; w < CACHE_WAYS; w++) begin
      entry = tag_read(w, set_of_line(line));
      if (entry === {^tag, tag}) begin
        ways[w] = 1'b1;
      end
    end
    return ways;
  endfunction

  // ==========================================================================
  // Model queries
  // ==========================================================================

  // A line that was filled and cannot have been replaced: its set has seen at
  // most four lines since it was last emptied, so no fill ever had to evict.
  function automatic bit must_resident(input line_t line, input cycle_t at);
    int set = set_of_line(line);
    if (!lines.exists(line)) begin
      return 1'b0;
    end
    return lines[line].state == LINE_VALID && at >= lines[line].done_cycle + 2
        && set_lines[set].size() <= CACHE_WAYS;
  endfunction

  function automatic bit line_corrupt(input line_t line);
    for (int k = 0; k < WORDS_PER_LINE; k++) begin
      if (corrupt.exists(line * line_t'(WORDS_PER_LINE) + line_t'(k))) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit set_filling(input int set);
    line_t members[$] = set_lines[set];
    foreach (members[i]) begin
      if (lines.exists(members[i]) && lines[members[i]].state == LINE_FILLING) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit fills_idle();
    for (int s = 0; s < FILL_SLOTS; s++) begin
      if (burst[s].active || req_pending[s] || icache_arb_rd_req[s].valid) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit model_idle();
    return fetch_todo.size() == 0 && outstanding.size() == 0 && !core_icache_req.valid
        && fills_idle() && scrub_todo.size() == 0 && !scrub_icache_req.valid;
  endfunction

  function automatic int find_outstanding_half(input addr_t addr);
    foreach (outstanding[i]) begin
      if (outstanding[i].addr[ADDR_W-1:5] == addr[ADDR_W-1:5]) begin
        return i;
      end
    end
    return -1;
  endfunction

  function automatic bit addr_outstanding(input addr_t addr);
    foreach (outstanding[i]) begin
      if (outstanding[i].addr == addr) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit line_outstanding(input line_t line);
    foreach (outstanding[i]) begin
      if (line_of(outstanding[i].addr) == line) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void add_set_line(input line_t line);
    int    set = set_of_line(line);
    line_t members                 [$] = set_lines[set];
    foreach (members[i]) begin
      if (members[i] == line) begin
        return;
      end
    end
    set_lines[set].push_back(line);
  endfunction

  function automatic void clear_line_corruption(input line_t line);
    for (int k = 0; k < WORDS_PER_LINE; k++) begin
      corrupt.delete(line * line_t'(WORDS_PER_LINE) + line_t'(k));
    end
  endfunction

  function automatic void invalidate_line(input line_t line, input cycle_t at);
    if (lines.exists(line) && lines[line].state != LINE_FILLING) begin
      lines[line].state         = LINE_INVALID;
      lines[line].invalid_cycle = at;
    end
    clear_line_corruption(line);
  endfunction

  // Tag parity invalidation: every way of the set, except lines still filling.
  // A scrubber finding gives the cycle of its read, and a fill whose last
  // beat came about then or later may end after the read and be skipped.
  function automatic void wipe_set(input int set, input cycle_t at, input cycle_t read_cycle = 0);
    line_t keep[$];
    line_t members[$] = set_lines[set];
    foreach (members[i]) begin
      line_t line = members[i];
      if (!lines.exists(line)) begin
        continue;
      end
      if (lines[line].state == LINE_FILLING) begin
        keep.push_back(line);
      end else if (lines[line].state == LINE_VALID && (lines[line].done_cycle + 3 >= at
                   || (read_cycle != 0 && lines[line].done_cycle + 2 >= read_cycle))) begin
        // A fill that ended as the invalidation was decided may survive it
        lines[line].state = LINE_MAYBE;
        keep.push_back(line);
      end else begin
        invalidate_line(line, at);
      end
    end
    set_lines[set]      = keep;
    tag_corrupt[set]    = '0;
    tag_wipe_cycle[set] = at;
  endfunction

  function automatic void mark_event_seen_line(input line_t line);
    foreach (outstanding[i]) begin
      if (line_of(outstanding[i].addr) == line) begin
        outstanding[i].event_seen = 1'b1;
      end
    end
  endfunction

  function automatic void mark_event_seen_set(input int set);
    foreach (outstanding[i]) begin
      if (set_of(outstanding[i].addr) == SET_W'(set)) begin
        outstanding[i].event_seen = 1'b1;
      end
    end
  endfunction

  function automatic void reset_model();
    outstanding.delete();
    flushed.delete();
    lines.delete();
    for (int s = 0; s < CACHE_SETS; s++) begin
      set_lines[s].delete();
      tag_corrupt[s] = '0;
    end
    corrupt.delete();
    token_slack += cycle_t'(refetch_way.num());
    refetch_way.delete();
    recent_miss.delete();
    failed_fills.delete();
    fill_checks.delete();
    probe_drop.delete();
    miss_cycle.delete();
    clear_fault_history();
  endfunction

  function automatic void clear_fault_history();
    word_report.delete();
    tag_report.delete();
    scrub_findings.delete();
    scrub_read_cycle.delete();
    scrub_read_row.delete();
  endfunction

  // ==========================================================================
  // Observation of one cycle
  // ==========================================================================

  function automatic bit guarded(input line_t line);
    if (line == guard_exempt) begin
      return 1'b0;
    end
    if (guard_by_set) begin
      return set_of_line(line) == set_of_line(guard_line);
    end
    return line == guard_line;
  endfunction

  // A fetch accepted after the invalidating read is answered only from a
  // fill of its line that delivered a beat after that read
  function automatic void check_guard(input mln_fetch_rec_t fetch, input cycle_t at);
    line_t line = line_of(fetch.addr);
    if (!guard_armed || guard_from == 0 || fetch.accept_cycle < guard_from || !guarded(line)) begin
      return;
    end
    guard_checked++;
    guard_accept = fetch.accept_cycle;
    if (!guard_refill.exists(line) || at < guard_refill[line]) begin
      fail($sformatf(
           "fetch %0d at %h accepted in cycle %0d, after the invalidating read, answered in cycle %0d from the line being invalidated",
           fetch.id,
           fetch.addr,
           fetch.accept_cycle,
           at
           ));
    end
  endfunction

  function automatic void check_response(input mln_fetch_rec_t fetch, input cycle_t at);
    int               latency = int'(at - fetch.accept_cycle);
    line_t            line = line_of(fetch.addr);
    logic  [XLEN-1:0] expected = mem(fetch.addr);
    bit               was_valid;
    string            where;
    where = $sformatf("fetch %0d at %h from cycle %0d", fetch.id, fetch.addr, fetch.accept_cycle);

    stat_answered++;
    last_latency = latency;
    if (latency < int'(HIT_LATENCY)) begin
      fail($sformatf("%s answered after %0d cycles, less than the hit latency", where, latency));
    end
    if (fetch.strict && latency != int'(HIT_LATENCY)) begin
      fail($sformatf("%s hit with no older fetch waiting but took %0d cycles", where, latency));
    end
    if (fetch.strict) begin
      stat_strict++;
      strict_latency_min = latency < strict_latency_min ? latency : strict_latency_min;
      strict_latency_max = latency > strict_latency_max ? latency : strict_latency_max;
    end
    if (fetch.device && fetch.device_events != 1) begin
      fail($sformatf("%s raised %0d EVT_DEVICE_FETCH events", where, fetch.device_events));
    end
    check_guard(fetch, at);

    if (icache_core_rsp.error) begin
      stat_error_rsp++;
      if (!fetch.device && !fetch.error_required) begin
        fail($sformatf("%s got the error flag with no failed fill or device region", where));
      end
      return;
    end

    if (fetch.device) begin
      fail($sformatf("%s is in the device region but got no error flag", where));
    end
    if (fetch.error_required) begin
      fail($sformatf("%s waited for a fill that failed before its word, no error flag", where));
    end
    if (icache_core_rsp.data !== expected) begin
      fail($sformatf("%s answered %h, memory holds %h", where, icache_core_rsp.data, expected));
    end
    if (fetch.expect_event && !fetch.event_seen) begin
      fail($sformatf("%s read a corrupted word or tag and raised no error event", where));
    end

    // A three-cycle answer can only come from a hit
    if (latency == int'(HIT_LATENCY)) begin
      stat_hits++;
      was_valid = 1'b0;
      if (lines.exists(line)) begin
        mln_line_rec_t record = lines[line];
        was_valid = record.state inside {LINE_VALID, LINE_MAYBE}
                 && record.done_cycle <= fetch.accept_cycle + 1;
        was_valid |= record.state == LINE_INVALID && record.invalid_cycle > fetch.accept_cycle;
      end
      if (!was_valid) begin
        fail($sformatf("%s hit although its line is not valid in the model", where));
      end
    end
  endfunction

  function automatic void observe_responses(input cycle_t at);
    mln_fetch_rec_t fetch;
    if (!icache_core_rsp.valid) begin
      return;
    end
    if (outstanding.size() != 0) begin
      fetch = outstanding.pop_front();
      check_response(fetch, at);
    end else if (flushed.size() != 0 && at <= flush_cycle + 1) begin
      fetch = flushed.pop_front();
      check_response(fetch, at);
    end else begin
      fail("response with no fetch outstanding");
    end
  endfunction

  // A report of a fault the model no longer holds: say who reported it first
  function automatic void fail_unknown_word(input string what, input longint unsigned word);
    if (word_report.exists(word)) begin
      fail($sformatf(
           "%s: that fault was already reported by the %s in cycle %0d",
           what,
           word_report[word].by_scrubber ? "scrubber" : "fetch pipeline",
           word_report[word].report_cycle
           ));
    end else begin
      fail($sformatf("%s, which holds no injected error", what));
    end
  endfunction

  function automatic void fail_unknown_set(input string what, input int set);
    if (tag_report.exists(set)) begin
      fail($sformatf(
           "%s: the tag fault of set %0d was already reported by the %s in cycle %0d",
           what,
           set,
           tag_report[set].by_scrubber ? "scrubber" : "fetch pipeline",
           tag_report[set].report_cycle
           ));
    end else begin
      fail($sformatf("%s, but set %0d holds no injected tag error", what, set));
    end
  endfunction

  function automatic void data_event(input mln_event_t event_in, input cycle_t at);
    longint unsigned word = word_of(event_in.addr);
    line_t           line = line_of(event_in.addr);
    mln_corruption_t mark;
    mln_event_e      kind;

    if (event_in.set != set_of(event_in.addr)) begin
      fail($sformatf(
           "data error event set %0d does not match address %h", event_in.set, event_in.addr));
    end
    if (!addr_outstanding(event_in.addr)) begin
      fail($sformatf("data error event address %h is not an outstanding fetch", event_in.addr));
    end
    if (!corrupt.exists(word)) begin
      fail_unknown_word($sformatf("%s for address %h", event_in.kind.name(), event_in.addr), word);
      return;
    end

    mark = corrupt[word];
    kind = mark.flips == 1 ? EVT_DATA_SINGLE : EVT_DATA_DOUBLE;
    if (event_in.kind != kind) begin
      fail($sformatf(
           "address %h with %0d flipped bits raised %s, expected %s",
           event_in.addr,
           mark.flips,
           event_in.kind.name(),
           kind.name()
           ));
    end
    if (event_in.syndrome != 8'(mark.syndrome)) begin
      fail($sformatf(
           "%s at %h carries syndrome %h, expected %h",
           event_in.kind.name(),
           event_in.addr,
           event_in.syndrome,
           mark.syndrome
           ));
    end
    if (!mark.ways[event_in.way]) begin
      fail($sformatf(
           "%s at %h names way %0d, the line sits in ways %b",
           event_in.kind.name(),
           event_in.addr,
           event_in.way,
           mark.ways
           ));
    end

    word_report[word] = '{report_cycle: at, by_scrubber: 1'b0};
    tag_corrupt[event_in.set][event_in.way] = 1'b0;
    invalidate_line(line, at);
    mark_event_seen_line(line);
    refetch_way[line] = int'(event_in.way);
  endfunction

  // The probe of a miss can report after a fast fill has answered the fetch
  function automatic bit missed_recently(input line_t line, input cycle_t at);
    if (line_outstanding(line)) begin
      return 1'b1;
    end
    return miss_cycle.exists(line) && miss_cycle[line] + PROBE_WINDOW >= at;
  endfunction

  // A recent prefetch request of the line in either slot
  function automatic int recent_prefetch(input line_t line, input cycle_t at);
    for (int s = 0; s < FILL_SLOTS; s++) begin
      bit same_line = line_of(req_seen[s].addr) == line;
      bit recent = req_cycle[s] + PROBE_WINDOW >= at;
      if (same_line && recent && req_seen[s].cls == RD_CLASS_PREFETCH) begin
        return s;
      end
    end
    return -1;
  endfunction

  function automatic void tag_event(input mln_event_t event_in, input cycle_t at);
    int                     set = int'(event_in.set);
    line_t                  line = line_of(event_in.addr);
    addr_t                  base = line_addr(line);
    logic  [CACHE_WAYS-1:0] flags = tag_corrupt[set];
    bit                     after_miss = missed_recently(line - 1, at);
    bit                     by_fetch = addr_outstanding(event_in.addr);
    bit                     by_probe = after_miss && !by_fetch;
    bit                     either = after_miss && by_fetch && event_in.addr == base;
    int                     slot;

    if (event_in.set != set_of(event_in.addr)) begin
      fail($sformatf(
           "tag parity event set %0d does not match address %h", event_in.set, event_in.addr));
    end
    if (!by_fetch && !after_miss) begin
      fail($sformatf(
           "tag parity event address %h is neither an outstanding fetch nor the line after a miss",
           event_in.addr
           ));
    end
    if (by_probe && event_in.addr != base) begin
      fail($sformatf(
           "EVT_TAG_PARITY of the next-line probe carries address %h, expected line address %h",
           event_in.addr,
           base
           ));
    end
    if (flags == '0) begin
      fail_unknown_set($sformatf("EVT_TAG_PARITY for %h", event_in.addr), set);
      return;
    end
    if (event_in.syndrome != {4'b0, flags}) begin
      fail($sformatf(
           "EVT_TAG_PARITY for set %0d flags ways %b, expected %b",
           set,
           event_in.syndrome[3:0],
           flags
           ));
    end
    if (event_in.way != '0) begin
      fail($sformatf(
           "EVT_TAG_PARITY carries way %0d; the field does not apply and must be zero", event_in.way
           ));
    end

    tag_report[set] = '{report_cycle: at, by_scrubber: 1'b0};
    wipe_set(set, at);
    mark_event_seen_set(set);

    // Probe: prefetch dropped, no refetch, no token
    if (by_probe) begin
      probe_drop[line] = at;
      slot = recent_prefetch(line, at);
      if (slot >= 0) begin
        fail($sformatf(
             "slot %0d requested a prefetch of %h although its probe found a tag parity error",
             slot,
             base
             ));
      end
      return;
    end

    // Refetch decision
    if (in_device(event_in.addr)) begin
      // Answered with the error flag and EVT_DEVICE_FETCH, never read
      return;
    end
    if (lines.exists(line)) begin
      if (lines[line].state == LINE_FILLING) begin
        // The replayed fetch waits for the fill already in a slot
        return;
      end
      if (lines[line].state == LINE_MAYBE) begin
        refetch_way[line] = REFETCH_OPTIONAL;
        return;
      end
    end

    // The fetch of the line's first word and the probe of the line read the
    // same tags, and either may report them.
    refetch_way[line] = either ? REFETCH_OPTIONAL : REFETCH_ANY_WAY;
  endfunction

  function automatic void observe_fetch_event(input cycle_t at);
    mln_event_t event_in = icache_fcu_fetch_event;
    bit         matched = 1'b0;
    bit         fields_ok;
    if (!event_in.valid) begin
      return;
    end
    stat_events[event_in.kind]++;
    last_event_cycle = at;
    fetch_event_log.push_back(event_in);
    case (event_in.kind)
      EVT_DATA_SINGLE, EVT_DATA_DOUBLE: data_event(event_in, at);
      EVT_TAG_PARITY: tag_event(event_in, at);
      EVT_DEVICE_FETCH: begin
        foreach (outstanding[i]) begin
          if (!matched && outstanding[i].device && outstanding[i].addr == event_in.addr
              && outstanding[i].device_events == 0) begin
            outstanding[i].device_events++;
            matched = 1'b1;
          end
        end
        if (!matched) begin
          fail($sformatf(
               "EVT_DEVICE_FETCH for %h matches no outstanding device-region fetch", event_in.addr
               ));
        end
        fields_ok = event_in.set == set_of(event_in.addr) && event_in.syndrome == '0 &&
            event_in.way == '0;
        if (!fields_ok) begin
          fail($sformatf(
               "EVT_DEVICE_FETCH fields: set %0d syndrome %h way %0d for address %h",
               event_in.set,
               event_in.syndrome,
               event_in.way,
               event_in.addr
               ));
        end
      end
      default: fail($sformatf("fetch event port raised %s", event_in.kind.name()));
    endcase
  endfunction

  function automatic void observe_fill_event(input cycle_t at);
    bit               fields_ok;
    mln_event_t       event_in = icache_fcu_fill_event;
    bit               matched = 1'b0;
    mln_failed_fill_t keep                             [$];

    if (event_in.valid) begin
      stat_events[event_in.kind]++;
      last_event_cycle = at;
      if (event_in.kind != EVT_FILL_ERROR) begin
        fail($sformatf("fill event port raised %s", event_in.kind.name()));
      end
      foreach (failed_fills[i]) begin
        bit same_line = failed_fills[i].line == line_of(event_in.addr);
        if (!matched && !failed_fills[i].event_seen && same_line) begin
          failed_fills[i].event_seen = 1'b1;
          matched = 1'b1;
        end
      end
      if (!matched) begin
        fail($sformatf("EVT_FILL_ERROR for %h matches no failed fill", event_in.addr));
      end
      fields_ok = event_in.addr[LINE_OFFSET_W-1:0] == '0 && event_in.set == set_of(event_in.addr) &&
          event_in.syndrome == '0;
      if (!fields_ok) begin
        fail($sformatf(
             "EVT_FILL_ERROR fields: address %h set %0d syndrome %h",
             event_in.addr,
             event_in.set,
             event_in.syndrome
             ));
      end
    end

    foreach (failed_fills[i]) begin
      if (failed_fills[i].event_seen) begin
        continue;
      end
      if (at > failed_fills[i].end_cycle + FILL_EVENT_WINDOW) begin
        addr_t failed_line = line_addr(failed_fills[i].line);
        fail($sformatf("fill of line %h failed and raised no EVT_FILL_ERROR", failed_line));
      end else begin
        keep.push_back(failed_fills[i]);
      end
    end
    failed_fills = keep;
  endfunction

  // Oldest unreported finding of a recent scrubber read that the event can name
  function automatic int find_finding(input mln_event_t event_in, input bit is_tag,
                                      input bit match_syndrome, input bit match_row);
    foreach (scrub_findings[i]) begin
      mln_scrub_finding_t finding = scrub_findings[i];
      if (finding.reported || finding.is_tag != is_tag || finding.set != int'(event_in.set)) begin
        continue;
      end
      if (match_row && finding.row != int'(row_of(event_in.addr))) begin
        continue;
      end
      if (!is_tag && !finding.ways[event_in.way]) begin
        continue;
      end
      if (match_syndrome && !is_tag && finding.syndrome != event_in.syndrome) begin
        continue;
      end
      if (match_syndrome && is_tag && event_in.syndrome != {4'b0, finding.ways}) begin
        continue;
      end
      return i;
    end
    return -1;
  endfunction

  // Best match first: syndrome and row, then syndrome, then row, then the set alone
  function automatic int pick_finding(input mln_event_t event_in, input bit is_tag);
    int index = find_finding(event_in, is_tag, 1'b1, 1'b1);
    if (index < 0) begin
      index = find_finding(event_in, is_tag, 1'b1, 1'b0);
    end
    if (index < 0) begin
      index = find_finding(event_in, is_tag, 1'b0, 1'b1);
    end
    if (index < 0) begin
      index = find_finding(event_in, is_tag, 1'b0, 1'b0);
    end
    return index;
  endfunction

  // Row index in [12:5], and for a data error the tag of the way as read
  function automatic void check_scrub_addr(input mln_event_t event_in,
                                           input mln_scrub_finding_t finding);
    addr_t row_addr = addr_t'(finding.row) << (LINE_OFFSET_W - 1);
    addr_t line_tag = addr_t'(tag_of(addr_t'(finding.word << 3))) << (LINE_OFFSET_W + SET_W);
    addr_t read_tag = addr_t'(finding.tags[event_in.way]) << (LINE_OFFSET_W + SET_W);
    bit    good;
    if (finding.is_tag) begin
      good = event_in.addr == row_addr;
    end else begin
      good = event_in.addr == (line_tag | row_addr) || event_in.addr == (read_tag | row_addr);
    end
    if (!good) begin
      fail($sformatf(
           "%s for row %0d way %0d carries address %h, expected %h",
           event_in.kind.name(),
           finding.row,
           event_in.way,
           event_in.addr,
           finding.is_tag ? row_addr : line_tag | row_addr
           ));
    end
  endfunction

  function automatic void scrub_tag_event(input mln_event_t event_in, input cycle_t at);
    int                 set = int'(event_in.set);
    int                 index = pick_finding(event_in, 1'b1);
    mln_scrub_finding_t finding;

    if (index < 0) begin
      fail_unknown_set($sformatf("EVT_SCRUB_TAG for set %0d", set), set);
      return;
    end
    scrub_findings[index].reported = 1'b1;
    finding = scrub_findings[index];
    check_scrub_addr(event_in, finding);

    // The set was invalidated after the scrubber read it, so the read is stale
    if (tag_wipe_cycle[set] > finding.ack_cycle || tag_corrupt[set] == '0) begin
      fail_unknown_set($sformatf(
                       "EVT_SCRUB_TAG for set %0d read in cycle %0d", set, finding.ack_cycle), set);
      return;
    end
    if (event_in.syndrome != {4'b0, finding.ways}) begin
      fail($sformatf(
           "EVT_SCRUB_TAG for set %0d flags ways %b, expected %b",
           set,
           event_in.syndrome[3:0],
           finding.ways
           ));
    end
    if (event_in.way != '0) begin
      fail($sformatf(
           "EVT_SCRUB_TAG carries way %0d; the field does not apply and must be zero", event_in.way
           ));
    end

    tag_report[set] = '{report_cycle: at, by_scrubber: 1'b1};
    wipe_set(set, at, finding.ack_cycle);
    mark_event_seen_set(set);

    // Data errors of the same read may still be reported after the set is gone
    foreach (scrub_findings[i]) begin
      if (!scrub_findings[i].is_tag && scrub_findings[i].set == set
          && scrub_findings[i].ack_cycle == finding.ack_cycle) begin
        scrub_findings[i].wiped = 1'b1;
      end
    end
  endfunction

  function automatic void scrub_data_event(input mln_event_t event_in, input cycle_t at);
    int                 index = pick_finding(event_in, 1'b0);
    mln_scrub_finding_t finding;
    addr_t              addr;

    if (index < 0) begin
      fail($sformatf(
           "EVT_SCRUB_DATA for set %0d way %0d, but no recent scrubber read found a bad word there",
           event_in.set,
           event_in.way
           ));
      return;
    end
    scrub_findings[index].reported = 1'b1;
    finding = scrub_findings[index];
    addr = addr_t'(finding.word << 3);
    if (event_in.syndrome != 8'(finding.syndrome)) begin
      fail($sformatf(
           "EVT_SCRUB_DATA for set %0d way %0d carries syndrome %h, expected %h",
           event_in.set,
           event_in.way,
           event_in.syndrome,
           finding.syndrome
           ));
    end
    check_scrub_addr(event_in, finding);

    if (corrupt.exists(finding.word)) begin
      word_report[finding.word] = '{report_cycle: at, by_scrubber: 1'b1};
      tag_corrupt[event_in.set][event_in.way] = 1'b0;
      invalidate_line(line_of(addr), at);
      mark_event_seen_line(line_of(addr));
    end else if (!finding.wiped) begin
      fail_unknown_word($sformatf("EVT_SCRUB_DATA for %h read in cycle %0d", addr, finding.ack_cycle
                        ), finding.word);
    end
  endfunction

  function automatic void observe_scrub_event(input cycle_t at);
    mln_event_t event_in = icache_fcu_scrub_event;
    if (!event_in.valid) begin
      return;
    end
    stat_events[event_in.kind]++;
    last_event_cycle = at;
    scrub_event_log.push_back(event_in);
    case (event_in.kind)
      EVT_SCRUB_TAG:  scrub_tag_event(event_in, at);
      EVT_SCRUB_DATA: scrub_data_event(event_in, at);
      default:        fail($sformatf("scrub event port raised %s", event_in.kind.name()));
    endcase
  endfunction

  function automatic logic [CACHE_WAYS-1:0][TAG_W-1:0] tags_of_set(input int set);
    logic [ CACHE_WAYS-1:0][TAG_W-1:0] tags;
    logic [TAG_ENTRY_W-1:0]            entry;
    for (int w = 0; w < CACHE_WAYS; w++) begin
      entry   = tag_read(w, set);
      tags[w] = entry[TAG_W-1:0];
    end
    return tags;
  endfunction

  // Faults present in a row at the scrubber read, and whether they must be reported
  function automatic void add_data_finding(input cycle_t ack, input int row,
                                           input longint unsigned word, input bit must);
    mln_scrub_finding_t finding;
    finding.ack_cycle   = ack;
    finding.set         = row >> 1;
    finding.row         = row;
    finding.is_tag      = 1'b0;
    finding.word        = word;
    finding.ways        = corrupt[word].ways;
    finding.tags        = tags_of_set(row >> 1);
    finding.syndrome    = corrupt[word].syndrome;
    finding.must_report = must;
    finding.reported    = 1'b0;
    finding.wiped       = 1'b0;
    scrub_findings.push_back(finding);
    stat_scrub_findings++;
  endfunction

  function automatic void add_tag_finding(input cycle_t ack, input int row, input bit must);
    mln_scrub_finding_t finding;
    finding             = '{default: '0};
    finding.ack_cycle   = ack;
    finding.set         = row >> 1;
    finding.row         = row;
    finding.is_tag      = 1'b1;
    finding.ways        = tag_corrupt[row>>1];
    finding.tags        = tags_of_set(row >> 1);
    finding.must_report = must;
    scrub_findings.push_back(finding);
    stat_scrub_findings++;
  endfunction

  function automatic void snapshot_row(input int row, input cycle_t at);
    int set = row >> 1;
    bit stable = !set_filling(set);
    foreach (corrupt[word]) begin
      addr_t addr = addr_t'(word << 3);
      if (int'(row_of(addr)) == row) begin
        add_data_finding(at, row, word, stable && must_resident(line_of(addr), at
                         ) && corrupt[word].flip_cycle <= at);
      end
    end
    if (tag_corrupt[set] != '0) begin
      add_tag_finding(at, row,
                      stable && set_lines[set].size() <= CACHE_WAYS && tag_flip_cycle[set] <= at);
    end
    scrub_read_cycle.push_back(at);
    scrub_read_row.push_back(row);
  endfunction

  // A flip just after a scrubber read of its row may or may not be seen by it
  function automatic void note_late_flip(input addr_t addr, input bit is_tag);
    foreach (scrub_read_cycle[i]) begin
      bit same_row = is_tag ? (scrub_read_row[i] >> 1) == int'(set_of(
          addr
      )) : scrub_read_row[i] == int'(row_of(
          addr
      ));
      if (same_row && scrub_read_cycle[i] + 2 >= cycle) begin
        if (is_tag) begin
          add_tag_finding(scrub_read_cycle[i], scrub_read_row[i], 1'b0);
        end else begin
          add_data_finding(scrub_read_cycle[i], scrub_read_row[i], word_of(addr), 1'b0);
        end
      end
    end
  endfunction

  // A late row write of a fill can overwrite a flip made just after its beat
  function automatic bit word_bad_in_array(input addr_t addr, input logic [CACHE_WAYS-1:0] ways);
    logic [ECC_CODE_W-1:0] good = {code_check(mem(addr)), mem(addr)};
    for (int w = 0; w < CACHE_WAYS; w++) begin
      logic [ROW_BITS-1:0] row_bits;
      if (!ways[w]) begin
        continue;
      end
      row_bits = data_row_read(w, int'(row_of(addr)));
      if (row_bits[int'(addr[4:3])*ECC_CODE_W+:ECC_CODE_W] !== good) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A recent scrubber read found a fault in the line that it has not reported yet
  function automatic bit scrub_pending(input line_t line);
    foreach (scrub_findings[i]) begin
      mln_scrub_finding_t finding = scrub_findings[i];
      bit same_line = line_of(addr_t'(finding.word << 3)) == line;
      if (!finding.reported && (finding.is_tag ? finding.set == set_of_line(
              line
          ) : same_line)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic [CACHE_WAYS-1:0] ways_reported(input mln_scrub_finding_t finding);
    logic [CACHE_WAYS-1:0] ways = '0;
    foreach (scrub_findings[i]) begin
      bit same_read = scrub_findings[i].ack_cycle == finding.ack_cycle
                   && scrub_findings[i].row == finding.row;
      if (same_read && scrub_findings[i].reported && !scrub_findings[i].is_tag) begin
        ways |= scrub_findings[i].ways;
      end
    end
    return ways;
  endfunction

  // Every fault a scrubber read found in a valid, settled line is reported
  function automatic void check_scrub_findings(input cycle_t at);
    mln_scrub_finding_t keep[$];
    foreach (scrub_findings[i]) begin
      mln_scrub_finding_t finding = scrub_findings[i];
      addr_t              addr = addr_t'(finding.word << 3);
      bit                 missed;
      if (at < finding.ack_cycle + SCRUB_WINDOW) begin
        keep.push_back(finding);
        continue;
      end
      if (!finding.must_report || finding.reported) begin
        continue;
      end
      if (finding.is_tag) begin
        missed = tag_wipe_cycle[finding.set] <= finding.ack_cycle
              && tag_corrupt[finding.set] != '0 && set_lines[finding.set].size() <= CACHE_WAYS;
        if (missed) begin
          fail($sformatf(
               "scrubber read row %0d in cycle %0d with bad tag parity in ways %b of set %0d, no event",
               finding.row,
               finding.ack_cycle,
               finding.ways,
               finding.set
               ));
        end
      end else begin
        missed = corrupt.exists(finding.word) && must_resident(line_of(addr), at) &&
            word_bad_in_array(addr, finding.ways);
        if (missed) begin
          fail($sformatf(
               "scrubber read row %0d in cycle %0d with a bad word at %h in ways %b, no event (ways %b reported by that read)",
               finding.row,
               finding.ack_cycle,
               addr,
               finding.ways,
               ways_reported(
                   finding
               )
               ));
        end
      end
    end
    scrub_findings = keep;
    while (scrub_read_cycle.size() != 0 && scrub_read_cycle[0] + SCRUB_WINDOW < at) begin
      void'(scrub_read_cycle.pop_front());
      void'(scrub_read_row.pop_front());
    end
  endfunction

  function automatic void new_request(input int slot, input mln_rd_req_t request, input cycle_t at);
    line_t line = line_of(request.addr);
    int other = 1 - slot;
    int index;
    bit follows;
    bit other_pending;
    bit other_active;
    string where = $sformatf("slot %0d %s fill of %h", slot, class_name(request.cls), request.addr);

    stat_fills[request.cls]++;
    burst[slot].has_critical = 1'b0;
    burst[slot].refetch_way  = -1;

    if (request.addr[4:0] != '0) begin
      fail($sformatf("%s is not 32-byte aligned", where));
    end
    if (in_device(request.addr)) begin
      fail($sformatf("%s reads the device region", where));
    end
    if (burst[slot].active) begin
      fail($sformatf(
           "%s requested while the slot still waits for beats of %h", where, burst[slot].addr));
    end
    other_pending = req_pending[other] && line_of(req_seen[other].addr) == line;
    other_active  = burst[other].active && line_of(burst[other].addr) == line;
    if (other_pending || other_active) begin
      fail($sformatf("%s while the other slot fills the same line", where));
    end

    case (request.cls)
      RD_CLASS_REFETCH, RD_CLASS_DEMAND: begin
        if (request.cls == RD_CLASS_REFETCH) begin
          if (!refetch_way.exists(line)) begin
            fail($sformatf("%s: no data or tag error calls for a refetch of this line", where));
          end else begin
            burst[slot].refetch_way = refetch_way[line] < 0 ? -1 : refetch_way[line];
            refetch_way.delete(line);
          end
          tokens_expected++;
        end else begin
          if (refetch_way.exists(line) && refetch_way[line] != REFETCH_OPTIONAL) begin
            fail($sformatf(
                 "%s follows a data or tag error and must use the error refetch class", where));
          end
          refetch_way.delete(line);
          if (must_resident(line, at)) begin
            fail($sformatf(
                 "%s, but the line is resident and its set never held more than four lines", where
                 ));
          end
        end
        index = find_outstanding_half(request.addr);
        if (index < 0) begin
          fail($sformatf("%s: no outstanding fetch needs that half line", where));
        end else begin
          burst[slot].critical_id  = outstanding[index].id;
          burst[slot].has_critical = 1'b1;
        end
        miss_cycle[line] = at;
        recent_miss.push_back(line);
        if (recent_miss.size() > 16) begin
          void'(recent_miss.pop_front());
        end
      end
      RD_CLASS_PREFETCH: begin
        follows = line_outstanding(line - 1);
        foreach (recent_miss[i]) begin
          if (recent_miss[i] == line - 1) begin
            follows = 1'b1;
          end
        end
        if (!follows) begin
          fail($sformatf("%s does not follow a missed line", where));
        end
        if (request.addr[LINE_OFFSET_W-1:0] != '0) begin
          fail($sformatf("%s does not start at the first half of the line", where));
        end
        if (must_resident(line, at)) begin
          fail($sformatf("%s, but the line is resident", where));
        end
        if (probe_drop.exists(line) && at <= probe_drop[line] + PROBE_WINDOW) begin
          fail($sformatf(
               "%s, but its probe found a tag parity error in cycle %0d", where, probe_drop[line]));
        end
      end
      default: fail($sformatf("%s: the cache never issues the device class", where));
    endcase

    add_set_line(line);
    lines[line] = '{state: LINE_FILLING, done_cycle: 0, invalid_cycle: 0};
  endfunction

  function automatic void start_burst(input int slot, input mln_rd_req_t request, input cycle_t at);
    line_t          line = line_of(request.addr);
    mln_fill_plan_t plan;
    int             latency;

    if (fill_plans.exists(line)) begin
      plan = fill_plans[line];
      fill_plans.delete(line);
    end else begin
      latency = $urandom_range(latency_max, latency_min);
      if ($urandom_range(99) < latency_l2_percent) begin
        latency = L2_LATENCY;
      end
      plan.latency = latency;
      for (int i = 0; i < FILL_BEATS; i++) begin
        plan.gap[i] = $urandom_range(gap_max);
      end
      plan.error_beat = -1;
      plan.error_resp = AXI_RESP_OKAY;
      if ($urandom_range(99) < fill_error_percent) begin
        plan.error_beat = $urandom_range(FILL_BEATS - 1);
        plan.error_resp = $urandom_range(1) != 0 ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
      end
    end

    burst[slot].active      = 1'b1;
    burst[slot].addr        = request.addr;
    burst[slot].cls         = request.cls;
    burst[slot].grant_cycle = at;
    burst[slot].beat        = 0;
    if (plan.latency < 1) begin
      plan.latency = 1;
    end
    burst[slot].next_cycle = at + cycle_t'(plan.latency);
    burst[slot].gap        = plan.gap;
    burst[slot].error_beat = plan.error_beat;
    burst[slot].error_resp = plan.error_resp;
    burst[slot].failed     = 1'b0;
    burst[slot].flushed    = 1'b0;
    burst[slot].row_cycle  = '{0, 0};
  endfunction

  function automatic void fill_failed(input int slot, input int beat, input cycle_t at);
    line_t line = line_of(burst[slot].addr);
    stat_fill_errors++;
    burst[slot].failed = 1'b1;
    failed_fills.push_back('{line: line, end_cycle: at + cycle_t'(FILL_BEATS), event_seen: 1'b0
                           });
    if (burst[slot].cls == RD_CLASS_PREFETCH) begin
      return;
    end
    if (burst[slot].flushed) begin
      token_slack++;
      return;
    end
    tokens_expected++;
    fill_token_cycle.push_back(at);
    if (!burst[slot].has_critical) begin
      return;
    end
    foreach (outstanding[i]) begin
      if (outstanding[i].id == burst[slot].critical_id) begin
        if (beat <= critical_beat(outstanding[i].addr)) begin
          outstanding[i].error_required = 1'b1;
        end
      end
    end
  endfunction

  function automatic void finish_burst(input int slot, input cycle_t at);
    line_t line = line_of(burst[slot].addr);
    burst[slot].active = 1'b0;
    if (burst[slot].failed) begin
      invalidate_line(line, at);
      return;
    end
    lines[line].state      = burst[slot].flushed ? LINE_MAYBE : LINE_VALID;
    lines[line].done_cycle = at;
    // Flips made after a row was written survive the fill
    for (int k = 0; k < WORDS_PER_LINE; k++) begin
      longint unsigned word = line * line_t'(WORDS_PER_LINE) + line_t'(k);
      int row = ((k >> 2) == int'(burst[slot].addr[5])) ? 0 : 1;
      if (corrupt.exists(word) && corrupt[word].flip_cycle <= burst[slot].row_cycle[row] + 2) begin
        corrupt.delete(word);
      end
    end
    fill_checks.push_back('{line: line, due_cycle: at + 3, way: burst[slot].refetch_way});
  endfunction

  function automatic void observe_requests(input cycle_t at);
    for (int s = 0; s < FILL_SLOTS; s++) begin
      mln_rd_req_t request = icache_arb_rd_req[s];
      if (request.valid) begin
        if (!ctrl_icache_run && !run_q) begin
          fail($sformatf("slot %0d requests %h while the pair is not in RUN", s, request.addr));
        end
        if (!req_pending[s]) begin
          new_request(s, request, at);
          req_pending[s] = 1'b1;
          req_seen[s]    = request;
          req_cycle[s]   = at;
        end
        if (arb_icache_grant[s]) begin
          start_burst(s, request, at);
          req_pending[s] = 1'b0;
          req_wait[s]    = 0;
          req_delay[s]   = $urandom_range(grant_delay_max);
          last_fill_activity = at;
        end else begin
          req_wait[s]++;
        end
      end else if (req_pending[s]) begin
        if (!flush_q && !ctrl_icache_flush) begin
          fail($sformatf(
               "slot %0d withdrew its request for %h before the grant", s, req_seen[s].addr));
        end
        invalidate_line(line_of(req_seen[s].addr), at);
        req_pending[s] = 1'b0;
        req_wait[s]    = 0;
      end
    end
  endfunction

  function automatic void observe_beat(input cycle_t at);
    int slot;
    int beat;
    if (!axi_icache_rd_rsp.valid || int'(axi_icache_rd_rsp.kind) >= FILL_SLOTS) begin
      return;
    end
    slot = int'(axi_icache_rd_rsp.kind);
    beat = burst[slot].beat;
    last_fill_activity = at;
    if (guard_armed && guard_from != 0 && burst[slot].grant_cycle >= guard_from) begin
      line_t line = line_of(burst[slot].addr);
      if (guarded(line) && !guard_refill.exists(line)) begin
        guard_refill[line] = at;
      end
    end
    if (beat == 1) begin
      burst[slot].row_cycle[0] = at;
    end
    if (beat == 3) begin
      burst[slot].row_cycle[1] = at;
    end
    if (axi_icache_rd_rsp.resp != AXI_RESP_OKAY && !burst[slot].failed) begin
      fill_failed(slot, beat, at);
    end
    burst[slot].beat++;
    if (axi_icache_rd_rsp.last) begin
      finish_burst(slot, at);
    end
  endfunction

  // Scrub read handshake
  function automatic void observe_scrub_ack(input cycle_t at);
    if (scrub_icache_req.valid && scrub_icache_req.forced && !icache_scrub_ack) begin
      if (!forced_late_seen) begin
        stat_forced_late++;
        fail($sformatf(
             "forced scrubber read of row %0d not taken in its first cycle", scrub_icache_req.row));
      end
      forced_late_seen = 1'b1;
    end
    if (!(scrub_icache_req.valid && icache_scrub_ack)) begin
      return;
    end
    forced_late_seen = 1'b0;
    if (scrub_todo.size() != 0) begin
      void'(scrub_todo.pop_front());
    end
    stat_scrub_reads++;
    last_event_cycle     = at;
    last_scrub_ack_cycle = at;
    if (guard_armed && guard_from == 0 && guard_row == int'(scrub_icache_req.row)) begin
      guard_from = at + 1;
    end
    snapshot_row(int'(scrub_icache_req.row), at);
  endfunction

  function automatic void observe_accept(input cycle_t at);
    mln_fetch_rec_t fetch;
    line_t          line;
    int             set;
    bit             older_strict = 1'b1;

    fetch_accepted = core_icache_req.valid && icache_core_ready;
    if (!fetch_accepted) begin
      return;
    end
    if (!ctrl_icache_run && !run_q) begin
      fail($sformatf("fetch %h accepted while the pair is not in RUN", core_icache_req.addr));
    end
    stat_accepted++;
    last_accept_cycle = at;
    line = line_of(core_icache_req.addr);
    set = set_of_line(line);
    foreach (outstanding[i]) begin
      older_strict &= outstanding[i].strict;
    end

    fetch.id = next_fetch_id++;
    fetch.addr = core_icache_req.addr;
    fetch.accept_cycle = at;
    fetch.device = in_device(fetch.addr);
    fetch.error_required = fetch.device;
    fetch.event_seen = 1'b0;
    fetch.device_events = 0;
    fetch.expect_event = must_resident(line, at) &&
        (corrupt.exists(word_of(fetch.addr)) || tag_corrupt[set] != '0);
    fetch.strict = !fetch.device && must_resident(line, at) && older_strict &&
        !corrupt.exists(word_of(fetch.addr)) && tag_corrupt[set] == '0 && !flush_q && !clear_q &&
        !scrub_icache_req.valid && !scrub_pending(line);
    stat_expect_event += fetch.expect_event;
    outstanding.push_back(fetch);
    if (guard_armed && guard_from == 0 && guard_row < 0 && fetch.addr == guard_trigger) begin
      guard_from = at + 1;
    end
  endfunction

  function automatic void observe_control(input cycle_t at);
    if (ctrl_icache_flush) begin
      flush_cycle = at;
      foreach (outstanding[i]) begin
        flushed.push_back(outstanding[i]);
      end
      outstanding.delete();
      for (int s = 0; s < FILL_SLOTS; s++) begin
        if (burst[s].active) begin
          burst[s].flushed = 1'b1;
        end
      end
      token_slack += cycle_t'(refetch_way.num());
      refetch_way.delete();
    end
    if (ctrl_icache_clear) begin
      if (icache_ctrl_busy) begin
        fail("pair clear applied by the testbench while the cache is busy");
      end
      lines.delete();
      for (int s = 0; s < CACHE_SETS; s++) begin
        set_lines[s].delete();
        tag_corrupt[s] = '0;
      end
      corrupt.delete();
      token_slack += cycle_t'(refetch_way.num());
      refetch_way.delete();
      recent_miss.delete();
      probe_drop.delete();
      miss_cycle.delete();
      clear_fault_history();
    end
  endfunction

  function automatic void check_busy(input cycle_t at, input bit owed);
    if (owed && !icache_ctrl_busy) begin
      fail("busy is low while a granted fill still waits for beats");
    end
    if (!owed && icache_ctrl_busy && at > last_fill_activity + 2) begin
      bit any_active = 1'b0;
      for (int s = 0; s < FILL_SLOTS; s++) begin
        any_active |= burst[s].active;
      end
      if (!any_active) begin
        fail("busy is high with no granted fill outstanding");
      end
    end
  endfunction

  // A stall with nothing to explain it is reported once, with its length
  function automatic void check_ready(input cycle_t at);
    bit quiet;
    bit hits_only = 1'b1;
    bit stalled;
    quiet = ctrl_icache_run && run_q && !ctrl_icache_block && !flush_q && !clear_q
         && !ctrl_icache_flush && !ctrl_icache_clear && fills_idle() && flushed.size() == 0
         && at > last_fill_activity + 3 && at > last_event_cycle + 3 && !scrub_icache_req.valid;
    foreach (outstanding[i]) begin
      hits_only &= outstanding[i].strict;
    end
    stalled = quiet && hits_only && !icache_core_ready;
    if (stalled && stall_cycles == 0) begin
      stall_start = at;
      stall_idle  = outstanding.size() == 0;
    end
    if (stalled) begin
      stall_cycles++;
    end else if (stall_cycles != 0) begin
      report_stall();
    end
  endfunction

  function automatic void report_stall();
    string state = "has only hits in flight";
    if (stall_idle) begin
      state = "is idle";
    end
    fail($sformatf(
         "fetch_ready low for %0d cycles from cycle %0d while the cache %s in RUN",
         stall_cycles,
         stall_start,
         state
         ));
    stall_cycles = 0;
  endfunction

  function automatic void check_fill_contents(input cycle_t at);
    mln_fill_check_t keep[$];
    foreach (fill_checks[i]) begin
      mln_fill_check_t                  item = fill_checks[i];
      addr_t                            base = line_addr(item.line);
      logic            [CACHE_WAYS-1:0] ways;
      bit                               good_way = 1'b0;
      bit                               settled;
      if (at < item.due_cycle) begin
        keep.push_back(item);
        continue;
      end
      settled = lines.exists(item.line) && lines[item.line].state == LINE_VALID &&
          tag_corrupt[set_of_line(item.line)] == '0;
      if (!settled) begin
        continue;
      end
      ways = ways_holding(item.line);
      if (ways == '0) begin
        fail($sformatf("line %h was filled but no way holds its tag with good parity", base));
        continue;
      end
      if (item.way >= 0 && !ways[item.way]) begin
        fail($sformatf(
             "error refetch of line %h went to ways %b, not to way %0d", base, ways, item.way));
      end
      for (int w = 0; w < CACHE_WAYS; w++) begin
        bit match = ways[w];
        for (int half = 0; half < 2 && match; half++) begin
          logic [ROW_BITS-1:0] row_bits;
          addr_t row_addr = base + addr_t'(half * 32);
          row_bits = data_row_read(w, int'(row_of(row_addr)));
          for (int k = 0; k < ROW_WORDS; k++) begin
            addr_t word_addr = row_addr + addr_t'(k * 8);
            logic [ECC_CODE_W-1:0] code = row_bits[k*ECC_CODE_W+:ECC_CODE_W];
            if (corrupt.exists(word_of(word_addr))) begin
              continue;
            end
            if (code !== {code_check(mem(word_addr)), mem(word_addr)}) begin
              match = 1'b0;
            end
          end
        end
        good_way |= match;
      end
      if (!good_way) begin
        fail($sformatf("line %h: no way holding its tag has the memory words and check bits", base
             ));
      end
    end
    fill_checks = keep;
  endfunction

  function automatic void check_timeouts(input cycle_t at);
    if (outstanding.size() != 0 && at > outstanding[0].accept_cycle + FETCH_TIMEOUT) begin
      $fatal(1, "FAIL %s: fetch %h accepted in cycle %0d not answered after %0d cycles", test_name,
             outstanding[0].addr, outstanding[0].accept_cycle, FETCH_TIMEOUT);
    end
  endfunction

  function automatic void observe_reset(input cycle_t at);
    if (stall_cycles != 0) begin
      report_stall();
    end

    // The bucket is refilled by the block reset, so the take of an error beat
    // just before it may be cut without effect.
    if (rst_q) begin
      foreach (fill_token_cycle[i]) begin
        if (fill_token_cycle[i] + TOKEN_CUT_WINDOW >= at) begin
          tokens_expected--;
          token_slack++;
        end
      end
    end
    fill_token_cycle.delete();
    reset_model();
    for (int s = 0; s < FILL_SLOTS; s++) begin
      burst[s].active = 1'b0;
      req_pending[s]  = 1'b0;
      req_wait[s]     = 0;
    end
    if (core_icache_req.valid && icache_core_ready) begin
      fail("fetch accepted during reset");
    end
  endfunction

  // A granted fill owes beats at this cycle unless its last beat is in it
  function automatic bit fill_owed(input cycle_t at);
    for (int s = 0; s < FILL_SLOTS; s++) begin
      bit last_now = axi_icache_rd_rsp.valid && axi_icache_rd_rsp.kind == AXI_KIND_W'(s)
                  && axi_icache_rd_rsp.last;
      if (burst[s].active && burst[s].grant_cycle < at && !last_now) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ==========================================================================
  // Driving of the next cycle
  // ==========================================================================

  function automatic mln_rd_rsp_t make_beat(input int slot);
    mln_rd_rsp_t beat_out;
    int          beat = burst[slot].beat;
    addr_t       base = line_addr(line_of(burst[slot].addr));
    addr_t       offset = addr_t'(32'((int'(burst[slot].addr[5:0]) + beat * 16) % 64));
    addr_t       addr = base + offset;
    beat_out.valid = 1'b1;
    beat_out.kind  = AXI_KIND_W'(slot);
    beat_out.data  = {mem(addr + 8), mem(addr)};
    beat_out.resp  = AXI_RESP_OKAY;
    beat_out.last  = beat == FILL_BEATS - 1;
    if (beat == burst[slot].error_beat) begin
      beat_out.resp = burst[slot].error_resp;
      beat_out.data = ~beat_out.data;
    end
    return beat_out;
  endfunction

  task automatic drive_next(input cycle_t next);
    int               ready_slots[$];
    mln_rd_rsp_t      beat_out;
    mln_script_step_t step;

    // Scripted step
    step = '{slot: -1, scrub: '0, fetch: 1'b0, fetch_addr: '0};
    if (script.size() != 0) begin
      step = script.pop_front();
      if (step.scrub.valid) begin
        scrub_todo.push_back(step.scrub);
      end
      if (step.fetch) begin
        fetch_todo.push_back(step.fetch_addr);
      end
    end

    // Fetch request
    if (fetch_accepted && fetch_todo.size() != 0) begin
      void'(fetch_todo.pop_front());
    end
    if (core_icache_req.valid && !fetch_accepted && fetch_todo.size() != 0
        && fetch_todo[0] == core_icache_req.addr) begin
      core_icache_req <= core_icache_req;
    end else if (fetch_todo.size() != 0 && $urandom_range(99) < fetch_rate) begin
      core_icache_req <= '{valid: 1'b1, addr: fetch_todo[0]};
    end else begin
      core_icache_req <= '0;
    end

    // Grants
    for (int s = 0; s < FILL_SLOTS; s++) begin
      bit pending_now = icache_arb_rd_req[s].valid && !arb_icache_grant[s];
      grant_allow[s] <= !grant_hold && !burst[s].active
                     && (pending_now ? req_wait[s] >= req_delay[s] : req_delay[s] == 0);
    end
    grant_prefer <= 1'($urandom_range(1));

    // R channel
    for (int s = 0; s < FILL_SLOTS; s++) begin
      if (burst[s].active && burst[s].next_cycle <= next) begin
        ready_slots.push_back(s);
      end
    end
    if (!rst_n) begin
      axi_icache_rd_rsp <= '0;
    end else if (manual_beats) begin
      if (step.slot >= 0 && burst[step.slot].active) begin
        axi_icache_rd_rsp <= make_beat(step.slot);
      end else begin
        axi_icache_rd_rsp <= '0;
      end
    end else if (ready_slots.size() != 0) begin
      int slot = ready_slots[$urandom_range(ready_slots.size()-1)];
      beat_out = make_beat(slot);
      axi_icache_rd_rsp <= beat_out;
      burst[slot].next_cycle = next + 1 + cycle_t'(burst[slot].gap[burst[slot].beat]);
    end else if (foreign_beats && $urandom_range(9) == 0) begin
      beat_out.valid = 1'b1;
      beat_out.kind  = AXI_KIND_W'(RD_KIND_DEV);
      beat_out.data  = {$urandom, $urandom, $urandom, $urandom};
      beat_out.resp  = 2'($urandom_range(3));
      beat_out.last  = 1'b1;
      axi_icache_rd_rsp <= beat_out;
    end else begin
      axi_icache_rd_rsp <= '0;
    end

    // Scrub request, held until acknowledged
    if (scrub_icache_req.valid && !icache_scrub_ack && rst_n) begin
      scrub_icache_req <= scrub_icache_req;
    end else if (scrub_todo.size() != 0) begin
      scrub_icache_req <= scrub_todo[0];
    end else begin
      scrub_icache_req <= '0;
    end
  endtask

  // Grant in the first cycle of a request when the drawn delay is zero
  assign arb_icache_grant[0] = icache_arb_rd_req[0].valid && grant_allow[0] && ctrl_icache_run
                            && (!grant_prefer || !(icache_arb_rd_req[1].valid && grant_allow[1]));
  assign arb_icache_grant[1] = icache_arb_rd_req[1].valid && grant_allow[1] && ctrl_icache_run
                            && (grant_prefer || !(icache_arb_rd_req[0].valid && grant_allow[0]));

  // ==========================================================================
  // Ready independence
  // ==========================================================================

  // The fetch valid is inverted for one time unit in the second half of every
  // cycle and restored before the clock edge, so the cache state is untouched.
  always @(negedge clk) begin
    logic ready_before;
    #1;
    ready_before = icache_core_ready;
    core_icache_req.valid = !core_icache_req.valid;
    #1;
    if (rst_n && icache_core_ready !== ready_before) begin
      fail("fetch_ready follows the fetch valid of the same cycle");
    end
    core_icache_req.valid = !core_icache_req.valid;
  end

  // ==========================================================================
  // Port trace
  // ==========================================================================

  bit trace_on;

  function automatic void trace_cycle(input cycle_t at);
    $write("T %0d rst %0b run %0b blk %0b fl %0b clr %0b busy %0b", at, rst_n, ctrl_icache_run,
           ctrl_icache_block, ctrl_icache_flush, ctrl_icache_clear, icache_ctrl_busy);
    $write(" | req %0b:%h rdy %0b", core_icache_req.valid, core_icache_req.addr, icache_core_ready);
    if (icache_core_rsp.valid) begin
      $write(" | rsp e%0b %h", icache_core_rsp.error, icache_core_rsp.data);
    end
    for (int s = 0; s < FILL_SLOTS; s++) begin
      string cls = class_name(icache_arb_rd_req[s].cls);
      if (icache_arb_rd_req[s].valid) begin
        $write(" | ar%0d %s %h g%0b", s, cls, icache_arb_rd_req[s].addr, arb_icache_grant[s]);
      end
    end
    if (axi_icache_rd_rsp.valid) begin
      $write(" | r%0d %0d l%0b", axi_icache_rd_rsp.kind, axi_icache_rd_rsp.resp,
             axi_icache_rd_rsp.last);
    end
    if (icache_arb_token_take != '0) begin
      $write(" | token %b", icache_arb_token_take);
    end
    if (icache_fcu_fetch_event.valid) begin
      $write(" | ev %s syn %h way %0d set %0d %h", icache_fcu_fetch_event.kind.name(),
             icache_fcu_fetch_event.syndrome, icache_fcu_fetch_event.way,
             icache_fcu_fetch_event.set, icache_fcu_fetch_event.addr);
    end
    if (icache_fcu_fill_event.valid) begin
      $write(" | fill ev %s %h", icache_fcu_fill_event.kind.name(), icache_fcu_fill_event.addr);
    end
    if (scrub_icache_req.valid) begin
      $write(" | scrub f%0b row %0d ack %0b", scrub_icache_req.forced, scrub_icache_req.row,
             icache_scrub_ack);
    end
    if (icache_fcu_scrub_event.valid) begin
      $write(" | scrub ev %s set %0d way %0d %h", icache_fcu_scrub_event.kind.name(),
             icache_fcu_scrub_event.set, icache_fcu_scrub_event.way, icache_fcu_scrub_event.addr);
    end
    $write("\n");
  endfunction

  // ==========================================================================
  // Cycle process
  // ==========================================================================

  always @(posedge clk) begin
    cycle_t at;
    bit     owed;
    at = cycle;
    if (trace_on) begin
      trace_cycle(at);
    end
    if (!rst_n) begin
      observe_reset(at);
      fetch_accepted = 1'b0;
    end else begin
      owed = fill_owed(at);
      observe_fetch_event(at);
      observe_fill_event(at);
      observe_scrub_event(at);
      observe_responses(at);
      tokens_seen += cycle_t'(icache_arb_token_take[0]) + cycle_t'(icache_arb_token_take[1]);
      observe_requests(at);
      observe_beat(at);
      observe_scrub_ack(at);
      observe_accept(at);
      observe_control(at);
      check_busy(at, owed);
      check_ready(at);
      check_fill_contents(at);
      check_scrub_findings(at);
      check_timeouts(at);
      if (flushed.size() != 0 && at > flush_cycle + 1) begin
        flushed.delete();
      end
    end
    run_q   = ctrl_icache_run;
    flush_q = ctrl_icache_flush;
    clear_q = ctrl_icache_clear;
    rst_q   = rst_n;
    cycle++;
    drive_next(cycle);
  end

  // ==========================================================================
  // Address regions
  // ==========================================================================

  localparam int unsigned HOT_TAGS = 3;
  localparam int unsigned HOT_SETS = 64;
  localparam int unsigned THRASH_TAGS = 8;
  localparam int unsigned THRASH_FIRST = 72;
  localparam int unsigned THRASH_SETS = 48;

  addr_t hot_base[HOT_TAGS];
  addr_t thrash_base[THRASH_TAGS];
  addr_t hammer_todo[$];
  cycle_t cycle_limit;

  function automatic addr_t hot_addr(input int tag, input int set, input int word);
    return hot_base[tag] + addr_t'(set * LINE_BYTES + word * 8);
  endfunction

  function automatic addr_t thrash_addr(input int tag, input int set, input int word);
    return thrash_base[tag] + addr_t'(set * LINE_BYTES + word * 8);
  endfunction

  function automatic void pick_regions();
    addr_t used[$];
    while (used.size() < HOT_TAGS + THRASH_TAGS) begin
      addr_t base = {27'($urandom), 13'b0};
      bit    fresh = !in_device(base) && !in_device(base + 8191);
      foreach (used[i]) begin
        fresh &= used[i] != base;
      end
      if (fresh) begin
        used.push_back(base);
      end
    end
    foreach (hot_base[i]) begin
      hot_base[i] = used[i];
    end
    foreach (thrash_base[i]) begin
      thrash_base[i] = used[HOT_TAGS+i];
    end
  endfunction

  function automatic addr_t pick_target(input int hot_percent);
    int word = $urandom_range(WORDS_PER_LINE - 1);
    if ($urandom_range(99) < hot_percent) begin
      int tag = $urandom_range(HOT_TAGS - 1);
      int set = $urandom_range(HOT_SETS - 1);
      return hot_addr(tag, set, word);
    end else begin
      int tag = $urandom_range(THRASH_TAGS - 1);
      int set = THRASH_FIRST + $urandom_range(THRASH_SETS - 1);
      return thrash_addr(tag, set, word);
    end
  endfunction

  function automatic bit in_regions(input addr_t addr);
    foreach (hot_base[i]) begin
      if (addr >= hot_base[i] && addr < hot_base[i] + HOT_SETS * LINE_BYTES) begin
        return 1'b1;
      end
    end
    foreach (thrash_base[i]) begin
      addr_t first = thrash_base[i] + addr_t'(THRASH_FIRST) * LINE_BYTES;
      addr_t last = first + addr_t'(THRASH_SETS) * LINE_BYTES;
      if (addr >= first && addr < last) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ==========================================================================
  // Helpers
  // ==========================================================================

  task automatic tick(input int count = 1);
    repeat (count) @(negedge clk);
  endtask

  task automatic fetch(input addr_t addr);
    fetch_todo.push_back(addr);
  endtask

  task automatic wait_idle(input int limit = 20000);
    int waited = 0;
    int quiet = 0;
    while (quiet < 5) begin
      @(negedge clk);
      quiet = model_idle() ? quiet + 1 : 0;
      waited++;
      if (waited > limit) begin
        $fatal(1, "FAIL %s: cache not idle after %0d cycles (%0d fetches outstanding)", test_name,
               limit, outstanding.size());
      end
    end
  endtask

  task automatic wait_filled(input line_t line, input cycle_t after, input int limit = 2000);
    int waited = 0;
    while (1) begin
      if (lines.exists(line)) begin
        if (lines[line].done_cycle > after) begin
          return;
        end
      end
      @(negedge clk);
      waited++;
      if (waited > limit) begin
        $fatal(1, "FAIL %s: line %h not filled after %0d cycles", test_name, line_addr(line),
               limit);
      end
    end
  endtask

  task automatic wait_burst(input addr_t addr, input int beats);
    int waited = 0;
    while (1) begin
      for (int s = 0; s < FILL_SLOTS; s++) begin
        bit same_line = line_of(burst[s].addr) == line_of(addr);
        if (burst[s].active && same_line && burst[s].beat >= beats) begin
          return;
        end
      end
      @(negedge clk);
      waited++;
      if (waited > 2000) begin
        $fatal(1, "FAIL %s: no fill of %h reached beat %0d", test_name, addr, beats);
      end
    end
  endtask

  task automatic wait_request();
    int waited = 0;
    while (!req_pending[0] && !req_pending[1]) begin
      @(negedge clk);
      waited++;
      if (waited > 2000) begin
        $fatal(1, "FAIL %s: no fill request", test_name);
      end
    end
  endtask

  function automatic int slot_of(input addr_t addr);
    for (int s = 0; s < FILL_SLOTS; s++) begin
      if (burst[s].active && line_of(burst[s].addr) == line_of(addr)) begin
        return s;
      end
    end
    return -1;
  endfunction

  task automatic wait_script();
    int waited = 0;
    while (script.size() != 0) begin
      @(negedge clk);
      waited++;
      if (waited > 2000) begin
        $fatal(1, "FAIL %s: script of %0d steps not consumed", test_name, script.size());
      end
    end
    tick(2);
  endtask

  function automatic void script_beat(input int slot);
    script.push_back('{slot: slot, scrub: '0, fetch: 1'b0, fetch_addr: '0});
  endfunction

  function automatic void script_rest(input int slot);
    repeat (FILL_BEATS - burst[slot].beat) begin
      script_beat(slot);
    end
  endfunction

  // Grants in the first cycle of a request, every fetch presented at once
  function automatic void quick_grants();
    grant_delay_max = 0;
    fetch_rate      = 100;
    foreach (req_delay[s]) begin
      req_delay[s] = 0;
    end
  endfunction

  // A line filled and settled, so the model knows it resident
  task automatic warm(input addr_t addr);
    fetch(addr);
    wait_idle();
    tick(4);
  endtask

  task automatic expect_count(input string what, input longint unsigned seen,
                              input longint unsigned expected);
    if (seen != expected) begin
      fail($sformatf("%s: %0d seen, %0d expected", what, seen, expected));
    end
  endtask

  // Scrubber events of a kind logged from entry first on, one at the address
  task automatic expect_scrub_addr(input int first, input mln_event_e kind, input addr_t expected);
    int found = 0;
    for (int i = first; i < scrub_event_log.size(); i++) begin
      found += int'(scrub_event_log[i].kind == kind && scrub_event_log[i].addr == expected);
    end
    if (found != 1) begin
      fail($sformatf("%0d %s events carry address %h, expected one", found, kind.name(), expected));
    end
  endtask

  task automatic set_plan(input addr_t addr, input int latency, input int gap1,
                          input int error_beat, input logic [1:0] error_resp);
    mln_fill_plan_t plan;
    plan.latency              = latency;
    plan.gap                  = '{0, gap1, 0, 0};
    plan.error_beat           = error_beat;
    plan.error_resp           = error_resp;
    fill_plans[line_of(addr)] = plan;
  endtask

  task automatic block_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic start();
    cfg                = '0;
    cfg.device_base    = DEVICE_BASE_RESET;
    cfg.device_mask    = DEVICE_MASK_RESET;
    cfg.bucket_depth   = BUCKET_DEPTH_RESET;
    cfg.refill_period  = REFILL_PERIOD_RESET;
    cfg.retry_window   = RETRY_WINDOW_RESET;
    cfg.scrub_interval = SCRUB_INTERVAL_RESET;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      cfg.weight[p] = WEIGHT_RESET;
    end
    pick_regions();
    ctrl_icache_run = 1'b1;
    #1 rst_n = 1'b0;
    tick(4);
    rst_n = 1'b1;
    tick(2);
  endtask

  // Pair fence, drain, clear and restart as the pair controller runs them
  task automatic fence(input bit mismatch, input bit keep_fetch);
    int waited = 0;
    if (mismatch) begin
      @(negedge clk);
      ctrl_icache_block = 1'b1;
    end
    @(negedge clk);
    ctrl_icache_run   = 1'b0;
    ctrl_icache_flush = 1'b1;
    if (!keep_fetch) begin
      fetch_todo.delete();
    end
    @(negedge clk);
    ctrl_icache_flush = 1'b0;

    // Drain
    while (icache_ctrl_busy || !fills_idle()) begin
      @(negedge clk);
      waited++;
      if (waited > 2000) begin
        $fatal(1, "FAIL %s: fill drain did not end after the fence", test_name);
      end
    end
    @(negedge clk);
    ctrl_icache_clear = 1'b1;
    @(negedge clk);
    ctrl_icache_clear = 1'b0;
    repeat (PAIR_RESET_CYCLES) @(negedge clk);
    ctrl_icache_block = 1'b0;
    ctrl_icache_run   = 1'b1;
  endtask

  // ==========================================================================
  // Fetch streams
  // ==========================================================================

  task automatic run_stream(input int count, input int hot_percent, input int hammer_percent,
                            input int device_percent = 0);
    addr_t pc = pick_target(hot_percent);
    int    run_left = $urandom_range(24, 1);
    for (int i = 0; i < count; i++) begin
      while (fetch_todo.size() >= 4) begin
        @(negedge clk);
      end
      fetch_todo.push_back(pc);

      // Next address: hammer burst, sequential word or branch
      if (hammer_todo.size() != 0) begin
        pc = hammer_todo.pop_front();
      end else if (run_left > 0 && in_regions(pc + 8)) begin
        pc += 8;
        run_left--;
      end else if ($urandom_range(99) < device_percent) begin
        // Last words below the device region, then a fetch inside it
        addr_t below = cfg.device_base - LINE_BYTES;
        for (int word = $urandom_range(7, 4); word < WORDS_PER_LINE; word++) begin
          hammer_todo.push_back(below + addr_t'(word * 8));
        end
        hammer_todo.push_back(cfg.device_base + addr_t'($urandom_range(511) * 8));
        pc = hammer_todo.pop_front();
      end else if ($urandom_range(99) < hammer_percent) begin
        int set = THRASH_FIRST + $urandom_range(THRASH_SETS - 1);
        int count_tags = $urandom_range(THRASH_TAGS, 5);
        int rounds = $urandom_range(3, 1);
        repeat (rounds) begin
          for (int t = 0; t < count_tags; t++) begin
            hammer_todo.push_back(thrash_addr(t, set, $urandom_range(WORDS_PER_LINE - 1)));
          end
        end
        pc = hammer_todo.pop_front();
      end else begin
        pc       = pick_target(hot_percent);
        run_left = $urandom_range(24, 1);
      end
    end
  endtask

  // ==========================================================================
  // Fault injection
  // ==========================================================================

  task automatic flip_data(input addr_t addr, input int count, output bit done,
                           input bit data_only = 1'b0);
    line_t                   line = line_of(addr);
    int                      row = int'(row_of(addr));
    int                      word = int'(addr[4:3]);
    int                      first;
    int                      second;
    logic  [ CACHE_WAYS-1:0] ways;
    logic  [ECC_CHECK_W-1:0] syndrome;

    done = 1'b0;
    if (corrupt.exists(word_of(addr))) begin
      return;
    end
    ways = ways_holding(line);
    if (ways == '0) begin
      return;
    end
    first  = $urandom_range(ECC_CODE_W - 1);
    second = (first + $urandom_range(ECC_CODE_W - 1, 1)) % ECC_CODE_W;
    if (data_only) begin
      first  = $urandom_range(ECC_DATA_W - 1);
      second = (first + $urandom_range(ECC_DATA_W - 1, 1)) % ECC_DATA_W;
    end
    syndrome = code_column(first);
    if (count == 2) begin
      syndrome ^= code_column(second);
    end
    for (int w = 0; w < CACHE_WAYS; w++) begin
      if (ways[w]) begin
        data_bit_flip(w, row, word * ECC_CODE_W + first);
        if (count == 2) begin
          data_bit_flip(w, row, word * ECC_CODE_W + second);
        end
      end
    end
    corrupt[word_of(addr)] = '{flips: count, syndrome: syndrome, ways: ways, flip_cycle: cycle};
    note_late_flip(addr, 1'b0);
    if (trace_on) begin
      $display("F %0d data %h ways %b flips %0d", cycle, addr, ways, count);
    end
    stat_flips++;
    done = 1'b1;
  endtask

  task automatic flip_tag(input addr_t addr, output bit done);
    line_t                  line = line_of(addr);
    int                     set = set_of_line(line);
    logic  [CACHE_WAYS-1:0] ways = ways_holding(line);
    done = 1'b0;
    if ($countones(ways) != 1) begin
      return;
    end
    for (int w = 0; w < CACHE_WAYS; w++) begin
      if (ways[w]) begin
        tag_bit_flip(w, set, $urandom_range(TAG_ENTRY_W - 1));
        tag_corrupt[set][w] = 1'b1;
      end
    end
    tag_flip_cycle[set] = cycle;
    note_late_flip(addr, 1'b1);
    if (trace_on) begin
      $display("F %0d tag set %0d ways %b line %h", cycle, set, ways, line_addr(line));
    end
    stat_flips++;
    done = 1'b1;
  endtask

  bit allow_filling;

  // Row writes of a fill can trail its last beat by a few cycles
  function automatic bit settled(input line_t line);
    return lines[line].done_cycle + SETTLE_CYCLES <= cycle;
  endfunction

  // One fault in a resident hot line: 0 single data, 1 double data, 2 tag, 3 tags of two lines
  task automatic flip_random(input int kind);
    bit done;
    bit usable;
    for (int attempt = 0; attempt < 64; attempt++) begin
      int    set   = $urandom_range(HOT_SETS - 1);
      int    tag   = $urandom_range(HOT_TAGS - 1);
      addr_t addr  = hot_addr(tag, set, $urandom_range(WORDS_PER_LINE - 1));
      addr_t other = hot_addr((tag + 1) % HOT_TAGS, set, 0);
      usable = must_resident(line_of(addr), cycle) && (allow_filling || !set_filling(set)) &&
          tag_corrupt[set] == '0;
      usable &= !line_corrupt(line_of(addr)) && !line_outstanding(line_of(addr));
      if (kind == 3) begin
        usable &= must_resident(line_of(other), cycle) && !line_outstanding(line_of(other));
      end
      if (usable) begin
        usable = settled(line_of(addr)) && (kind != 3 || settled(line_of(other)));
      end
      if (!usable) begin
        continue;
      end
      if (kind >= 2) begin
        flip_tag(addr, done);
        if (done && kind == 3) begin
          flip_tag(other, done);
        end
      end else begin
        flip_data(addr, kind + 1, done);
      end
      if (done) begin
        return;
      end
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic test_stream();
    run_stream(6000, 40, 10, 2);
  endtask

  task automatic test_fill_errors();
    fill_error_percent = 8;
    run_stream(5000, 40, 10);
  endtask

  task automatic test_flips();
    fork
      run_stream(8000, 60, 8);
    join_none
    while (stat_accepted < 7000) begin
      tick($urandom_range(60, 15));
      flip_random($urandom_range(3));
    end
    wait fork;
    if (stat_events[EVT_DATA_SINGLE] == 0 || stat_events[EVT_DATA_DOUBLE] == 0
        || stat_events[EVT_TAG_PARITY] == 0) begin
      fail($sformatf(
           "flips produced too few events: single %0d double %0d tag %0d",
           stat_events[EVT_DATA_SINGLE],
           stat_events[EVT_DATA_DOUBLE],
           stat_events[EVT_TAG_PARITY]
           ));
    end
  endtask

  task automatic test_pressure();
    fetch_rate         = 100;
    grant_delay_max    = 0;
    latency_min        = 1;
    latency_max        = 3;
    latency_l2_percent = 0;
    gap_max            = 0;
    foreach (req_delay[s]) begin
      req_delay[s] = 0;
    end
    fork
      run_stream(8000, 50, 15);
    join_none
    while (stat_accepted < 7000) begin
      tick($urandom_range(40, 10));
      flip_random($urandom_range(3));
    end
    wait fork;
  endtask

  task automatic test_mixed();
    fill_error_percent = 4;
    fork
      run_stream(8000, 60, 10, 2);
    join_none
    while (stat_accepted < 7000) begin
      int choice = $urandom_range(99);
      tick($urandom_range(50, 10));
      if (choice < 3) begin
        fence(1'($urandom_range(1)), 1'b1);
      end else if (choice < 5) begin
        block_reset($urandom_range(4, 1));
      end else begin
        flip_random($urandom_range(3));
      end
    end
    wait fork;
  endtask

  task automatic test_tag_other_way();
    addr_t           first = hot_addr(0, 20, 3);
    addr_t           second = hot_addr(1, 20, 6);
    longint unsigned tags = stat_events[EVT_TAG_PARITY];
    longint unsigned refetches;
    bit              done;

    fetch(first);
    fetch(second);
    wait_idle();
    fetch(first);
    fetch(second);
    wait_idle();
    flip_tag(first, done);
    if (!done) begin
      fail("could not locate the way of the first line");
    end
    refetches = stat_fills[RD_CLASS_REFETCH];
    fetch(second);
    wait_idle();
    expect_count("tag parity events", stat_events[EVT_TAG_PARITY] - tags, 1);
    expect_count("error refetches after the tag error", stat_fills[RD_CLASS_REFETCH] - refetches,
                 1);

    // The first line was invalidated with its set
    fetch(first);
    wait_idle();
    fetch(first);
    fetch(second);
    wait_idle();
  endtask

  task automatic test_filling_error();
    addr_t           line_x;
    addr_t           line_y;
    longint unsigned fill_errors;
    bit              done;

    // Bit flip in the first row of a line whose second row is still to come
    line_x = hot_addr(0, 30, 1);
    line_y = hot_addr(1, 30, 0);
    set_plan(line_x, 6, 24, -1, AXI_RESP_OKAY);
    fetch(line_x);
    wait_burst(line_x, 2);
    tick(5);
    flip_data(hot_addr(0, 30, 2), 1, done);
    if (!done) begin
      fail("tag of the filling line is not written with its first row");
    end
    fetch(hot_addr(0, 30, 2));
    fetch(line_y);
    wait_idle();
    fetch(hot_addr(0, 30, 2));
    wait_idle();

    // SLVERR on the second row while fetches for the line and its set wait
    fill_errors = stat_fill_errors;
    line_x = hot_addr(0, 34, 0);
    line_y = hot_addr(2, 34, 5);
    set_plan(line_x, 5, 15, 2, AXI_RESP_SLVERR);
    fetch(line_x);
    tick(9);
    fetch(hot_addr(0, 34, 4));
    fetch(line_y);
    wait_idle();
    expect_count("failed fills", stat_fill_errors - fill_errors, 1);

    // DECERR on the beat with the critical word
    line_x = hot_addr(0, 38, 1);
    set_plan(line_x, 7, 0, 0, AXI_RESP_DECERR);
    fetch(line_x);
    fetch(hot_addr(1, 38, 1));
    wait_idle();
    fetch(line_x);
    wait_idle();

    // DECERR after the critical word was forwarded
    line_x = hot_addr(0, 42, 0);
    set_plan(line_x, 3, 4, 1, AXI_RESP_DECERR);
    fetch(line_x);
    fetch(hot_addr(1, 42, 1));
    wait_idle();
  endtask

  task automatic test_refetch_slverr();
    addr_t           addr = hot_addr(2, 40, 3);
    longint unsigned tokens = tokens_seen;
    longint unsigned errors_before = stat_error_rsp;
    bit              done;

    fetch(addr);
    wait_idle();
    tokens = tokens_seen;
    fetch(addr);
    wait_idle();
    set_plan(addr, 8, 0, 0, AXI_RESP_SLVERR);
    flip_data(addr, 1, done);
    if (!done) begin
      fail("could not locate the way of the line");
    end
    fetch(addr);
    wait_idle();
    expect_count("data error events", stat_events[EVT_DATA_SINGLE], 1);
    expect_count("fill error events", stat_events[EVT_FILL_ERROR], 1);
    expect_count("error responses", stat_error_rsp - errors_before, 1);
    expect_count("tokens for a refetch that failed", tokens_seen - tokens, 2);
    fetch(addr);
    wait_idle();
  endtask

  task automatic test_refetch_bad_again();
    addr_t           addr = hot_addr(1, 41, 5);
    line_t           line = line_of(addr);
    longint unsigned tokens;
    cycle_t          flip_cycle;
    bit              done;

    fetch(addr);
    wait_idle();
    tokens = tokens_seen;
    flip_cycle = cycle;
    flip_data(addr, 1, done);
    if (!done) begin
      fail("could not locate the way of the line");
    end
    fetch(addr);
    wait_filled(line, flip_cycle);

    // Right after the refetch: the row it just wrote goes bad again
    flip_data(addr, 1, done);
    if (!done) begin
      fail("could not locate the way of the refetched line");
    end
    wait_idle();
    fetch(addr);
    wait_idle();
    fetch(addr);
    wait_idle();
    expect_count("data error events", stat_events[EVT_DATA_SINGLE], 2);
    expect_count("error refetches", stat_fills[RD_CLASS_REFETCH], 2);
    expect_count("tokens", tokens_seen - tokens, 2);
  endtask

  task automatic test_fill_vs_fetch();
    for (int set = 10; set < 18; set++) begin
      fetch(hot_addr(0, set, 0));
    end
    wait_idle();
    fetch_rate = 100;
    for (int variant = 0; variant < 6; variant++) begin
      addr_t miss = hot_addr(variant % HOT_TAGS, 40 + 2 * variant, variant % WORDS_PER_LINE);
      set_plan(miss, 4, 3 + variant, -1, AXI_RESP_OKAY);
      set_plan(miss + LINE_BYTES, 2 + variant, variant, -1, AXI_RESP_OKAY);
      fetch(miss);
      for (int i = 0; i < 48; i++) begin
        fetch(hot_addr(0, 10 + (i % 8), (i / 8) % WORDS_PER_LINE));
      end
      wait_idle();
      fetch(miss ^ addr_t'(32));
      fetch(miss + LINE_BYTES);
      wait_idle();
    end
  endtask

  task automatic test_device();
    addr_t           below = DEVICE_BASE_RESET - LINE_BYTES;
    longint unsigned prefetch = stat_fills[RD_CLASS_PREFETCH];
    longint unsigned tokens = tokens_seen;

    fetch(DEVICE_BASE_RESET + 40'h1008);
    wait_idle();
    expect_count("device fetch events", stat_events[EVT_DEVICE_FETCH], 1);
    expect_count("fill requests for a device fetch",
                 stat_fills[RD_CLASS_DEMAND] + stat_fills[RD_CLASS_REFETCH], 0);

    // Miss on the last line below the region: no prefetch into it
    fetch(below + 16);
    wait_idle();
    expect_count("prefetches into the device region", stat_fills[RD_CLASS_PREFETCH] - prefetch, 0);
    for (int word = 3; word < 8; word++) begin
      fetch(below + addr_t'(word * 8));
    end
    fetch(DEVICE_BASE_RESET);
    wait_idle();
    expect_count("device fetch events", stat_events[EVT_DEVICE_FETCH], 2);

    // A miss with a normal next line does prefetch
    prefetch = stat_fills[RD_CLASS_PREFETCH];
    fetch(hot_addr(0, 50, 2));
    wait_idle();
    expect_count("prefetches after a miss", stat_fills[RD_CLASS_PREFETCH] - prefetch, 1);
    expect_count("tokens", tokens_seen - tokens, 0);

    // Region moved; the old region is ordinary memory now
    cfg.device_base = 40'h12_3400_0000;
    cfg.device_mask = 40'hFF_FF00_0000;
    block_reset(3);
    tick(2);
    prefetch = stat_fills[RD_CLASS_PREFETCH];
    fetch(DEVICE_BASE_RESET + 40'h40);
    fetch(40'h12_33FF_FFC0 + 40'h8);
    wait_idle();
    fetch(40'h12_3400_0100);
    fetch(40'h12_3480_0000);
    wait_idle();
    expect_count("device fetch events", stat_events[EVT_DEVICE_FETCH], 4);
    expect_count("prefetches", stat_fills[RD_CLASS_PREFETCH] - prefetch, 1);
  endtask

  task automatic test_fence();
    addr_t  addr = hot_addr(0, 5, 2);
    cycle_t start_cycle;

    // Fill waiting for its grant
    grant_hold = 1'b1;
    fetch(addr);
    wait_request();
    tick(3);
    fence(1'b1, 1'b0);
    grant_hold = 1'b0;
    fetch(addr);
    wait_idle();

    // Granted fill still waiting for beats
    addr = hot_addr(1, 6, 7);
    set_plan(addr, 30, 0, -1, AXI_RESP_OKAY);
    fetch(addr);
    wait_burst(addr, 0);
    tick(5);
    fence(1'b1, 1'b0);
    fetch(addr);
    wait_idle();

    // One granted demand fill and one prefetch waiting for its grant
    addr = hot_addr(2, 7, 0);
    set_plan(addr, 25, 0, -1, AXI_RESP_OKAY);
    fetch(addr);
    wait_burst(addr, 0);
    grant_hold  = 1'b1;
    start_cycle = cycle;
    while (!(req_pending[0] || req_pending[1]) && cycle < start_cycle + 10) begin
      tick();
    end
    fence(1'b0, 1'b0);
    grant_hold = 1'b0;
    fetch(addr);
    fetch(addr + LINE_BYTES);
    wait_idle();

    // Fences in a running stream, with the fetch still presented
    fork
      run_stream(3000, 50, 10);
    join_none
    repeat (6) begin
      tick($urandom_range(400, 100));
      fence(1'($urandom_range(1)), 1'b1);
    end
    wait fork;
  endtask

  task automatic test_reset();
    longint unsigned accepted;
    fork
      run_stream(4000, 50, 10);
    join_none
    repeat (8) begin
      tick($urandom_range(400, 60));
      block_reset($urandom_range(6, 1));
    end
    wait fork;
    wait_idle();

    // A fetch presented across the reset is accepted in the first cycle after it
    fetch_rate = 100;
    @(negedge clk);
    rst_n = 1'b0;
    fetch(hot_addr(0, 3, 3));
    tick(3);
    accepted = stat_accepted;
    rst_n    = 1'b1;
    @(negedge clk);
    expect_count("fetches accepted in the first cycle after reset", stat_accepted - accepted, 1);
  endtask

  task automatic test_latency();
    addr_t addr = hot_addr(0, 60, 2);
    int    miss_latency;
    int    corrected_latency;
    int    check_latency;
    bit    done;

    grant_delay_max    = 0;
    latency_min        = L2_LATENCY;
    latency_max        = L2_LATENCY;
    latency_l2_percent = 0;
    gap_max            = 0;
    fetch_rate         = 100;
    foreach (req_delay[s]) begin
      req_delay[s] = 0;
    end

    fetch(addr);
    wait_idle();
    miss_latency = last_latency;
    for (int i = 0; i < 16; i++) begin
      fetch(hot_addr(0, 60, i % WORDS_PER_LINE));
    end
    wait_idle();

    // Single-bit error in a data bit and in a check bit
    tick(10);
    flip_data(addr, 1, done);
    fetch(addr);
    wait_idle();
    corrected_latency = last_latency;
    tick(10);
    begin
      int way = 0;
      int row = int'(row_of(addr));
      logic [CACHE_WAYS-1:0] ways = ways_holding(line_of(addr));
      for (int w = CACHE_WAYS - 1; w >= 0; w--) begin
        if (ways[w]) begin
          way = w;
        end
      end
      data_bit_flip(way, row, int'(addr[4:3]) * ECC_CODE_W + ECC_DATA_W + 3);
      corrupt[word_of(addr)] = '{flips: 1, syndrome: code_column(ECC_DATA_W + 3), ways: ways,
                                 flip_cycle: cycle};
    end
    fetch(addr);
    wait_idle();
    check_latency = last_latency;

    $display("icache latency: hit %0d..%0d cycles over %0d strict hits", strict_latency_min,
             strict_latency_max, stat_hits);
    $display("icache latency: cold miss %0d cycles (grant at once, %0d-cycle memory)",
             miss_latency, L2_LATENCY);
    $display("icache latency: single-bit data error to corrected word %0d cycles",
             corrected_latency);
    $display("icache latency: single-bit check error to corrected word %0d cycles", check_latency);
    if (strict_latency_max != int'(HIT_LATENCY) || strict_latency_min != int'(HIT_LATENCY)) begin
      fail("hit latency differs from three cycles");
    end
    if (corrected_latency > int'(CORRECTED_TARGET) || check_latency > int'(CORRECTED_TARGET)) begin
      fail($sformatf("corrected word after more than %0d cycles", CORRECTED_TARGET));
    end
  endtask

  task automatic test_scrub();
    addr_t data_addr = hot_addr(0, 12, 6);
    addr_t tag_addr = hot_addr(1, 13, 1);
    int    first_event;
    bit    done;
    for (int set = 8; set < 16; set++) begin
      fetch(hot_addr(0, set, 0));
      fetch(hot_addr(1, set, 0));
    end
    wait_idle();

    // Clean sweep of the warmed rows, forced and unforced
    for (int row = 16; row < 32; row++) begin
      scrub_todo.push_back('{valid: 1'b1, forced: 1'(row % 2), row: ROW_IDX_W'(row)});
    end
    wait_idle();

    // Errors found by the scrubber invalidate without a refetch or token
    first_event = scrub_event_log.size();
    flip_data(data_addr, 1, done);
    flip_tag(tag_addr, done);
    scrub_todo.push_back('{valid: 1'b1, forced: 1'b1, row: row_of(data_addr)});
    scrub_todo.push_back('{valid: 1'b1, forced: 1'b0, row: row_of(tag_addr)});
    wait_idle();
    expect_count("scrub data events", stat_events[EVT_SCRUB_DATA], 1);
    expect_count("scrub tag events", stat_events[EVT_SCRUB_TAG], 1);
    expect_scrub_addr(first_event, EVT_SCRUB_DATA, {data_addr[ADDR_W-1:5], 5'b0});
    expect_scrub_addr(first_event, EVT_SCRUB_TAG, addr_t'(row_of(tag_addr)) << 5);
    fetch(data_addr);
    fetch(tag_addr);
    wait_idle();
    expect_count("error refetches", stat_fills[RD_CLASS_REFETCH], 0);
    expect_count("tokens", tokens_seen, 0);

    // Forced scrub read and a fetch of the same bad word in one cycle
    fetch(data_addr);
    wait_idle();
    fetch(data_addr);
    wait_idle();
    flip_data(data_addr, 1, done);
    fetch_rate = 100;
    @(negedge clk);
    fetch(data_addr);
    scrub_todo.push_back('{valid: 1'b1, forced: 1'b1, row: row_of(data_addr)});
    wait_idle();
    if (stat_events[EVT_SCRUB_DATA] + stat_events[EVT_DATA_SINGLE] < 2) begin
      fail("the bad word read by the scrubber and a fetch in one cycle raised no event");
    end
    fetch(data_addr);
    wait_idle();
  endtask

  task automatic test_flips_filling();
    allow_filling = 1'b1;
    fork
      run_stream(8000, 60, 8);
    join_none
    while (stat_accepted < 7000) begin
      tick($urandom_range(30, 5));
      flip_random($urandom_range(3));
    end
    wait fork;
    if (stat_events[EVT_TAG_PARITY] == 0 || stat_events[EVT_DATA_SINGLE] == 0) begin
      fail($sformatf(
           "flips produced too few events: single %0d tag %0d",
           stat_events[EVT_DATA_SINGLE],
           stat_events[EVT_TAG_PARITY]
           ));
    end
  endtask

  // Half of the scrubber reads go to a row that holds an injected fault
  function automatic logic [ROW_IDX_W-1:0] pick_scrub_row();
    int rows[$];
    foreach (corrupt[word]) begin
      rows.push_back(int'(row_of(addr_t'(word << 3))));
    end
    foreach (tag_corrupt[set]) begin
      if (tag_corrupt[set] != '0) begin
        rows.push_back(2 * set + $urandom_range(1));
      end
    end
    if (rows.size() != 0 && $urandom_range(1) != 0) begin
      return ROW_IDX_W'(rows[$urandom_range(rows.size()-1)]);
    end
    return ROW_IDX_W'($urandom_range(CACHE_ROWS - 1));
  endfunction

  task automatic test_scrub_stream();
    fork
      run_stream(8000, 60, 10);
    join_none
    while (stat_accepted < 7000) begin
      int choice = $urandom_range(99);
      tick($urandom_range(12, 2));
      if (choice < 20) begin
        flip_random($urandom_range(3));
      end else if (scrub_todo.size() < 2) begin
        scrub_todo.push_back('{valid: 1'b1, forced: 1'($urandom_range(1)), row: pick_scrub_row()
                             });
      end
    end
    wait fork;
    if (stat_events[EVT_SCRUB_DATA] == 0 || stat_events[EVT_SCRUB_TAG] == 0) begin
      fail($sformatf(
           "scrubber reads produced too few events: tag %0d data %0d",
           stat_events[EVT_SCRUB_TAG],
           stat_events[EVT_SCRUB_DATA]
           ));
    end
  endtask

  // ==========================================================================
  // Directed cases
  // ==========================================================================

  // Demand fill and next-line prefetch into empty sets, with first rows
  // interleaved and two forced scrubber reads placed across the row writes.
  task automatic test_forced_scrub();
    int variant = 0;
    int same_way = 0;
    quick_grants();
    for (int first = 0; first < 6; first++) begin
      for (int spacing = 1; spacing <= 3; spacing++) begin
        addr_t                  demand = hot_addr(0, 2 * variant, 0);
        addr_t                  ahead = demand + LINE_BYTES;
        int                     order                                [$];
        int                     demand_slot;
        int                     ahead_slot;
        logic  [CACHE_WAYS-1:0] demand_ways;

        manual_beats = 1'b1;
        fetch(demand);
        wait_burst(demand, 0);
        wait_burst(ahead, 0);
        demand_slot = slot_of(demand);
        ahead_slot = slot_of(ahead);
        order = '{
            demand_slot,
            ahead_slot,
            demand_slot,
            ahead_slot,
            -1,
            -1,
            -1,
            -1,
            demand_slot,
            demand_slot,
            ahead_slot,
            ahead_slot
        };
        foreach (order[i]) begin
          mln_script_step_t step = '{slot: order[i], scrub: '0, fetch: 1'b0, fetch_addr: '0};
          if (i == first || i == first + spacing) begin
            step.scrub = '{valid: 1'b1, forced: 1'b1, row: ROW_IDX_W'(200 + i % 2)};
          end
          script.push_back(step);
        end
        wait_script();
        manual_beats = 1'b0;
        wait_idle();

        demand_ways = ways_holding(line_of(demand));
        if (demand_ways != '0 && demand_ways == ways_holding(line_of(ahead))) begin
          same_way++;
        end
        fetch(demand + 8);
        fetch(ahead + 16);
        wait_idle();
        variant++;
      end
    end
    $display("%s: %0d of %0d variants filled both lines into one way", test_name, same_way,
             variant);
    if (same_way == 0) begin
      fail("no variant put both fills into one way, so no row write had to wait");
    end
    expect_count("forced scrubber reads taken late", stat_forced_late, 0);
    expect_count("scrubber reads", stat_scrub_reads, 2 * variant);
  endtask

  // A forced scrubber read of a set with a bad tag in one way, in the cycle
  // of one of the beats of a fill to another way of that set or in the cycle
  // after the last one. The fill ends after the read, so the scrubber skips
  // its way and the new line stays valid.
  task automatic test_scrub_tag_fill_end();
    quick_grants();
    for (int late = -3; late < 2; late++) begin
      addr_t           old_addr = hot_addr(1, 40 + 2 * (late + 3), 0);
      addr_t           new_addr = hot_addr(2, 40 + 2 * (late + 3), 0);
      longint unsigned scrub_tags;
      longint unsigned fills;
      int              slot;
      bit              done;

      warm(old_addr);
      manual_beats = 1'b1;
      fetch(new_addr);
      wait_burst(new_addr, 0);
      slot = slot_of(new_addr);
      flip_tag(old_addr, done);
      if (!done) begin
        fail("could not locate the way of the resident line");
      end
      scrub_tags = stat_events[EVT_SCRUB_TAG];
      for (int i = 0; i < FILL_BEATS + 1; i++) begin
        mln_script_step_t step = '{slot: -1, scrub: '0, fetch: 1'b0, fetch_addr: '0};
        if (i < FILL_BEATS) begin
          step.slot = slot;
        end
        if (i == FILL_BEATS - 1 + late) begin
          step.scrub = '{valid: 1'b1, forced: 1'b1, row: row_of(old_addr)};
        end
        script.push_back(step);
      end
      wait_script();
      manual_beats = 1'b0;
      wait_idle();
      tick(int'(SCRUB_WINDOW));
      expect_count($sformatf("scrubber tag events (late %0d)", late),
                   stat_events[EVT_SCRUB_TAG] - scrub_tags, 1);

      fills = stat_fills[RD_CLASS_DEMAND] + stat_fills[RD_CLASS_REFETCH];
      fetch(new_addr + 8);
      wait_idle();
      expect_count($sformatf("fills of the line that ended after the read (late %0d)", late),
                   stat_fills[RD_CLASS_DEMAND] + stat_fills[RD_CLASS_REFETCH] - fills, 0);
    end
  endtask

  // A fault found by the scrubber and a fetch of the same word close to it.
  // Exactly one of them reports it, and only a report by the fetch refetches.
  task automatic test_scrub_then_fetch(input bit data_fault);
    int variant = 0;
    quick_grants();
    for (int forced = 1; forced >= 0; forced--) begin
      for (int offset = -3; offset <= 3; offset++) begin
        addr_t           addr = hot_addr(1, 10 + variant, 3);
        longint unsigned fetch_reports;
        longint unsigned scrub_reports;
        longint unsigned tokens;
        longint unsigned refetches;
        longint unsigned reported;
        cycle_t          accept_cycle;
        bit              done;

        warm(addr);
        if (data_fault) begin
          flip_data(addr, 1, done);
        end else begin
          flip_tag(addr, done);
        end
        if (!done) begin
          fail($sformatf("could not locate the way of %h", addr));
        end
        fetch_reports = stat_events[EVT_TAG_PARITY] + stat_events[EVT_DATA_SINGLE];
        scrub_reports = stat_events[EVT_SCRUB_TAG] + stat_events[EVT_SCRUB_DATA];
        tokens        = tokens_seen;
        refetches     = stat_fills[RD_CLASS_REFETCH];

        // Scrubber request in step 3, fetch presented in step 3 + offset
        for (int i = 0; i < 7; i++) begin
          mln_script_step_t step = '{slot: -1, scrub: '0, fetch: 1'b0, fetch_addr: '0};
          if (i == 3) begin
            step.scrub = '{valid: 1'b1, forced: 1'(forced), row: row_of(addr)};
          end
          if (i == 3 + offset) begin
            step.fetch      = 1'b1;
            step.fetch_addr = addr;
          end
          script.push_back(step);
        end
        wait_script();
        wait_idle();
        tick(int'(SCRUB_WINDOW));
        accept_cycle  = last_accept_cycle;
        fetch_reports = stat_events[EVT_TAG_PARITY] + stat_events[EVT_DATA_SINGLE] - fetch_reports;
        scrub_reports = stat_events[EVT_SCRUB_TAG] + stat_events[EVT_SCRUB_DATA] - scrub_reports;
        tokens        = tokens_seen - tokens;
        refetches     = stat_fills[RD_CLASS_REFETCH] - refetches;
        $display(
            "%s: forced %0d offset %0d: fetch accepted %0d, scrubber read %0d, %0d fetch and %0d scrubber events, %0d tokens, %0d refetches",
            test_name, forced, offset, accept_cycle, last_scrub_ack_cycle, fetch_reports,
            scrub_reports, tokens, refetches);
        reported = fetch_reports + scrub_reports;
        expect_count($sformatf("reports of one fault (forced %0d offset %0d)", forced, offset),
                     reported, 1);
        expect_count($sformatf("tokens (forced %0d offset %0d)", forced, offset), tokens,
                     fetch_reports);
        expect_count($sformatf("refetches (forced %0d offset %0d)", forced, offset), refetches,
                     fetch_reports);
        if (accept_cycle > last_scrub_ack_cycle && fetch_reports != 0) begin
          fail($sformatf(
               "fetch accepted in cycle %0d, after the scrubber read in cycle %0d, reported the fault again",
               accept_cycle,
               last_scrub_ack_cycle
               ));
        end
        fetch(addr);
        wait_idle();
        variant++;
      end
    end
  endtask

  // Bad words in two ways of one row, one scrubber read
  task automatic test_scrub_two_ways();
    for (int forced = 1; forced >= 0; forced--) begin
      addr_t           first = hot_addr(0, 50 + forced, 1);
      addr_t           second = hot_addr(1, 50 + forced, 2);
      longint unsigned events = stat_events[EVT_SCRUB_DATA];
      longint unsigned tokens = tokens_seen;
      int              first_event = scrub_event_log.size();
      bit              done;
      bit              done_second;

      warm(first);
      warm(second);
      flip_data(first, 1, done);
      flip_data(second, 2, done_second);
      if (!done || !done_second) begin
        fail("could not locate the ways of the two lines");
      end
      scrub_todo.push_back('{valid: 1'b1, forced: 1'(forced), row: row_of(first)});
      wait_idle();
      tick(int'(SCRUB_WINDOW));
      expect_count($sformatf("EVT_SCRUB_DATA for two bad ways (forced %0d)", forced),
                   stat_events[EVT_SCRUB_DATA] - events, 2);
      expect_scrub_addr(first_event, EVT_SCRUB_DATA, {first[ADDR_W-1:5], 5'b0});
      expect_scrub_addr(first_event, EVT_SCRUB_DATA, {second[ADDR_W-1:5], 5'b0});

      // Both lines were invalidated, so both miss
      fetch(first);
      fetch(second);
      wait_idle();
      expect_count("tokens", tokens_seen - tokens, 0);
    end
  endtask

  // The oldest fetch waits for its fill while the next one is presented
  task automatic test_ready_wait();
    addr_t           addr = hot_addr(2, 20, 0);
    longint unsigned accepted;
    int              low_cycles = 0;
    int              slot;

    quick_grants();
    manual_beats = 1'b1;
    accepted = stat_accepted;
    fetch(addr);
    wait_burst(addr, 0);
    while (stat_accepted == accepted) begin
      tick();
    end
    tick(2);
    for (int word = 1; word < 4; word++) begin
      fetch(addr + addr_t'(word * 8));
    end

    // No beat for twenty cycles
    repeat (20) begin
      @(posedge clk);
      low_cycles += int'(core_icache_req.valid && !icache_core_ready);
      @(negedge clk);
    end
    slot = slot_of(addr);
    script_rest(slot);
    if (slot_of(addr + LINE_BYTES) >= 0) begin
      script_rest(slot_of(addr + LINE_BYTES));
    end
    wait_script();
    manual_beats = 1'b0;
    wait_idle();
    $display("%s: fetch_ready low for %0d of 20 cycles while the miss waited", test_name,
             low_cycles);
    expect_count("fetches answered", stat_answered, 4);

    // The line is valid, so the stream runs at one fetch per cycle
    for (int word = 0; word < 8; word++) begin
      fetch(addr + addr_t'(word * 8));
    end
    wait_idle();
    expect_count("hits in three cycles after the fill", stat_strict, 8);
  endtask

  // Data error refetch into the way that the other slot is filling in another
  // set. The four ways of one set are filled, so some line sits in that way.
  task automatic test_same_way();
    int orders[4][6] = '{
        '{0, 1, 0, 1, 1, 1},
        '{1, 0, 1, 0, 1, 1},
        '{1, 1, 0, 0, 1, 1},
        '{0, 1, 1, 0, 1, 1}
    };
    quick_grants();
    foreach (orders[variant]) begin
      int                               bad_set = 8 + 2 * variant;
      addr_t                            other = thrash_addr(4, 40 + 3 * variant, 0);
      addr_t                            bad = '0;
      logic            [CACHE_WAYS-1:0] other_ways;
      longint unsigned                  tokens;
      longint unsigned                  refetches;
      int                               slots                                       [2];
      bit                               done;

      for (int tag = 0; tag < CACHE_WAYS; tag++) begin
        warm(thrash_addr(tag, bad_set, 3));
      end
      warm(other + LINE_BYTES);

      // First row of the other line, so its tag is written
      manual_beats = 1'b1;
      fetch(other);
      wait_burst(other, 0);
      slots[0] = slot_of(other);
      script_beat(slots[0]);
      script_beat(slots[0]);
      wait_script();
      other_ways = ways_holding(line_of(other));
      for (int tag = 0; tag < CACHE_WAYS; tag++) begin
        if (ways_holding(line_of(thrash_addr(tag, bad_set, 0))) == other_ways) begin
          bad = thrash_addr(tag, bad_set, 3);
        end
      end
      if ($countones(other_ways) != 1 || bad == '0) begin
        fail($sformatf("no line of set %0d sits in way %b of the filling line", bad_set, other_ways
             ));
        script_rest(slots[0]);
        wait_script();
        manual_beats = 1'b0;
        wait_idle();
        continue;
      end

      tokens    = tokens_seen;
      refetches = stat_fills[RD_CLASS_REFETCH];
      flip_data(bad, 1, done);
      fetch(bad);
      wait_burst(bad, 0);
      slots[1] = slot_of(bad);
      for (int i = 0; i < 6; i++) begin
        script_beat(slots[orders[variant][i]]);
      end
      wait_script();
      manual_beats = 1'b0;
      wait_idle();
      expect_count("tokens for one data error refetch", tokens_seen - tokens, 1);
      expect_count("error refetches", stat_fills[RD_CLASS_REFETCH] - refetches, 1);
      fetch(bad);
      fetch(other);
      wait_idle();
    end
  endtask

  // Tag parity error in a set whose other line is still filling, found by a
  // younger fetch of that filling line
  task automatic test_parity_inflight();
    int first_beats[3] = '{1, 2, 3};
    quick_grants();
    foreach (first_beats[variant]) begin
      int              set = 100 + 2 * variant;
      addr_t           resident = thrash_addr(0, set, 0);
      addr_t           filling = thrash_addr(1, set, 0);
      addr_t           younger = filling + addr_t'(variant == 1 ? 40 : 8);
      longint unsigned tags;
      longint unsigned tokens;
      longint unsigned refetches;
      longint unsigned hits;
      int              slot;
      bit              done;

      warm(resident);
      tags         = stat_events[EVT_TAG_PARITY];
      tokens       = tokens_seen;
      refetches    = stat_fills[RD_CLASS_REFETCH];

      manual_beats = 1'b1;
      fetch(filling);
      wait_burst(filling, 0);
      slot = slot_of(filling);
      flip_tag(resident, done);
      if (!done) begin
        fail($sformatf("could not locate the way of %h", resident));
      end
      repeat (first_beats[variant]) begin
        script_beat(slot);
      end
      wait_script();
      fetch(younger);
      tick(12);
      script_rest(slot);
      if (slot_of(filling + LINE_BYTES) >= 0) begin
        script_rest(slot_of(filling + LINE_BYTES));
      end
      wait_script();
      manual_beats = 1'b0;
      wait_idle();
      expect_count("tag parity events", stat_events[EVT_TAG_PARITY] - tags, 1);
      expect_count("tokens after a tag error on a filling line", tokens_seen - tokens, 0);
      expect_count("error refetches after a tag error on a filling line",
                   stat_fills[RD_CLASS_REFETCH] - refetches, 0);

      // The fill brings a fresh copy, and the other line of the set misses
      hits = stat_strict;
      tick(4);
      fetch(filling + 16);
      wait_idle();
      expect_count("hits on the filled line", stat_strict - hits, 1);
      fetch(resident);
      wait_idle();
    end
  endtask

  // Device-region fetch whose set holds a bad tag
  task automatic test_device_parity();
    for (int variant = 0; variant < 2; variant++) begin
      int              set = 60 + variant;
      addr_t           resident = hot_addr(0, set, 0);
      addr_t           device = DEVICE_BASE_RESET + addr_t'(set * LINE_BYTES + variant * 24);
      longint unsigned tags = stat_events[EVT_TAG_PARITY];
      longint unsigned devices = stat_events[EVT_DEVICE_FETCH];
      longint unsigned error_rsp = stat_error_rsp;
      longint unsigned tokens = tokens_seen;
      longint unsigned reads = stat_fills[RD_CLASS_REFETCH] + stat_fills[RD_CLASS_DEMAND];
      bit              done;

      warm(resident);
      reads = stat_fills[RD_CLASS_REFETCH] + stat_fills[RD_CLASS_DEMAND];
      flip_tag(resident, done);
      if (!done) begin
        fail($sformatf("could not locate the way of %h", resident));
      end
      fetch(device);
      wait_idle();
      tick(int'(FILL_EVENT_WINDOW));
      expect_count("tag parity events", stat_events[EVT_TAG_PARITY] - tags, 1);
      expect_count("device fetch events", stat_events[EVT_DEVICE_FETCH] - devices, 1);
      expect_count("error responses", stat_error_rsp - error_rsp, 1);
      expect_count("tokens", tokens_seen - tokens, 0);
      expect_count("fill reads", stat_fills[RD_CLASS_REFETCH] + stat_fills[RD_CLASS_DEMAND] - reads,
                   0);
      fetch(resident);
      wait_idle();
    end
  endtask

  // Bad tags in the set of the line after a miss, found by the next-line probe
  task automatic test_probe_parity();
    int miss_words[3] = '{0, 6, 3};
    quick_grants();
    foreach (miss_words[variant]) begin
      int                               set = 20 + 4 * variant;
      addr_t                            miss = hot_addr(0, set, miss_words[variant]);
      addr_t                            probed = hot_addr(0, set + 1, 0);
      addr_t                            resident                                     [2];
      int                               residents = variant == 0 ? 1 : 2;
      int                               flipped = variant == 2 ? 2 : 1;
      logic            [CACHE_WAYS-1:0] bad_ways = '0;
      longint unsigned                  tags;
      longint unsigned                  tokens;
      longint unsigned                  demands;
      longint unsigned                  refetches;
      longint unsigned                  prefetches;
      int                               first_event;
      int                               found = 0;
      bit                               done;

      resident = '{hot_addr(1, set + 1, 2), hot_addr(2, set + 1, 5)};
      for (int r = 0; r < residents; r++) begin
        warm(resident[r]);
      end
      for (int r = 0; r < flipped; r++) begin
        bad_ways |= ways_holding(line_of(resident[r]));
        flip_tag(resident[r], done);
        if (!done) begin
          fail($sformatf("could not locate the way of %h", resident[r]));
        end
      end

      // Miss whose probe reads the bad tags
      tags        = stat_events[EVT_TAG_PARITY];
      tokens      = tokens_seen;
      demands     = stat_fills[RD_CLASS_DEMAND];
      refetches   = stat_fills[RD_CLASS_REFETCH];
      prefetches  = stat_fills[RD_CLASS_PREFETCH];
      first_event = fetch_event_log.size();
      fetch(miss);
      wait_idle();
      tick(int'(FILL_EVENT_WINDOW));
      expect_count("tag parity events", stat_events[EVT_TAG_PARITY] - tags, 1);
      for (int i = first_event; i < fetch_event_log.size(); i++) begin
        mln_event_t event_in;
        bit         fields_ok;
        event_in = fetch_event_log[i];
        fields_ok = event_in.addr == probed && event_in.set == SET_W'(set + 1)
                 && event_in.syndrome == {4'b0, bad_ways} && event_in.way == '0;
        found += int'(event_in.kind == EVT_TAG_PARITY && fields_ok);
      end
      if (found != 1) begin
        fail($sformatf(
             "%0d EVT_TAG_PARITY events with address %h, set %0d and ways %b, expected one",
             found,
             probed,
             set + 1,
             bad_ways
             ));
      end
      expect_count("prefetches after the probe found bad tags",
                   stat_fills[RD_CLASS_PREFETCH] - prefetches, 0);
      expect_count("demand fills for the miss", stat_fills[RD_CLASS_DEMAND] - demands, 1);

      // Every line of the probed set misses
      for (int r = 0; r < residents; r++) begin
        demands = stat_fills[RD_CLASS_DEMAND];
        fetch(resident[r]);
        wait_idle();
        expect_count($sformatf("demand fills for %h after the probe", resident[r]),
                     stat_fills[RD_CLASS_DEMAND] - demands, 1);
        if (last_latency <= int'(HIT_LATENCY)) begin
          fail($sformatf("%h hit after the probe invalidated its set", resident[r]));
        end
      end
      expect_count("error refetches", stat_fills[RD_CLASS_REFETCH] - refetches, 0);
      expect_count("tokens", tokens_seen - tokens, 0);
    end
  endtask

  // Single and double data errors in a line of each way of one set, then a
  // tag parity error in each way found by a fetch that hits another way.
  // The model checks the way and the parity flags of every event.
  task automatic test_error_ways();
    int                               set = 24;
    logic            [CACHE_WAYS-1:0] ways_used = '0;
    logic            [CACHE_WAYS-1:0] tag_ways = '0;
    longint unsigned                  singles = stat_events[EVT_DATA_SINGLE];
    longint unsigned                  doubles = stat_events[EVT_DATA_DOUBLE];
    longint unsigned                  tags = stat_events[EVT_TAG_PARITY];
    bit                               done;

    for (int tag = 0; tag < CACHE_WAYS; tag++) begin
      warm(thrash_addr(tag, set, 0));
    end
    for (int tag = 0; tag < CACHE_WAYS; tag++) begin
      ways_used |= ways_holding(line_of(thrash_addr(tag, set, 0)));
    end
    if (ways_used != '1) begin
      fail($sformatf("the four lines of set %0d sit in ways %b", set, ways_used));
    end

    for (int tag = 0; tag < CACHE_WAYS; tag++) begin
      for (int flips = 1; flips <= 2; flips++) begin
        addr_t addr = thrash_addr(tag, set, 2 * flips + 1);
        flip_data(addr, flips, done);
        if (!done) begin
          fail($sformatf("could not locate the way of %h", addr));
        end
        fetch(addr);
        wait_idle();
        tick(int'(FILL_EVENT_WINDOW));
      end
    end

    expect_count("single data error events", stat_events[EVT_DATA_SINGLE] - singles, CACHE_WAYS);
    expect_count("double data error events", stat_events[EVT_DATA_DOUBLE] - doubles, CACHE_WAYS);

    for (int way = 0; way < CACHE_WAYS; way++) begin
      addr_t bad = '0;
      addr_t other = '0;
      for (int tag = 0; tag < CACHE_WAYS; tag++) begin
        warm(thrash_addr(tag, set, 0));
      end
      for (int tag = 0; tag < CACHE_WAYS; tag++) begin
        if (ways_holding(line_of(thrash_addr(tag, set, 0))) == CACHE_WAYS'(1 << way)) begin
          bad   = thrash_addr(tag, set, 0);
          other = thrash_addr((tag + 1) % CACHE_WAYS, set, 0);
        end
      end
      if (bad == '0) begin
        fail($sformatf("no line of set %0d sits in way %0d alone", set, way));
        continue;
      end
      fetch(other);
      wait_idle();
      flip_tag(bad, done);
      if (!done) begin
        fail($sformatf("could not locate the way of %h", bad));
      end
      tag_ways[way] = done;
      fetch(other);
      wait_idle();
      tick(int'(FILL_EVENT_WINDOW));
    end
    expect_count("tag parity events", stat_events[EVT_TAG_PARITY] - tags, CACHE_WAYS);
    if (tag_ways != '1) begin
      fail($sformatf("tag parity errors placed in ways %b only", tag_ways));
    end
  endtask

  // Error refetch whose burst fails on each beat position in turn
  task automatic test_refetch_error_beats();
    for (int beat = 0; beat < FILL_BEATS; beat++) begin
      addr_t           addr = hot_addr(beat % HOT_TAGS, 44 + 2 * beat, 3);
      longint unsigned fill_errors = stat_fill_errors;
      longint unsigned refetches;
      bit              done;

      warm(addr);
      refetches = stat_fills[RD_CLASS_REFETCH];
      set_plan(addr, 8, 0, beat, AXI_RESP_SLVERR);
      flip_data(addr, 1, done);
      if (!done) begin
        fail($sformatf("could not locate the way of %h", addr));
      end
      fetch(addr);
      wait_idle();
      tick(int'(FILL_EVENT_WINDOW));
      expect_count("error refetches", stat_fills[RD_CLASS_REFETCH] - refetches, 1);
      expect_count("failed fills", stat_fill_errors - fill_errors, 1);
      fetch(addr);
      wait_idle();
    end
  endtask

  // ==========================================================================
  // Fetch right after an invalidate
  // ==========================================================================

  localparam int INVALIDATE_OFFSET_MAX = 6;

  typedef enum int {
    CAUSE_DATA_SINGLE,
    CAUSE_DATA_DOUBLE,
    CAUSE_TAG,
    CAUSE_SCRUB_DATA,
    CAUSE_SCRUB_TAG
  } mln_invalidate_cause_e;

  typedef enum int {
    FOLLOW_SAME_WORD,
    FOLLOW_OTHER_HALF,
    FOLLOW_OTHER_LINE,
    FOLLOW_SCRUB_READ,
    FOLLOW_FILLING_LINE
  } mln_invalidate_follow_e;

  localparam mln_invalidate_follow_e FILL_FOLLOWERS[2] = '{FOLLOW_SAME_WORD, FOLLOW_FILLING_LINE};

  function automatic longint unsigned fetch_error_events();
    return stat_events[EVT_DATA_SINGLE] + stat_events[EVT_DATA_DOUBLE] + stat_events[EVT_TAG_PARITY];
  endfunction

  // Line A of a set is invalidated by a fetch or scrubber read, and a fetch
  // or forced scrubber read of the same set follows offset steps later.
  task automatic invalidate_case(input mln_invalidate_cause_e cause,
                                 input mln_invalidate_follow_e follow, input int offset,
                                 input int set, input int fill_beat = -1);
    bit              by_scrub = cause inside {CAUSE_SCRUB_DATA, CAUSE_SCRUB_TAG};
    bit              tag_fault = cause inside {CAUSE_TAG, CAUSE_SCRUB_TAG};
    int              word = $urandom_range(WORDS_PER_LINE - 1);
    addr_t           line_a = hot_addr(0, set, word);
    addr_t           other_half = hot_addr(0, set, (word + 4) % WORDS_PER_LINE);
    addr_t           line_b = hot_addr(1, set, $urandom_range(WORDS_PER_LINE - 1));
    addr_t           line_c = hot_addr(2, set, 0);
    int              fill_slot = -1;
    addr_t           target;
    string           label;
    longint unsigned fetch_events;
    longint unsigned scrub_events;
    longint unsigned tokens;
    longint unsigned refetches;
    mln_scrub_req_t  scrub_read;
    bit              done;

    label = $sformatf("%s then %s at +%0d", cause.name(), follow.name(), offset);
    if (fill_beat >= 0) begin
      label = $sformatf("%s, prefetch beats from +%0d", label, fill_beat);
    end
    warm(line_a);
    warm(line_b);
    tick(int'(SETTLE_CYCLES));

    // Line C of the set prefetched behind a miss in the set before, its
    // beats held back for the script
    if (fill_beat >= 0) begin
      addr_t line_d = hot_addr(2, set - 1, 0);
      manual_beats = 1'b1;
      fetch(line_d);
      wait_burst(line_d, 0);
      wait_burst(line_c, 0);
      script_rest(slot_of(line_d));
      wait_script();
      fill_slot = slot_of(line_c);
    end

    // Fault in line A, data bits only so that a stale word shows in the answer
    case (cause)
      CAUSE_DATA_SINGLE, CAUSE_SCRUB_DATA: flip_data(line_a, 1, done, 1'b1);
      CAUSE_DATA_DOUBLE:                   flip_data(line_a, 2, done, 1'b1);
      default:                             flip_tag(line_a, done);
    endcase
    if (!done) begin
      fail($sformatf("%s: could not locate the way of %h", label, line_a));
      return;
    end

    guard_armed   = 1'b1;
    guard_by_set  = tag_fault;
    guard_line    = line_of(line_a);
    guard_trigger = line_a;
    guard_row     = by_scrub ? int'(row_of(line_a)) : -1;
    guard_exempt  = line_of(line_c);
    guard_from    = 0;
    guard_checked = 0;
    guard_refill.delete();
    fetch_events = fetch_error_events();
    scrub_events = stat_events[EVT_SCRUB_DATA] + stat_events[EVT_SCRUB_TAG];
    tokens       = tokens_seen;
    refetches    = stat_fills[RD_CLASS_REFETCH];

    // Invalidating read in step 0, the follower in step offset
    case (follow)
      FOLLOW_SAME_WORD:    target = line_a;
      FOLLOW_OTHER_HALF:   target = other_half;
      FOLLOW_FILLING_LINE: target = line_c;
      default:             target = line_b;
    endcase
    scrub_read = '{valid: 1'b1, forced: 1'b1, row: row_of(line_a)};
    for (int i = 0; i <= offset || fill_slot >= 0 && i < fill_beat + FILL_BEATS; i++) begin
      mln_script_step_t step = '{slot: -1, scrub: '0, fetch: 1'b0, fetch_addr: '0};
      if (fill_slot >= 0 && i >= fill_beat && i < fill_beat + FILL_BEATS) begin
        step.slot = fill_slot;
      end
      if (i == 0 && by_scrub) begin
        step.scrub = scrub_read;
      end else if (i == 0) begin
        step.fetch      = 1'b1;
        step.fetch_addr = line_a;
      end
      if (i == offset && follow == FOLLOW_SCRUB_READ) begin
        step.scrub = scrub_read;
      end else if (i == offset) begin
        step.fetch      = 1'b1;
        step.fetch_addr = target;
      end
      script.push_back(step);
    end
    wait_script();
    manual_beats = 1'b0;
    wait_idle();
    tick(int'(SCRUB_WINDOW));
    guard_armed = 1'b0;

    // A lost invalidate would show as a second report or a stale word
    fetch(line_a);
    fetch(line_b);
    if (fill_slot >= 0) begin
      fetch(line_c);
    end
    wait_idle();
    tick(int'(SCRUB_WINDOW));

    // One report, by the read that found the fault
    fetch_events = fetch_error_events() - fetch_events;
    scrub_events = stat_events[EVT_SCRUB_DATA] + stat_events[EVT_SCRUB_TAG] - scrub_events;
    expect_count($sformatf("%s: fetch error events", label), fetch_events, by_scrub ? 0 : 1);
    expect_count($sformatf("%s: scrubber events", label), scrub_events, by_scrub ? 1 : 0);
    expect_count($sformatf("%s: tokens", label), tokens_seen - tokens, by_scrub ? 0 : 1);
    expect_count($sformatf("%s: error refetches", label), stat_fills[RD_CLASS_REFETCH] - refetches,
                 by_scrub ? 0 : 1);
    if (guard_from == 0) begin
      fail($sformatf("%s: the invalidating read was never taken", label));
    end
    expect_count($sformatf("%s: followers checked", label), guard_checked,
                 follow inside {FOLLOW_SCRUB_READ, FOLLOW_FILLING_LINE} ? 0 : 1);
    if (guard_checked != 0) begin
      $display("%s: %s, follower accepted %0d cycles after the invalidating read", test_name,
               label, guard_accept - guard_from + 1);
    end
  endtask

  // Each kind of invalidate followed in each of the next cycles by a fetch
  // of the same word, of the line's other half, of another line of the set,
  // or by a forced scrubber read of the row
  task automatic test_invalidate_next();
    int set = 0;
    int cases = 0;
    quick_grants();
    for (int cause = CAUSE_DATA_SINGLE; cause <= CAUSE_SCRUB_TAG; cause++) begin
      for (int follow = FOLLOW_SAME_WORD; follow <= FOLLOW_SCRUB_READ; follow++) begin
        bit by_scrub = cause inside {CAUSE_SCRUB_DATA, CAUSE_SCRUB_TAG};
        bit tag_fault = cause inside {CAUSE_TAG, CAUSE_SCRUB_TAG};
        bit skip = follow == FOLLOW_OTHER_LINE && !tag_fault;
        skip |= follow == FOLLOW_SCRUB_READ && by_scrub;
        if (skip) begin
          continue;
        end
        for (int offset = by_scrub ? 0 : 1; offset <= INVALIDATE_OFFSET_MAX; offset++) begin
          invalidate_case(mln_invalidate_cause_e'(cause), mln_invalidate_follow_e'(follow), offset,
                          set);
          set = (set + 1) % CACHE_SETS;
          cases++;
        end
      end
    end

    // The same with a prefetch into the set landing around the invalidate,
    // on odd sets so that each miss before them is new
    set = 1;
    for (int cause = CAUSE_DATA_SINGLE; cause <= CAUSE_SCRUB_TAG; cause++) begin
      foreach (FILL_FOLLOWERS[k]) begin
        for (int fill_beat = 0; fill_beat <= 2; fill_beat += 2) begin
          for (int offset = 1; offset <= 3; offset++) begin
            invalidate_case(mln_invalidate_cause_e'(cause), FILL_FOLLOWERS[k], offset, set,
                            fill_beat);
            set = (set + 2) % CACHE_SETS;
            cases++;
          end
        end
      end
    end
    $display("%s: %0d cases", test_name, cases);
  endtask

  // ==========================================================================
  // Test selection and end of test
  // ==========================================================================

  task automatic finish_test();
    wait_idle();
    tick(int'(FILL_EVENT_WINDOW) + 4);
    if (stall_cycles != 0) begin
      report_stall();
    end
    if (tokens_seen < tokens_expected || tokens_seen > tokens_expected + token_slack) begin
      fail($sformatf(
           "%0d tokens taken, %0d expected (%0d more allowed after fences and resets)",
           tokens_seen,
           tokens_expected,
           token_slack
           ));
    end
    foreach (refetch_way[line]) begin
      if (refetch_way[line] != REFETCH_OPTIONAL) begin
        addr_t base = line_addr(line);
        fail($sformatf("error refetch of line %h decided and never requested", base));
      end
    end
    $display("%s: %0d fetches accepted, %0d answered, %0d error responses", test_name,
             stat_accepted, stat_answered, stat_error_rsp);
    $display("%s: %0d hits in three cycles, %0d of them checked as hits", test_name, stat_hits,
             stat_strict);
    $display("%s: %0d fetches read an injected error in a resident line", test_name,
             stat_expect_event);
    $display("%s: fills demand %0d refetch %0d prefetch %0d, %0d failed, %0d flips, %0d tokens",
             test_name, stat_fills[RD_CLASS_DEMAND], stat_fills[RD_CLASS_REFETCH],
             stat_fills[RD_CLASS_PREFETCH], stat_fill_errors, stat_flips, tokens_seen);
    $display("%s: scrubber reads %0d, faults found %0d, forced reads taken late %0d", test_name,
             stat_scrub_reads, stat_scrub_findings, stat_forced_late);
    $display("%s: tokens expected %0d, %0d more allowed after fences and resets", test_name,
             tokens_expected, token_slack);
    $display("%s: events tag %0d single %0d double %0d fill %0d device %0d scrub %0d/%0d",
             test_name, stat_events[EVT_TAG_PARITY], stat_events[EVT_DATA_SINGLE],
             stat_events[EVT_DATA_DOUBLE], stat_events[EVT_FILL_ERROR],
             stat_events[EVT_DEVICE_FETCH], stat_events[EVT_SCRUB_TAG],
             stat_events[EVT_SCRUB_DATA]);
    if (errors != 0) begin
      $fatal(1, "FAIL %s: %0d errors", test_name, errors);
    end
    $display("PASS");
    $finish;
  endtask

  always @(posedge clk) begin
    if (cycle > cycle_limit) begin
      $fatal(1, "FAIL %s: watchdog after %0d cycles", test_name, cycle_limit);
    end
  end

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "stream";
    end
    mem_key            = {$urandom, $urandom};
    cycle_limit        = 400000;
    fetch_rate         = 80;
    grant_delay_max    = 6;
    latency_min        = 1;
    latency_max        = 30;
    latency_l2_percent = 30;
    gap_max            = 2;
    fill_error_percent = 0;
    foreign_beats      = $test$plusargs("FOREIGN_BEATS");
    trace_on           = $test$plusargs("TRACE");
    strict_latency_min = 1000;
    strict_latency_max = 0;
    foreach (req_delay[s]) begin
      req_delay[s] = $urandom_range(grant_delay_max);
    end
    $display("%s: memory key %h", test_name, mem_key);

    start();
    case (test_name)
      "stream":                test_stream();
      "fill_errors":           test_fill_errors();
      "flips":                 test_flips();
      "pressure":              test_pressure();
      "mixed":                 test_mixed();
      "tag_other_way":         test_tag_other_way();
      "filling_error":         test_filling_error();
      "refetch_slverr":        test_refetch_slverr();
      "refetch_bad_again":     test_refetch_bad_again();
      "fill_vs_fetch":         test_fill_vs_fetch();
      "device":                test_device();
      "fence":                 test_fence();
      "reset":                 test_reset();
      "latency":               test_latency();
      "scrub":                 test_scrub();
      "flips_filling":         test_flips_filling();
      "scrub_stream":          test_scrub_stream();
      "forced_scrub":          test_forced_scrub();
      "scrub_then_fetch_tag":  test_scrub_then_fetch(1'b0);
      "scrub_then_fetch_data": test_scrub_then_fetch(1'b1);
      "scrub_two_ways":        test_scrub_two_ways();
      "ready_wait":            test_ready_wait();
      "same_way":              test_same_way();
      "parity_inflight":       test_parity_inflight();
      "device_parity":         test_device_parity();
      "probe_parity":          test_probe_parity();
      "error_ways":            test_error_ways();
      "refetch_error_beats":   test_refetch_error_beats();
      "invalidate_next":       test_invalidate_next();
      "scrub_tag_fill_end":    test_scrub_tag_fill_end();
      default:                 $fatal(1, "FAIL: unknown test %s", test_name);
    endcase
    finish_test();
  end

endmodule

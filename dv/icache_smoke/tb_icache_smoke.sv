// ============================================================================
// tb_icache_smoke.sv : bring-up test of the instruction cache
// ============================================================================

`timescale 1ns / 1ps

module tb_icache_smoke;

  import mln_pkg::*;
  import mln_ecc_ref_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  // verilog_format: off
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned HIT_LATENCY     = 3;
  localparam int unsigned L2_LATENCY      = 20;
  localparam int unsigned WAY_STRIDE      = 32'h2000;
  // verilog_format: on

  // ==========================================================================
  // Clock, reset and design
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n;
  int unsigned cycle;

  always #0.87 clk = ~clk;

  logic                            run;
  logic                            block;
  logic                            flush;
  logic                            clear;
  logic                            busy;
  mln_cfg_t                        cfg;
  mln_fetch_req_t                  req;
  logic                            ready;
  mln_fetch_rsp_t                  rsp;
  mln_rd_req_t    [FILL_SLOTS-1:0] rd_req;
  logic           [FILL_SLOTS-1:0] grant;
  mln_rd_rsp_t                     rd_rsp;
  logic           [           1:0] token_take;
  mln_scrub_req_t                  scrub_req;
  logic                            scrub_ack;
  mln_event_t                      fetch_event;
  mln_event_t                      fill_event;
  mln_event_t                      scrub_event;

  mln_icache #(
      .PAIR_ID(0)
  ) u_icache (
      .clk_i                   (clk),
      .rst_ni                  (rst_n),
      .ctrl_icache_run_i       (run),
      .ctrl_icache_block_i     (block),
      .ctrl_icache_flush_i     (flush),
      .ctrl_icache_clear_i     (clear),
      .icache_ctrl_busy_o      (busy),
      .cfg_i                   (cfg),
      .core_icache_req_i       (req),
      .icache_core_ready_o     (ready),
      .icache_core_rsp_o       (rsp),
      .icache_arb_rd_req_o     (rd_req),
      .arb_icache_grant_i      (grant),
      .arb_icache_proven_i     (1'b1),
      .reset_icache_ready_i    (rst_n),
      .axi_icache_rd_rsp_i     (rd_rsp),
      .icache_arb_token_take_o (token_take),
      .scrub_icache_req_i      (scrub_req),
      .icache_scrub_ack_o      (scrub_ack),
      .icache_fcu_fetch_event_o(fetch_event),
      .icache_fcu_fill_event_o (fill_event),
      .icache_fcu_scrub_event_o(scrub_event)
  );

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle == WATCHDOG_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", cycle);
  end

  // ==========================================================================
  // Reference memory
  // ==========================================================================

  function automatic logic [XLEN-1:0] memory_word(input logic [ADDR_W-1:0] addr);
    logic [ADDR_W-1:0] word;
    word = {addr[ADDR_W-1:3], 3'b000};
    return {word[31:0] ^ 32'hC0DE_F00D, word[39:8] + 32'h1357_9BDF};
  endfunction

  // ==========================================================================
  // Fill responder
  // ==========================================================================

  logic [FILL_SLOTS-1:0]             burst_active;
  logic [FILL_SLOTS-1:0][ADDR_W-1:0] burst_addr;
  int                                burst_beat      [FILL_SLOTS];
  int                                burst_ready     [FILL_SLOTS];
  int                                burst_error_beat[FILL_SLOTS];
  int                                grant_delay     [FILL_SLOTS];
  int                                reads_total;
  int                                reads_by_class  [         4];
  logic [    ADDR_W-1:0]             fail_line;
  int                                fail_beat;
  bit                                fast_memory;
  logic [FILL_SLOTS-1:0]             grant_allow;

  initial begin
    grant_allow  = '0;
    rd_rsp       = '0;
    burst_active = '0;
    reads_total  = 0;
    for (int c = 0; c < 4; c++) reads_by_class[c] = 0;
    for (int s = 0; s < FILL_SLOTS; s++) begin
      grant_delay[s]      = -1;
      burst_error_beat[s] = -1;
    end
    fail_line   = '1;
    fail_beat   = -1;
    fast_memory = 1'b0;
  end

  // An arbiter grants only a request that is valid in the same cycle
  for (genvar s = 0; s < FILL_SLOTS; s++) begin : g_grant
    assign grant[s] = grant_allow[s] && rd_req[s].valid;
  end

  // Grants after a random delay, beats after a random latency, slots interleaved
  always @(posedge clk) begin
    int pick;

    for (int s = 0; s < FILL_SLOTS; s++) begin
      if (rd_req[s].valid && grant[s]) begin
        if (in_device_region(rd_req[s].addr, cfg.device_base, cfg.device_mask)) begin
          fail($sformatf("fill read in the device region: %h", rd_req[s].addr));
        end
        if (rd_req[s].addr[4:0] != 0)
          fail($sformatf("fill address not 32-byte aligned: %h", rd_req[s].addr));
        burst_active[s] = 1'b1;
        burst_addr[s] = rd_req[s].addr;
        burst_beat[s] = 0;
        burst_ready[s] = cycle + (fast_memory ? L2_LATENCY : $urandom_range(2, 30));
        burst_error_beat[s] = (rd_req[s].addr[ADDR_W-1:6] == fail_line[ADDR_W-1:6]) ? fail_beat : -1;
        if (burst_error_beat[s] >= 0) fail_line = '1;
        reads_total++;
        reads_by_class[rd_req[s].cls]++;
      end
    end

    for (int s = 0; s < FILL_SLOTS; s++) begin
      grant_allow[s] <= 1'b0;
      if (rst_n && rd_req[s].valid && !grant[s] && !burst_active[s]) begin
        if (grant_delay[s] < 0) grant_delay[s] = fast_memory ? 0 : $urandom_range(0, 3);
        if (grant_delay[s] == 0) begin
          grant_allow[s] <= 1'b1;
          grant_delay[s] = -1;
        end else begin
          grant_delay[s]--;
        end
      end
    end

    rd_rsp <= '0;
    pick = -1;
    for (int s = 0; s < FILL_SLOTS; s++) begin
      if (burst_active[s] && cycle + 1 >= burst_ready[s]) begin
        if (pick < 0 || $urandom_range(0, 1) == 1) pick = s;
      end
    end
    if (pick >= 0) begin
      logic [ADDR_W-1:0] line;
      logic [       5:0] offset;
      logic [ADDR_W-1:0] beat_addr;
      line      = {burst_addr[pick][ADDR_W-1:6], 6'b0};
      offset    = burst_addr[pick][5:0] + 6'(16 * burst_beat[pick]);
      beat_addr = line | ADDR_W'(offset);
      rd_rsp.valid <= 1'b1;
      rd_rsp.kind <= AXI_KIND_W'(pick);
      rd_rsp.data <= {memory_word(beat_addr + 8), memory_word(beat_addr)};
      rd_rsp.resp <= (burst_beat[pick] == burst_error_beat[pick]) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      rd_rsp.last <= (burst_beat[pick] == FILL_BEATS - 1);
      burst_beat[pick]++;
      if (!fast_memory) burst_ready[pick] = cycle + $urandom_range(1, 2);
      if (burst_beat[pick] == FILL_BEATS) burst_active[pick] = 1'b0;
    end
  end

  // ==========================================================================
  // Scoreboard
  // ==========================================================================

  logic        [ADDR_W-1:0] expect_addr     [ $];
  logic                     expect_error    [ $];
  int unsigned              expect_cycle    [ $];
  int                       responses;
  int                       errors_seen;
  int unsigned              last_latency;
  int                       max_hit_latency;
  int                       events_by_kind  [16];
  int                       tokens;
  int                       flush_drop;
  int                       failures;

  function automatic void fail(input string message);
    failures++;
    $error("%s", message);
  endfunction

  initial begin
    responses       = 0;
    errors_seen     = 0;
    tokens          = 0;
    flush_drop      = 0;
    failures        = 0;
    max_hit_latency = 0;
    for (int k = 0; k < 16; k++) events_by_kind[k] = 0;
  end

  // Error flag expected for a fetch, from the device region and injected faults
  logic [ADDR_W-1:0] error_line;

  function automatic logic fetch_expects_error(input logic [ADDR_W-1:0] addr);
    if (in_device_region({addr[ADDR_W-1:6], 6'b0}, cfg.device_base, cfg.device_mask)) return 1'b1;
    return addr[ADDR_W-1:6] == error_line[ADDR_W-1:6];
  endfunction

  logic       fetch_accepted;
  int         stall_cycles;
  mln_event_t scrub_seen     [$];
  mln_event_t fetch_seen     [$];

  initial stall_cycles = 0;

  always @(posedge clk) begin
    if (rst_n && req.valid && !ready) stall_cycles++;
  end

  always @(posedge clk) begin
    fetch_accepted <= rst_n && req.valid && ready;
    if (rst_n && rsp.valid) begin
      if (expect_addr.size() == 0) begin
        fail("response without a fetch");
      end else begin
        logic [ADDR_W-1:0] addr;
        logic              error;
        addr         = expect_addr.pop_front();
        error        = expect_error.pop_front();
        last_latency = cycle - expect_cycle.pop_front();
        responses++;
        if (rsp.error) errors_seen++;
        if (rsp.error !== error) begin
          fail($sformatf("fetch %h: error flag %b, expected %b", addr, rsp.error, error));
        end else if (!error && rsp.data !== memory_word(addr)) begin
          fail($sformatf("fetch %h: data %h, expected %h", addr, rsp.data, memory_word(addr)));
        end
      end
    end
    if (rst_n && flush) begin
      flush_drop += expect_addr.size();
      expect_addr.delete();
      expect_error.delete();
      expect_cycle.delete();
    end
    if (rst_n && req.valid && ready) begin
      expect_addr.push_back(req.addr);
      expect_error.push_back(fetch_expects_error(req.addr));
      expect_cycle.push_back(cycle);
    end
    if (fetch_event.valid) events_by_kind[fetch_event.kind]++;
    if (fetch_event.valid) fetch_seen.push_back(fetch_event);
    if (fill_event.valid) events_by_kind[fill_event.kind]++;
    if (scrub_event.valid) events_by_kind[scrub_event.kind]++;
    if (scrub_event.valid) scrub_seen.push_back(scrub_event);
    tokens += int'(token_take[0]) + int'(token_take[1]);
  end

  // ==========================================================================
  // Scrub requests
  // ==========================================================================

  bit             scrub_background;
  mln_scrub_req_t scrub_manual;
  int             scrub_acks;
  logic           scrub_ack_seen;

  initial begin
    scrub_background = 1'b0;
    scrub_manual     = '0;
    scrub_acks       = 0;
    scrub_req        = '0;
  end

  always @(posedge clk) begin
    scrub_ack_seen <= scrub_req.valid && scrub_ack;
    if (scrub_req.valid && scrub_ack) scrub_acks++;
  end

  // Background: random rows, a third of them forced, each held until taken
  always @(negedge clk) begin
    if (!scrub_background) begin
      scrub_req <= scrub_manual;
    end else if (!scrub_req.valid || scrub_ack_seen) begin
      scrub_req.valid  <= $urandom_range(0, 3) == 0;
      scrub_req.forced <= $urandom_range(0, 2) == 0;
      scrub_req.row    <= ROW_IDX_W'($urandom);
    end
  end

  task automatic scrub_read(input logic [ROW_IDX_W-1:0] row, input bit forced);
    @(posedge clk);
    scrub_manual.valid  = 1'b1;
    scrub_manual.forced = forced;
    scrub_manual.row    = row;
    do @(posedge clk); while (!(scrub_req.valid && scrub_ack));
    scrub_manual.valid = 1'b0;
    repeat (5) @(posedge clk);
  endtask

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================

  int gap_percent;

  initial gap_percent = 0;

  task automatic fetch_run(input logic [ADDR_W-1:0] addrs[$]);
    int index;
    index = 0;
    while (index < addrs.size()) begin
      @(negedge clk);
      if (req.valid && fetch_accepted) index++;
      else if (req.valid) continue;
      if (index < addrs.size() && (gap_percent == 0 || $urandom_range(0, 99) >= gap_percent)) begin
        req.valid = 1'b1;
        req.addr  = addrs[index];
      end else begin
        req.valid = 1'b0;
      end
    end
  endtask

  task automatic drain();
    int guard;
    guard = 0;
    while (expect_addr.size() != 0 || busy) begin
      @(posedge clk);
      guard++;
      if (guard > 5000) $fatal(1, "drain: %0d responses missing", expect_addr.size());
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic sequential(input logic [ADDR_W-1:0] start, input int words,
                            output logic [ADDR_W-1:0] addrs[$]);
    addrs.delete();
    for (int i = 0; i < words; i++) addrs.push_back(start + ADDR_W'(8 * i));
  endtask

  // Way holding a line, found through the valid bits and the tag arrays
  function automatic int find_way(input logic [ADDR_W-1:0] addr);
    logic [TAG_ENTRY_W-1:0] entry[CACHE_WAYS];
    entry[0] = u_icache.g_way[0].u_tag_ram.backdoor_read(int'(set_of(addr)));
    entry[1] = u_icache.g_way[1].u_tag_ram.backdoor_read(int'(set_of(addr)));
    entry[2] = u_icache.g_way[2].u_tag_ram.backdoor_read(int'(set_of(addr)));
    entry[3] = u_icache.g_way[3].u_tag_ram.backdoor_read(int'(set_of(addr)));
    for (int w = 0; w < CACHE_WAYS; w++) begin
      if (u_icache.valid_q[set_of(addr)][w] && entry[w][TAG_W-1:0] == tag_of(addr)) return w;
    end
    return -1;
  endfunction

  task automatic flip_data(input logic [ADDR_W-1:0] addr, input int position);
    int way;
    int bit_index;
    way       = find_way(addr);
    bit_index = int'(addr[4:3]) * ECC_CODE_W + position;
    case (way)
      0: u_icache.g_way[0].u_data_ram.backdoor_flip(int'(row_of(addr)), bit_index);
      1: u_icache.g_way[1].u_data_ram.backdoor_flip(int'(row_of(addr)), bit_index);
      2: u_icache.g_way[2].u_data_ram.backdoor_flip(int'(row_of(addr)), bit_index);
      3: u_icache.g_way[3].u_data_ram.backdoor_flip(int'(row_of(addr)), bit_index);
      default: $fatal(1, "flip_data: line of %h not cached", addr);
    endcase
  endtask

  task automatic flip_tag(input logic [ADDR_W-1:0] addr, input int position);
    int way;
    way = find_way(addr);
    case (way)
      0: u_icache.g_way[0].u_tag_ram.backdoor_flip(int'(set_of(addr)), position);
      1: u_icache.g_way[1].u_tag_ram.backdoor_flip(int'(set_of(addr)), position);
      2: u_icache.g_way[2].u_tag_ram.backdoor_flip(int'(set_of(addr)), position);
      3: u_icache.g_way[3].u_tag_ram.backdoor_flip(int'(set_of(addr)), position);
      default: $fatal(1, "flip_tag: line of %h not cached", addr);
    endcase
  endtask

  // Stored codeword of the word at addr in one way
  function automatic logic [ECC_CODE_W-1:0] stored_code(input int way,
                                                        input logic [ADDR_W-1:0] addr);
    logic [ROW_BITS-1:0] row;
    case (way)
      0: row = u_icache.g_way[0].u_data_ram.backdoor_read(int'(row_of(addr)));
      1: row = u_icache.g_way[1].u_data_ram.backdoor_read(int'(row_of(addr)));
      2: row = u_icache.g_way[2].u_data_ram.backdoor_read(int'(row_of(addr)));
      default: row = u_icache.g_way[3].u_data_ram.backdoor_read(int'(row_of(addr)));
    endcase
    return row[int'(addr[4:3])*ECC_CODE_W+:ECC_CODE_W];
  endfunction

  task automatic expect_count(input string what, input int seen, input int expected);
    if (seen != expected) fail($sformatf("%s: %0d, expected %0d", what, seen, expected));
    else $display("  %-28s %0d", what, seen);
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    logic [ADDR_W-1:0] addrs         [ $];
    int                seed;
    int                events_before [16];
    int                tokens_before;
    int                reads_before;

    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));

    rst_n           = 1'b0;
    run             = 1'b0;
    block           = 1'b0;
    flush           = 1'b0;
    clear           = 1'b0;
    req             = '0;
    error_line      = '1;
    cfg             = '0;
    cfg.device_base = DEVICE_BASE_RESET;
    cfg.device_mask = DEVICE_MASK_RESET;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    run   = 1'b1;

    // Cold sequential run, then the same again from the cache
    $display("sequential run");
    sequential(40'h00_0001_0000, 40, addrs);
    fetch_run(addrs);
    drain();
    $display("  reads %0d (prefetch %0d)", reads_total, reads_by_class[RD_CLASS_PREFETCH]);

    $display("hit latency");
    max_hit_latency = 0;
    reads_before    = reads_total;
    for (int i = 0; i < addrs.size(); i++) begin
      logic [ADDR_W-1:0] one[$];
      one.push_back(addrs[i]);
      fetch_run(one);
      drain();
      if (last_latency > max_hit_latency) max_hit_latency = last_latency;
    end
    expect_count("hit latency", max_hit_latency, HIT_LATENCY);
    expect_count("reads on hits", reads_total - reads_before, 0);
    stall_cycles = 0;
    fetch_run(addrs);
    drain();
    expect_count("stalls on back-to-back hits", stall_cycles, 0);

    // More tags than ways on one set, with random gaps
    $display("set conflicts");
    gap_percent = 30;
    addrs.delete();
    for (int round = 0; round < 3; round++) begin
      for (int t = 0; t < 6; t++) begin
        for (int i = 0; i < 5; i++) begin
          addrs.push_back(40'h00_0002_0040 + ADDR_W'(t * WAY_STRIDE) + ADDR_W'(8 * i));
        end
      end
    end
    fetch_run(addrs);
    drain();

    // Random fetches over 64 KiB, with scrubber reads that find nothing
    $display("random fetches");
    scrub_background = 1'b1;
    events_before    = events_by_kind;
    addrs.delete();
    for (int i = 0; i < 3000; i++) begin
      if (i > 0 && $urandom_range(0, 3) != 0) addrs.push_back(addrs[i-1] + 8);
      else addrs.push_back(40'h00_0010_0000 + ADDR_W'({$urandom_range(0, 8191), 3'b000}));
    end
    fetch_run(addrs);
    drain();
    scrub_background = 1'b0;
    gap_percent      = 0;
    $display("  scrub reads %0d", scrub_acks);
    expect_count("scrub events",
                 events_by_kind[EVT_SCRUB_TAG] + events_by_kind[EVT_SCRUB_DATA]
                 - events_before[EVT_SCRUB_TAG] - events_before[EVT_SCRUB_DATA],
                 0);

    // Single-bit data error on a hit, fast memory
    $display("single-bit data error");
    fast_memory = 1'b1;
    sequential(40'h00_0003_0000, 8, addrs);
    fetch_run(addrs);
    drain();
    events_before = events_by_kind;
    tokens_before = tokens;
    flip_data(40'h00_0003_0018, 5);
    begin
      logic [ADDR_W-1:0] one[$];
      one.push_back(40'h00_0003_0018);
      fetch_run(one);
      drain();
    end
    $display("  corrected word after %0d cycles", last_latency);
    if (last_latency > 32)
      fail($sformatf("corrected word after %0d cycles, limit 32", last_latency));
    expect_count("EVT_DATA_SINGLE",
                 events_by_kind[EVT_DATA_SINGLE] - events_before[EVT_DATA_SINGLE], 1);
    expect_count("tokens", tokens - tokens_before, 1);
    fetch_run(addrs);
    drain();

    // Double-bit data error in a check bit and a data bit
    $display("double-bit data error");
    events_before = events_by_kind;
    flip_data(40'h00_0003_0020, 70);
    flip_data(40'h00_0003_0020, 9);
    fetch_run(addrs);
    drain();
    expect_count("EVT_DATA_DOUBLE",
                 events_by_kind[EVT_DATA_DOUBLE] - events_before[EVT_DATA_DOUBLE], 1);

    // Tag parity in one way while another way of the set hits
    $display("tag parity");
    addrs.delete();
    addrs.push_back(40'h00_0004_0080);
    addrs.push_back(40'h00_0004_2080);
    fetch_run(addrs);
    drain();
    events_before = events_by_kind;
    tokens_before = tokens;
    flip_tag(40'h00_0004_2080, 11);
    addrs.delete();
    addrs.push_back(40'h00_0004_0080);
    addrs.push_back(40'h00_0004_0088);
    addrs.push_back(40'h00_0004_2080);
    fetch_run(addrs);
    drain();
    expect_count("EVT_TAG_PARITY", events_by_kind[EVT_TAG_PARITY] - events_before[EVT_TAG_PARITY],
                 1);
    expect_count("tokens", tokens - tokens_before, 1);

    // Tag parity found by the next-line probe: the set is dropped, the event
    // names the probed line, and neither a prefetch nor a token follows
    $display("tag parity on the next-line probe");
    begin
      logic [ADDR_W-1:0] probed;
      logic [ADDR_W-1:0] bad_line;
      int                bad_way;
      int                prefetch_before;

      probed   = 40'h00_0009_0040;
      bad_line = probed + ADDR_W'(WAY_STRIDE);
      addrs.delete();
      addrs.push_back(bad_line);
      addrs.push_back(bad_line + ADDR_W'(WAY_STRIDE));
      fetch_run(addrs);
      drain();
      bad_way = find_way(bad_line);
      if (bad_way < 0 || find_way(bad_line + ADDR_W'(WAY_STRIDE)) < 0) begin
        $fatal(1, "lines of set %0d not cached", set_of(probed));
      end
      flip_tag(bad_line, 17);
      events_before   = events_by_kind;
      tokens_before   = tokens;
      reads_before    = reads_total;
      prefetch_before = reads_by_class[RD_CLASS_PREFETCH];
      fetch_seen.delete();
      addrs.delete();
      addrs.push_back(probed - 40'h40);
      fetch_run(addrs);
      drain();
      expect_count("EVT_TAG_PARITY", events_by_kind[EVT_TAG_PARITY] - events_before[EVT_TAG_PARITY],
                   1);
      foreach (fetch_seen[i]) begin
        if (fetch_seen[i].kind != EVT_TAG_PARITY) begin
          fail($sformatf("fetch event %s", fetch_seen[i].kind.name()));
        end else if (fetch_seen[i].addr != probed || fetch_seen[i].set != set_of(
                probed
            ) || fetch_seen[i].way != '0 || fetch_seen[i].syndrome != 8'(1 << bad_way)) begin
          fail($sformatf(
               "EVT_TAG_PARITY addr %h set %0d syndrome %b, expected %h %0d %b",
               fetch_seen[i].addr,
               fetch_seen[i].set,
               fetch_seen[i].syndrome,
               probed,
               set_of(
                   probed
               ),
               8'(1 << bad_way)
               ));
        end
      end
      expect_count("tokens", tokens - tokens_before, 0);
      expect_count("reads", reads_total - reads_before, 1);
      expect_count("prefetch reads", reads_by_class[RD_CLASS_PREFETCH] - prefetch_before, 0);
      expect_count("valid ways of the probed set", $countones(u_icache.valid_q[set_of(probed)]), 0);

      // The dropped lines come back through ordinary misses
      events_before = events_by_kind;
      tokens_before = tokens;
      addrs.delete();
      addrs.push_back(bad_line + 8);
      addrs.push_back(bad_line + ADDR_W'(WAY_STRIDE));
      fetch_run(addrs);
      drain();
      expect_count("EVT_TAG_PARITY after refill",
                   events_by_kind[EVT_TAG_PARITY] - events_before[EVT_TAG_PARITY], 0);
      expect_count("tokens", tokens - tokens_before, 0);
    end

    // Device region: error, event, no read
    $display("device region");
    events_before = events_by_kind;
    reads_before  = reads_total;
    addrs.delete();
    addrs.push_back(40'h00_4000_0100);
    addrs.push_back(40'h00_3FFF_FFF8);
    fetch_run(addrs);
    drain();
    expect_count("EVT_DEVICE_FETCH",
                 events_by_kind[EVT_DEVICE_FETCH] - events_before[EVT_DEVICE_FETCH], 1);
    expect_count("reads", reads_total - reads_before, 1);

    // Fill error on the critical beat, then a good refill
    $display("fill error");
    events_before = events_by_kind;
    tokens_before = tokens;
    fail_line = 40'h00_0005_0000;
    fail_beat = 0;
    error_line = 40'h00_0005_0000;
    addrs.delete();
    addrs.push_back(40'h00_0005_0008);
    fetch_run(addrs);
    drain();
    error_line = '1;
    fetch_run(addrs);
    drain();
    expect_count("EVT_FILL_ERROR", events_by_kind[EVT_FILL_ERROR] - events_before[EVT_FILL_ERROR],
                 1);
    expect_count("tokens", tokens - tokens_before, 1);
    fast_memory = 1'b0;

    // Scrubber finds a data error and a tag error; no refetch, no token
    $display("scrub findings");
    sequential(40'h00_0007_0000, 8, addrs);
    fetch_run(addrs);
    addrs.delete();
    addrs.push_back(40'h00_0007_2000);
    fetch_run(addrs);
    drain();
    events_before = events_by_kind;
    tokens_before = tokens;
    reads_before  = reads_total;
    scrub_seen.delete();
    flip_data(40'h00_0007_0008, 40);
    scrub_read(row_of(40'h00_0007_0008), 1'b0);
    flip_tag(40'h00_0007_2000, 3);
    scrub_read(row_of(40'h00_0007_2020), 1'b1);
    expect_count("EVT_SCRUB_DATA", events_by_kind[EVT_SCRUB_DATA] - events_before[EVT_SCRUB_DATA],
                 1);
    expect_count("EVT_SCRUB_TAG", events_by_kind[EVT_SCRUB_TAG] - events_before[EVT_SCRUB_TAG], 1);
    foreach (scrub_seen[i]) begin
      logic [ADDR_W-1:0] expected;
      if (scrub_seen[i].kind == EVT_SCRUB_DATA) expected = 40'h00_0007_0000;
      else expected = ADDR_W'({row_of(40'h00_0007_2020), 5'b0});
      if (scrub_seen[i].addr != expected) begin
        fail($sformatf(
             "%s address %h, expected %h", scrub_seen[i].kind.name(), scrub_seen[i].addr, expected
             ));
      end
    end
    expect_count("line 0x70000 valid", int'(find_way(40'h00_0007_0000) >= 0), 0);
    expect_count("line 0x72000 valid", int'(find_way(40'h00_0007_2000) >= 0), 0);
    addrs.delete();
    addrs.push_back(40'h00_0007_0008);
    fetch_run(addrs);
    drain();
    expect_count("tokens", tokens - tokens_before, 0);
    expect_count("fetch events",
                 events_by_kind[EVT_DATA_SINGLE] - events_before[EVT_DATA_SINGLE]
                 + events_by_kind[EVT_TAG_PARITY] - events_before[EVT_TAG_PARITY],
                 0);

    // Bad words in three ways of one row, one forced scrubber read: one event
    // per way, each with the syndrome of the reference code
    $display("scrub findings in three ways");
    begin
      logic       [CACHE_WAYS-1:0]                  bad_ways;
      logic       [CACHE_WAYS-1:0]                  reported;
      logic       [CACHE_WAYS-1:0][ECC_CHECK_W-1:0] syndrome;
      logic       [CACHE_WAYS-1:0][     ADDR_W-1:0] line_of_way;
      logic       [    ADDR_W-1:0]                  lines       [$];
      int                                           way;
      mln_event_t                                   seen;

      for (int t = 0; t < 3; t++) lines.push_back(40'h00_0008_0040 + ADDR_W'(t * WAY_STRIDE));
      fetch_run(lines);
      drain();
      events_before = events_by_kind;
      tokens_before = tokens;
      bad_ways      = '0;
      reported      = '0;
      syndrome      = '0;
      foreach (lines[t]) begin
        way = find_way(lines[t] + 8);
        if (way < 0) $fatal(1, "line %h not cached", lines[t]);
        flip_data(lines[t] + 8, 7 + 23 * t);
        bad_ways[way]    = 1'b1;
        syndrome[way]    = ref_syndrome(stored_code(way, lines[t] + 8));
        line_of_way[way] = {lines[t][ADDR_W-1:5], 5'b0};
      end
      scrub_seen.delete();
      scrub_read(row_of(lines[0]), 1'b1);
      repeat (8) @(posedge clk);
      expect_count("EVT_SCRUB_DATA", events_by_kind[EVT_SCRUB_DATA] - events_before[EVT_SCRUB_DATA],
                   3);
      foreach (scrub_seen[i]) begin
        seen = scrub_seen[i];
        if (seen.kind != EVT_SCRUB_DATA || seen.set != set_of(lines[0])) begin
          fail($sformatf("scrub event %s for set %0d", seen.kind.name(), seen.set));
        end else if (!bad_ways[seen.way] || reported[seen.way]) begin
          fail($sformatf("EVT_SCRUB_DATA for way %0d, bad ways %b", seen.way, bad_ways));
        end else if (seen.syndrome != syndrome[seen.way]) begin
          fail($sformatf(
               "way %0d syndrome %h, expected %h", seen.way, seen.syndrome, syndrome[seen.way]));
        end else if (seen.addr != line_of_way[seen.way]) begin
          fail($sformatf(
               "way %0d address %h, expected %h", seen.way, seen.addr, line_of_way[seen.way]));
        end
        reported[seen.way] = 1'b1;
      end
      foreach (lines[t]) begin
        expect_count($sformatf("line %h valid", lines[t]), int'(find_way(lines[t]) >= 0), 0);
      end
      fetch_run(lines);
      drain();
      expect_count("tokens", tokens - tokens_before, 0);
      expect_count("fetch events", events_by_kind[EVT_DATA_SINGLE] - events_before[EVT_DATA_SINGLE],
                   0);
    end

    // Fence with a granted fill, then a pair clear
    $display("fence");
    sequential(40'h00_0006_0000, 4, addrs);
    fork
      fetch_run(addrs);
    join_none
    wait (burst_active != 0);
    @(negedge clk);
    block = 1'b1;
    flush = 1'b1;
    run   = 1'b0;
    @(negedge clk);
    flush = 1'b0;
    disable fork;
    req.valid = 1'b0;
    if (!busy) fail("busy low with a granted fill");
    while (busy) @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    block = 1'b0;
    run   = 1'b1;
    fetch_run(addrs);
    drain();
    $display("  fetches dropped by the flush %0d", flush_drop);

    $display("responses %0d, error responses %0d, reads %0d", responses, errors_seen, reads_total);
    if (failures != 0) $fatal(1, "%0d checks failed", failures);
    $display("PASS");
    $finish;
  end

endmodule

// ============================================================================
// test_scrub_matrix.svh : bit flips and hit latency in every build
// ============================================================================

// ============================================================================
// Bit flips
// ============================================================================

// With a scrubber, a flip is found by the fetch or by the scrubber, and
// each way it hits is reported at most once. Only a fetch finding takes a
// token, which the refill of a long test can hide, so tokens are not
// checked here.
task automatic scrub_check_flip_events(int unsigned pair, tb_flip_log log,
                                       output int unsigned data_events,
                                       output int unsigned tag_events);
  int unsigned counts[EVT_TYPES];
  tb_record_t  records[$];
  int unsigned lost;
  int unsigned total;
  int unsigned data_flips;

  for (int k = 1; k < EVT_TYPES; k++) read_counter(pair, mln_event_e'(k), counts[k]);
  data_flips  = log.ops[pair][FLIP_SINGLE] + log.ops[pair][FLIP_DOUBLE];
  data_events = counts[EVT_DATA_SINGLE] + counts[EVT_DATA_DOUBLE] + counts[EVT_SCRUB_DATA];
  tag_events  = counts[EVT_TAG_PARITY] + counts[EVT_SCRUB_TAG];

  if (counts[EVT_DATA_SINGLE] > CACHE_WAYS * log.ops[pair][FLIP_SINGLE] ||
      counts[EVT_DATA_DOUBLE] > CACHE_WAYS * log.ops[pair][FLIP_DOUBLE] ||
      data_events > CACHE_WAYS * data_flips ||
      tag_events > CACHE_WAYS * log.ops[pair][FLIP_TAG]) begin
    fail($sformatf(
         "pair %0d: %0d single, %0d double, %0d scrub data, %0d tag, %0d scrub tag events from %0d, %0d, %0d flips",
         pair,
         counts[EVT_DATA_SINGLE],
         counts[EVT_DATA_DOUBLE],
         counts[EVT_SCRUB_DATA],
         counts[EVT_TAG_PARITY],
         counts[EVT_SCRUB_TAG],
         log.ops[pair][FLIP_SINGLE],
         log.ops[pair][FLIP_DOUBLE],
         log.ops[pair][FLIP_TAG]
         ));
  end
  for (int k = int'(EVT_FILL_ERROR); k < int'(EVT_SCRUB_TAG); k++) begin
    if (counts[k] != 0) fail($sformatf("pair %0d: %0d events of type %0d", pair, counts[k], k));
  end
  if (counts[EVT_GOLDEN_SINGLE] != 0 || counts[EVT_GOLDEN_DOUBLE] != 0) begin
    fail($sformatf("pair %0d: golden events with no golden flip", pair));
  end
  if (!SCRUBBER_EN && (counts[EVT_SCRUB_DATA] != 0 || counts[EVT_SCRUB_TAG] != 0)) begin
    fail($sformatf("pair %0d: scrub events in a build without the scrubber", pair));
  end

  pop_records(pair, records, lost);
  total = data_events + tag_events;
  if (records.size() + lost != total) begin
    fail($sformatf(
         "pair %0d: %0d records and %0d lost for %0d events", pair, records.size(), lost, total));
  end
  foreach (records[i]) begin
    tb_record_t record;
    record = records[i];
    if (32'(record.pair) != pair || record.set != set_of(record.addr)) begin
      fail($sformatf(
           "pair %0d: record of pair %0d, set %0d, address %h",
           pair,
           record.pair,
           record.set,
           record.addr
           ));
    end
    case (record.kind)
      EVT_DATA_SINGLE, EVT_DATA_DOUBLE, EVT_SCRUB_DATA: begin
        if (!log.data_sets[pair][record.set] || record.syndrome == '0 ||
            (record.kind == EVT_SCRUB_DATA && record.addr[4:0] != '0)) begin
          fail($sformatf(
               "pair %0d: %s record in set %0d with syndrome %h address %h",
               pair,
               record.kind.name(),
               record.set,
               record.syndrome,
               record.addr
               ));
        end
      end
      EVT_TAG_PARITY, EVT_SCRUB_TAG: begin
        if (!log.tag_sets[pair][record.set] || record.syndrome[3:0] == '0 ||
            record.syndrome[7:4] != '0 ||
            (record.kind == EVT_SCRUB_TAG && (record.addr[4:0] != '0 || record.addr[ADDR_W-1:13] != '0 ||
                                               record.way != '0))) begin
          fail($sformatf(
               "pair %0d: %s record in set %0d with ways %b address %h",
               pair,
               record.kind.name(),
               record.set,
               record.syndrome,
               record.addr
               ));
        end
      end
      default: fail($sformatf("pair %0d: unexpected %s record", pair, record.kind.name()));
    endcase
  end

  reg_expect(pair_reg(pair, PAIR_STATUS), 32'(PAIR_RUN), 32'h7);
  $display(
      "pair %0d: flips %0d single %0d double %0d tag, events %0d single %0d double %0d scrub data %0d tag %0d scrub tag",
      pair, log.ops[pair][FLIP_SINGLE], log.ops[pair][FLIP_DOUBLE], log.ops[pair][FLIP_TAG],
      counts[EVT_DATA_SINGLE], counts[EVT_DATA_DOUBLE], counts[EVT_SCRUB_DATA],
      counts[EVT_TAG_PARITY], counts[EVT_SCRUB_TAG]);
endtask

task automatic test_scrub_bitflip();
  tb_flip_log  log;
  bit          stop_flips;
  int unsigned data_ops;
  int unsigned tag_ops;
  int unsigned data_events;
  int unsigned tag_events;

  log = new();
  randomize_traffic();
  assign_all_programs(rng.below(NUM_PROGRAMS));
  for (int p = 0; p < NUM_PAIRS; p++) boot_addr[p] = pair_program[p].records[0].pc;

  block_reset();
  first_access_after_block_reset();
  reg_expect(REG_BUILD, BUILD_VALUE);

  stop_flips = 1'b0;
  fork
    begin
      wait_programs();
      stop_flips = 1'b1;
    end
    while (!stop_flips) begin
      int unsigned gap;
      gap = rng.range(1500, 3000);
      for (int k = 0; k < gap && !stop_flips; k++) @(posedge clk);
      if (!stop_flips) flip_one(log);
    end
  join

  data_ops    = 0;
  tag_ops     = 0;
  data_events = 0;
  tag_events  = 0;
  for (int p = 0; p < NUM_PAIRS; p++) begin
    int unsigned pair_data;
    int unsigned pair_tag;
    scrub_check_flip_events(p, log, pair_data, pair_tag);
    data_ops += log.ops[p][FLIP_SINGLE] + log.ops[p][FLIP_DOUBLE];
    tag_ops += log.ops[p][FLIP_TAG];
    data_events += pair_data;
    tag_events += pair_tag;
  end
  if (data_ops < 2 || tag_ops < 1) begin
    fail($sformatf("only %0d data and %0d tag flips were made", data_ops, tag_ops));
  end
  if (data_events == 0) fail($sformatf("%0d data flips and no data error event", data_ops));
  if (tag_events == 0) fail($sformatf("%0d tag flips and no tag parity event", tag_ops));
endtask

// ============================================================================
// Hit latency
// ============================================================================

// Every hit is answered after three cycles. Fetches are accepted back to
// back except in the one cycle of each forced scrub read, so a gap is one
// cycle long and comes at most once in N + 1 cycles.
task automatic test_scrub_hit_latency();
  localparam int unsigned LOOP_PASSES = 256;
  mln_tb_program                program_h;
  tb_scrub_ref                  model;
  int unsigned                  pair;
  logic            [ADDR_W-1:0] hot;
  int unsigned                  loop_start;
  int unsigned                  loop_end;
  longint unsigned              from;
  longint unsigned              to;
  int unsigned                  hits;
  int unsigned                  gaps;
  int unsigned                  allowed;
  int unsigned                  shortest;
  int unsigned                  longest;
  longint unsigned              previous;

  model = new(ROLLBACK_EN);
  pair  = rng.below(NUM_PAIRS);
  hot   = corner_line(0, rng.range(0, 127));

  program_h = corner_program("scrub_hot_loop");
  corner_words(program_h, hot, 0, 8);
  loop_start = program_h.size();
  corner_loop(program_h, hot, LOOP_PASSES);
  loop_end = program_h.size();
  corner_words(program_h, hot, 0, 8);

  quiet_traffic();
  corner_background(pair, program_h, 1'b0);
  boot_addr[pair] = program_h.records[0].pc;
  corner_start();

  corner_wait_retired(pair, loop_start + 64);
  from = cycle;
  corner_wait_retired(pair, loop_end - 32);
  to = cycle;
  wait_programs();

  hits     = 0;
  gaps     = 0;
  shortest = '1;
  longest  = 0;
  previous = 0;
  for (int i = 0; i < corner_fetches[pair].size(); i++) begin
    corner_fetch_t fetch;
    int unsigned   latency;
    fetch = corner_fetches[pair][i];
    if (fetch.accept < from || fetch.accept >= to) continue;
    latency = fetch.answer - fetch.accept;
    hits++;
    if (latency < shortest) shortest = latency;
    if (latency > longest) longest = latency;
    if (previous != 0 && fetch.accept != previous + 1) begin
      gaps++;
      if (!SCRUBBER_EN || fetch.accept != previous + 2) begin
        fail($sformatf("hits accepted in cycles %0d and %0d", previous, fetch.accept));
      end
    end
    previous = fetch.accept;
  end
  allowed = SCRUBBER_EN ? 32'((to - from) / (model.interval + 1) + 1) : 0;
  $display("top_scrub_hit_latency: %0d hits, %0d to %0d cycles (target %0d), %0d gaps (at most %0d)",
           hits, shortest, longest, CORNER_HIT_LATENCY, gaps, allowed);
  if (corner_count_reads(pair, hot, from, to) != 0) fail("hot line read inside the window");
  if (hits < 1000) fail($sformatf("only %0d hits measured", hits));
  if (shortest != CORNER_HIT_LATENCY || longest != CORNER_HIT_LATENCY) begin
    fail($sformatf(
         "hit latency %0d to %0d cycles, expected %0d", shortest, longest, CORNER_HIT_LATENCY));
  end
  if (gaps > allowed) fail($sformatf("%0d gaps between hits, at most %0d", gaps, allowed));
  check_no_events(pair);
endtask

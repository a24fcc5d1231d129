// ============================================================================
// test_corner_fill_error_second_fetch.svh : errors in lines that are filling
// ============================================================================

// Waits for a fill of line to write the row of addr, then flips one bit of
// the codeword of addr in that freshly written row. Returns whether the
// last beat of the fill was still to come.
task automatic corner_flip_filling_row(int unsigned pair, logic [ADDR_W-1:0] line,
                                       logic [ADDR_W-1:0] addr, longint unsigned after,
                                       output int way, output bit mid_fill);
  logic            [ROW_BITS-1:0] rows  [CACHE_WAYS];
  longint unsigned                start;
  int unsigned                    kind;
  bit                             found;
  way      = -1;
  mid_fill = 1'b0;
  found    = 1'b0;

  // The fill's read on the bus
  start    = cycle;
  while (!found && cycle < start + 20_000) begin
    @(negedge clk);
    for (int k = 0; k < CORNER_FILL_SLOTS; k++) begin
      corner_read_t read;
      read = corner_open[pair][k];
      if (!corner_open_valid[pair][k] || !read.issued || read.request < after) continue;
      if (corner_same_line(read.addr, line)) begin
        kind  = k;
        found = 1'b1;
      end
    end
  end
  if (!found) begin
    fail($sformatf("pair %0d: no fill of %h", pair, line));
    return;
  end

  // The first way whose row changes is the one being filled
  for (int w = 0; w < CACHE_WAYS; w++) rows[w] = corner_data_row(pair, w, row_of(addr));
  while (way < 0 && corner_open_valid[pair][kind]) begin
    @(negedge clk);
    for (int w = 0; w < CACHE_WAYS; w++) begin
      if (way < 0 && corner_data_row(pair, w, row_of(addr)) !== rows[w]) way = w;
    end
  end
  mid_fill = corner_open_valid[pair][kind];
  if (way < 0) way = corner_way_of(pair, line);
  if (way < 0) begin
    fail($sformatf("pair %0d: row of %h never written", pair, addr));
    return;
  end
  corner_flip_word(pair, way, addr, rng.below(ECC_CODE_W));
  $display("%0t pair %0d: row of %h flipped in way %0d, tag %s, fill %s", $time, pair, addr, way,
           corner_way_of(pair, line) == way ? "written" : "not written",
           mid_fill ? "still running" : "already done");
endtask

task automatic test_corner_fill_error_second_fetch();
  mln_tb_program                   program_h;
  int unsigned                     pair;
  int unsigned                     set_a;
  int unsigned                     set_b;
  int unsigned                     set_c;
  logic               [ADDR_W-1:0] resident;
  logic               [ADDR_W-1:0] filling;
  logic               [ADDR_W-1:0] fresh;
  logic               [ADDR_W-1:0] failing;
  logic               [ADDR_W-1:0] filler;
  int unsigned                     wait_a;
  int unsigned                     wait_b;
  int unsigned                     wait_c;
  int                              resident_way;
  int                              fresh_way;
  bit                              mid_fill;
  longint unsigned                 start_a;
  longint unsigned                 start_b;
  longint unsigned                 start_c;
  int unsigned                     refetch_request;
  mln_tb_error_rule_t              rule;
  int unsigned                     expected        [EVT_TYPES];
  tb_record_t                      records         [        $];
  int unsigned                     lost;

  pair      = rng.below(NUM_PAIRS);
  set_a     = rng.range(4, 40);
  set_b     = set_a + 30;
  set_c     = set_a + 60;
  resident  = corner_line(0, set_a);
  filling   = corner_line(1, set_a);
  fresh     = corner_line(0, set_b);
  failing   = corner_line(0, set_c);
  filler    = corner_line(3, 120);

  // Program: A) data error on a resident line while another line of its
  // set fills, B) flipped first row of a line still filling, C) SLVERR on
  // the second row while a fetch for that row waits
  program_h = corner_program("fill_error_second_fetch");
  corner_words(program_h, resident, 0, 8);
  corner_words(program_h, filler, 0, 8);
  wait_a = program_h.size();
  corner_loop(program_h, filler, 40);
  corner_words(program_h, filling, 0, 1);
  corner_words(program_h, resident, 5, 1);
  corner_words(program_h, filling, 1, 7);
  corner_words(program_h, resident, 0, 8);
  wait_b = program_h.size();
  corner_loop(program_h, filler, 40);
  corner_words(program_h, fresh, 0, 8);
  corner_words(program_h, fresh, 0, 8);
  wait_c = program_h.size();
  corner_loop(program_h, filler, 40);
  corner_words(program_h, failing, 0, 1);
  corner_words(program_h, failing, 4, 4);
  corner_words(program_h, failing, 0, 8);

  // Slow beats so that each fill stays open for several cycles
  quiet_traffic();
  l2_r_gap_pct = 75;
  corner_background(pair, program_h, 1'b0);
  corner_start();

  // A) resident line corrupted before the other line of its set misses
  corner_wait_retired(pair, wait_a + 40);
  resident_way = corner_way_of(pair, resident);
  if (resident_way < 0) begin
    fail($sformatf("pair %0d: line %h not resident", pair, resident));
    return;
  end
  corner_flip_word(pair, resident_way, resident + 40, rng.below(ECC_CODE_W));
  start_a = cycle;

  // B) first row of the new line corrupted while its fill runs
  corner_wait_retired(pair, wait_b + 40);
  start_b = cycle;
  corner_flip_filling_row(pair, fresh, fresh + 8, start_b, fresh_way, mid_fill);
  if (!mid_fill) fail("the fresh line finished filling before its row was flipped");

  // C) error on the third beat, the first of the second row
  corner_wait_retired(pair, wait_c + 40);
  start_c        = cycle;
  rule.id        = {PAIR_W'(pair), 2'b00};
  rule.id_mask   = 4'b1100;
  rule.addr      = failing;
  rule.addr_mask = CORNER_LINE_MASK;
  rule.beat      = 2;
  rule.resp      = AXI_RESP_SLVERR;
  rule.count     = 1;
  l2_read_errors.push_back(rule);

  wait_programs();

  // A) timing of the refetch against the fill of the other line
  refetch_request = 0;
  foreach (corner_reads[i]) begin
    corner_read_t read;
    read = corner_reads[i];
    if (read.pair != pair || read.request < start_a || read.request >= start_b) continue;
    if (corner_same_line(read.addr, resident) && read.cls == RD_CLASS_REFETCH) begin
      refetch_request = int'(read.request - start_a);
    end
    if (corner_same_line(read.addr, filling)) begin
      $display("other line of the set: requested +%0d, on AR +%0d, last beat +%0d",
               read.request - start_a, read.issue - start_a, read.last - start_a);
    end
  end
  for (int i = 0; i < corner_fetches[pair].size(); i++) begin
    corner_fetch_t fetch;
    fetch = corner_fetches[pair][i];
    if (fetch.accept >= start_a && fetch.accept < start_b &&
        (fetch.addr == resident + 40 || fetch.addr == filling)) begin
      $display("fetch of %h accepted +%0d answered +%0d", fetch.addr, fetch.accept - start_a,
               fetch.answer - start_a);
    end
  end
  $display("resident line refetch requested at +%0d", refetch_request);
  if (refetch_request == 0) fail("no error refetch of the corrupted resident line");
  if (corner_way_of(pair, resident) != resident_way) begin
    fail($sformatf("resident line refetched into another way than %0d", resident_way));
  end
  if (corner_count_reads(pair, filling, start_a, start_b) != 1) fail("line of the set read twice");

  // B) one refetch of the fresh line
  if (corner_count_reads(pair, fresh, start_b, start_c) != 2) begin
    fail("fresh line not read exactly twice, by its fill and one refetch");
  end

  // C) the critical word came from the good beat, the waiting fetch refilled
  if (corner_count_reads(pair, failing, start_c, cycle) != 2) begin
    fail("failing line not read exactly twice, by the failed fill and one more");
  end

  // Events in order, one token each
  pop_records(pair, records, lost);
  if (records.size() != 3 || lost != 0) begin
    fail($sformatf("pair %0d: %0d records, %0d lost, expected 3", pair, records.size(), lost));
  end else begin
    corner_check_record(pair, records[0], EVT_DATA_SINGLE, -1, resident_way, set_a, resident + 40,
                        "resident line");
    corner_check_record(pair, records[1], EVT_DATA_SINGLE, -1, fresh_way, set_b, fresh + 8,
                        "filling row");
    corner_check_record(pair, records[2], EVT_FILL_ERROR, 0, records[2].way, set_c, failing,
                        "second row SLVERR");
  end
  expected = '{default: 0};
  expected[EVT_DATA_SINGLE] = 2;
  expected[EVT_FILL_ERROR] = 1;
  corner_expect_counters(pair, expected);
  corner_expect_bucket(pair, CORNER_FULL_BUCKET - 3, "after two refetches and a failed fill");
  corner_check_others(pair, 1'b0);
endtask

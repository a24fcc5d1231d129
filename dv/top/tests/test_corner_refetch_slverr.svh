// ============================================================================
// test_corner_refetch_slverr.svh : error refetch answered with SLVERR
// ============================================================================

task automatic test_corner_refetch_slverr();
  mln_tb_program                   program_h;
  int unsigned                     pair;
  int unsigned                     set;
  logic               [ADDR_W-1:0] line;
  logic               [ADDR_W-1:0] target;
  logic               [ADDR_W-1:0] filler;
  int unsigned                     wait_index;
  int                              way;
  longint unsigned                 flip_cycle;
  longint unsigned                 start;
  mln_tb_error_rule_t              rule;
  int unsigned                     expected   [EVT_TYPES];
  int unsigned                     errors;
  tb_record_t                      records    [        $];
  int unsigned                     lost;

  pair   = rng.below(NUM_PAIRS);
  set    = rng.range(0, 100);
  line   = corner_line(0, set);
  target = line + ADDR_W'(8 * rng.range(0, 7));
  filler = corner_line(2, set + 20);

  program_h = corner_program("refetch_slverr");
  corner_words(program_h, line, 0, 8);
  wait_index = program_h.size();
  corner_loop(program_h, filler, 40);
  corner_alu(program_h, target);
  corner_words(program_h, line, 0, 8);

  randomize_traffic();
  corner_background(pair, program_h, 1'b1);
  fetch_error_ok[pair] = 1'b1;
  corner_start();

  // Corrupt the word, and fail the refetch of its line
  corner_wait_retired(pair, wait_index + 40);
  way = corner_way_of(pair, line);
  if (way < 0) begin
    fail($sformatf("pair %0d: line %h not resident", pair, line));
    return;
  end
  rule.id        = {PAIR_W'(pair), 2'b00};
  rule.id_mask   = 4'b1100;
  rule.addr      = line;
  rule.addr_mask = CORNER_LINE_MASK;
  rule.beat      = 0;
  rule.resp      = AXI_RESP_SLVERR;
  rule.count     = 1;
  l2_read_errors.push_back(rule);
  corner_flip_word(pair, way, target, rng.below(ECC_CODE_W));
  flip_cycle = cycle;

  // The fetch of the word is answered with the error flag
  start = cycle;
  while (!core_stopped[pair][ROLE_MAIN] && cycle < start + 5000) @(posedge clk);
  if (!core_stopped[pair][ROLE_MAIN]) begin
    fail("no fetch error after the failed refetch");
    return;
  end
  wait_cycles(40);
  errors = 0;
  for (int i = 0; i < corner_fetches[pair].size(); i++) begin
    if (corner_fetches[pair][i].error !== 1'b1) continue;
    if (errors == 0 && corner_fetches[pair][i].addr !== target) begin
      fail($sformatf("first fetch error at %h, expected %h", corner_fetches[pair][i].addr, target));
    end
    errors++;
  end
  if (errors != 1) fail($sformatf("%0d fetch errors, expected one", errors));
  if (corner_count_reads(pair, line, flip_cycle, cycle) == 0) fail("line never refetched");

  // Data error, then the fill error of the refetch, two tokens
  pop_records(pair, records, lost);
  if (records.size() != 2 || lost != 0) begin
    fail($sformatf("pair %0d: %0d records and %0d lost, expected two", pair, records.size(), lost));
  end else begin
    corner_check_record(pair, records[0], EVT_DATA_SINGLE, -1, way, set, target, "corrupted word");
    corner_check_record(pair, records[1], EVT_FILL_ERROR, 0, way, set, line, "failed refetch");
  end
  expected = '{default: 0};
  expected[EVT_DATA_SINGLE] = 1;
  expected[EVT_FILL_ERROR] = 1;
  corner_expect_counters(pair, expected);
  corner_expect_bucket(pair, CORNER_FULL_BUCKET - 2, "after a failed error refetch");

  // Pair reset: full bucket, counters kept, program rerun to its end
  corner_pair_reset(pair);
  corner_wait_run(pair);
  corner_expect_bucket(pair, CORNER_FULL_BUCKET, "after the pair reset");
  corner_expect_counters(pair, expected);
  wait_programs();
  if (pair_ref[pair].releases != 2)
    fail($sformatf("pair released %0d times", pair_ref[pair].releases));
  corner_expect_counters(pair, expected);
  corner_check_others(pair, 1'b1);
endtask

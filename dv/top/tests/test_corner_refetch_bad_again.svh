// ============================================================================
// test_corner_refetch_bad_again.svh : refetched row corrupted a second time
// ============================================================================

task automatic test_corner_refetch_bad_again();
  mln_tb_program                program_h;
  int unsigned                  pair;
  int unsigned                  set;
  logic            [ADDR_W-1:0] line;
  logic            [ADDR_W-1:0] target;
  logic            [ADDR_W-1:0] filler;
  int unsigned                  first_wait;
  int unsigned                  second_fetch;
  int                           way;
  longint unsigned              flip_cycle;
  longint unsigned              start;
  bit                           found;
  corner_read_t                 refetch;
  int unsigned                  expected     [EVT_TYPES];
  tb_record_t                   records      [        $];
  int unsigned                  lost;

  pair   = rng.below(NUM_PAIRS);
  set    = rng.range(0, 100);
  line   = corner_line(1, set);
  target = line + ADDR_W'(8 * rng.range(0, 7));
  filler = corner_line(3, set + 20);

  program_h = corner_program("refetch_bad_again");
  corner_words(program_h, line, 0, 8);
  first_wait = program_h.size();
  corner_loop(program_h, filler, 40);
  corner_alu(program_h, target);
  corner_loop(program_h, filler, 40);
  second_fetch = program_h.size();
  corner_alu(program_h, target);
  corner_words(program_h, line, 0, 8);

  randomize_traffic();
  corner_background(pair, program_h, 1'b1);
  corner_start();

  // First corruption
  corner_wait_retired(pair, first_wait + 40);
  way = corner_way_of(pair, line);
  if (way < 0) begin
    fail($sformatf("pair %0d: line %h not resident", pair, line));
    return;
  end
  corner_flip_word(pair, way, target, rng.below(ECC_CODE_W));
  flip_cycle = cycle;

  // The same word again, right after its refetch has written the line
  found = 1'b0;
  start = cycle;
  while (!found && cycle < start + 5000) begin
    @(negedge clk);
    foreach (corner_reads[i]) begin
      corner_read_t read;
      read = corner_reads[i];
      if (read.pair != pair || read.request < flip_cycle) continue;
      if (corner_same_line(read.addr, line)) begin
        refetch = read;
        found   = 1'b1;
      end
    end
  end
  if (!found) begin
    fail("no refetch after the first corruption");
    return;
  end
  if (refetch.cls != RD_CLASS_REFETCH) fail($sformatf("refetch has class %s", refetch.cls.name()));
  if (core_retired[pair][ROLE_MAIN] >= second_fetch) fail("word fetched again before the flip");
  @(negedge clk);
  if (corner_way_of(pair, line) != way) begin
    fail($sformatf("line refetched into another way than %0d", way));
  end
  corner_flip_word(pair, way, target, rng.below(ECC_CODE_W));
  $display("%0t pair %0d: word %h corrupted again %0d cycles after its refetch", $time, pair,
           target, cycle - refetch.last);

  wait_programs();

  // Two data errors, two refetches, two tokens
  if (corner_count_reads(pair, line, flip_cycle, cycle) != 2) begin
    fail("line not read exactly twice after the first corruption");
  end
  pop_records(pair, records, lost);
  if (records.size() != 2 || lost != 0) begin
    fail($sformatf("pair %0d: %0d records and %0d lost, expected two", pair, records.size(), lost));
  end else begin
    corner_check_record(pair, records[0], EVT_DATA_SINGLE, -1, way, set, target,
                        "first corruption");
    corner_check_record(pair, records[1], EVT_DATA_SINGLE, -1, way, set, target,
                        "second corruption");
  end
  expected = '{default: 0};
  expected[EVT_DATA_SINGLE] = 2;
  corner_expect_counters(pair, expected);
  corner_expect_bucket(pair, CORNER_FULL_BUCKET - 2, "after two refetches");
  corner_check_others(pair, 1'b1);
endtask

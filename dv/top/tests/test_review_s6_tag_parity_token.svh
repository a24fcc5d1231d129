// ============================================================================
// test_review_s6_tag_parity_token.svh : miss after a tag parity invalidation
// ============================================================================

task automatic test_review_s6_tag_parity_token();
  localparam int unsigned FLIPS = 3;
  mln_tb_program                program_h;
  int unsigned                  pair;
  logic            [ADDR_W-1:0] lines      [    FLIPS];
  int                           ways       [    FLIPS];
  logic            [ADDR_W-1:0] filler;
  int unsigned                  wait_index;
  longint unsigned              flip_cycle;
  int unsigned                  refetches;
  tb_record_t                   records    [        $];
  int unsigned                  lost;
  int unsigned                  expected   [EVT_TYPES];

  pair   = rng.below(NUM_PAIRS);
  filler = corner_line(3, 127);
  for (int i = 0; i < FLIPS; i++) lines[i] = corner_line(i, 10 + 30 * i + rng.below(20));

  // Each line alone in its set, fetched again after the flips
  program_h = corner_program("tag_parity_token");
  for (int i = 0; i < FLIPS; i++) corner_words(program_h, lines[i], 0, 8);
  wait_index = program_h.size();
  corner_loop(program_h, filler, 40);
  for (int i = 0; i < FLIPS; i++) begin
    corner_words(program_h, lines[i], 0, 8);
    corner_loop(program_h, filler, 10);
  end

  randomize_traffic();
  corner_background(pair, program_h, 1'b1);
  corner_start();

  corner_wait_retired(pair, wait_index + 40);
  for (int i = 0; i < FLIPS; i++) begin
    ways[i] = corner_way_of(pair, lines[i]);
    if (ways[i] < 0) begin
      fail($sformatf("pair %0d: line %h not resident", pair, lines[i]));
      return;
    end
    backdoor_flip_tag(pair, ways[i], set_of(lines[i]), rng.below(TAG_ENTRY_W));
  end
  flip_cycle = cycle;

  wait_programs();

  // One error refetch per invalidated set
  refetches = 0;
  foreach (corner_reads[i]) begin
    corner_read_t read;
    read = corner_reads[i];
    if (read.pair != pair || read.request < flip_cycle) continue;
    for (int k = 0; k < FLIPS; k++) begin
      if (!corner_same_line(read.addr, lines[k])) continue;
      refetches++;
      if (read.cls != RD_CLASS_REFETCH) begin
        fail($sformatf("miss after invalidating %h has class %s", lines[k], read.cls.name()));
      end
    end
  end
  if (refetches != FLIPS)
    fail($sformatf("%0d refetches for %0d invalidated sets", refetches, FLIPS));

  pop_records(pair, records, lost);
  if (records.size() != FLIPS || lost != 0) begin
    fail($sformatf(
         "pair %0d: %0d records and %0d lost, expected %0d", pair, records.size(), lost, FLIPS));
  end else begin
    for (int i = 0; i < FLIPS; i++) begin
      corner_check_record(pair, records[i], EVT_TAG_PARITY, 1 << ways[i], 0, set_of(lines[i]),
                          records[i].addr, "tag parity");
      if (!corner_same_line(records[i].addr, lines[i]))
        fail("tag parity record for the wrong line");
    end
  end
  expected = '{default: 0};
  expected[EVT_TAG_PARITY] = FLIPS;
  corner_expect_counters(pair, expected);
  corner_expect_bucket(pair, CORNER_FULL_BUCKET - FLIPS, "after the tag parity refetches");
  corner_check_others(pair, 1'b1);
endtask

// ============================================================================
// test_corner_tag_other_way.svh : tag parity error while another way hits
// ============================================================================

// Three lines of one set sit in three ways. While the core loops in the
// first line, a tag bit of the second line's way is flipped.
task automatic test_corner_tag_other_way();
  mln_tb_program         program_h;
  int unsigned           pair;
  int unsigned           set;
  logic [ADDR_W-1:0]     hit_line;
  logic [ADDR_W-1:0]     bad_line;
  logic [ADDR_W-1:0]     third_line;
  int unsigned           loop_start;
  int unsigned           tail_start;
  int                    hit_way;
  int                    bad_way;
  int                    third_way;
  int unsigned           bit_index;
  longint unsigned       flip_cycle;
  int unsigned           expected[EVT_TYPES];
  tb_record_t            records[$];
  int unsigned           lost;
  bit                    refetch_seen;

  refetch_seen = 1'b0;
  pair       = rng.below(NUM_PAIRS);
  set        = rng.range(8, 100);
  hit_line   = corner_line(0, set);
  bad_line   = corner_line(1, set);
  third_line = corner_line(2, set);

  // Program
  program_h = corner_program("tag_other_way");
  corner_words(program_h, hit_line, 0, 8);
  corner_words(program_h, bad_line, 0, 8);
  corner_words(program_h, third_line, 0, 8);
  loop_start = program_h.size();
  corner_loop(program_h, hit_line, 60);
  tail_start = program_h.size();
  corner_words(program_h, third_line, 0, 8);
  corner_words(program_h, bad_line, 0, 8);
  corner_words(program_h, hit_line, 0, 8);

  randomize_traffic();
  corner_background(pair, program_h, 1'b1);
  corner_start();

  // Flip while the loop hits
  corner_wait_retired(pair, loop_start + 100);
  hit_way   = corner_way_of(pair, hit_line);
  bad_way   = corner_way_of(pair, bad_line);
  third_way = corner_way_of(pair, third_line);
  if (hit_way < 0 || bad_way < 0 || third_way < 0 || hit_way == bad_way ||
      hit_way == third_way || bad_way == third_way) begin
    fail($sformatf("pair %0d set %0d: lines not in three ways (%0d %0d %0d)", pair, set, hit_way,
                   bad_way, third_way));
    return;
  end
  if (core_retired[pair][ROLE_MAIN] + 200 > tail_start) begin
    fail("loop ended before the flip");
  end
  bit_index = rng.below(TAG_ENTRY_W);
  backdoor_flip_tag(pair, bad_way, set, bit_index);
  flip_cycle = cycle;
  $display("%0t pair %0d set %0d: tag bit %0d flipped in way %0d, hit way %0d, third way %0d",
           $time, pair, set, bit_index, bad_way, hit_way, third_way);

  wait_programs();

  // Event and token
  pop_records(pair, records, lost);
  if (records.size() != 1 || lost != 0) begin
    fail($sformatf("pair %0d: %0d records and %0d lost, expected one", pair, records.size(), lost));
  end
  if (records.size() > 0) begin
    corner_check_record(pair, records[0], EVT_TAG_PARITY, 1 << bad_way, 0, set,
                        records[0].addr, "tag parity");
    if (!corner_same_line(records[0].addr, hit_line)) begin
      fail($sformatf("tag parity record address %h outside the hit line %h", records[0].addr, hit_line));
    end
  end
  expected = '{default: 0};
  expected[EVT_TAG_PARITY] = 1;
  corner_expect_counters(pair, expected);
  corner_expect_bucket(pair, CORNER_FULL_BUCKET - 1, "after one tag parity error");

  // Lines resident until the flip, then every way of the set refilled
  foreach (corner_reads[i]) begin
    corner_read_t read;
    read = corner_reads[i];
    if (read.pair != pair || !read.issued || read.request < flip_cycle ||
        !corner_same_line(read.addr, hit_line)) begin
      continue;
    end
    if (!refetch_seen && read.cls != RD_CLASS_REFETCH) begin
      fail($sformatf("first read of the hit line after the flip has class %s", read.cls.name()));
    end
    refetch_seen = 1'b1;
  end
  if (corner_count_reads(pair, hit_line, 0, flip_cycle) != 1 ||
      corner_count_reads(pair, bad_line, 0, flip_cycle) != 1 ||
      corner_count_reads(pair, third_line, 0, flip_cycle) != 1) begin
    fail("a line of the set was read twice before the flip");
  end
  if (corner_count_reads(pair, hit_line, flip_cycle, cycle) != 1) begin
    fail($sformatf("hit line read %0d times after the flip, expected one refetch",
                   corner_count_reads(pair, hit_line, flip_cycle, cycle)));
  end
  if (corner_count_reads(pair, bad_line, flip_cycle, cycle) != 1 ||
      corner_count_reads(pair, third_line, flip_cycle, cycle) != 1) begin
    fail($sformatf("after the flip the bad line was read %0d and the third line %0d times, expected once each",
                   corner_count_reads(pair, bad_line, flip_cycle, cycle),
                   corner_count_reads(pair, third_line, flip_cycle, cycle)));
  end

  corner_check_others(pair, 1'b1);
endtask

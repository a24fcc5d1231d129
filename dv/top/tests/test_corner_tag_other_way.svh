// ============================================================================
// test_corner_tag_other_way.svh : tag parity error while another way hits
// ============================================================================

// Three lines of one set sit in three ways. While the core loops in the
// first line, one tag bit of the second line's way is flipped. The first
// and second lines differ only in tag bit 0, so flipping that bit makes the
// bad way carry the hit line's tag.
typedef struct {
  int unsigned       set;
  logic [ADDR_W-1:0] hit_line;
  logic [ADDR_W-1:0] bad_line;
  logic [ADDR_W-1:0] third_line;
  int unsigned       loop_start;
  int unsigned       loop_end;
  int                bad_way;
  int unsigned       bit_index;
  longint unsigned   flip_cycle;
} corner_tag_case_t;

function automatic corner_tag_case_t corner_tag_case(int unsigned set, int unsigned bit_index);
  corner_tag_case_t tag_case;
  tag_case.set        = set;
  tag_case.hit_line   = corner_line(0, set);
  tag_case.bad_line   = corner_line(1, set);
  tag_case.third_line = corner_line(2, set);
  tag_case.bit_index  = bit_index;
  tag_case.bad_way    = -1;
  tag_case.flip_cycle = 0;
  return tag_case;
endfunction

task automatic corner_tag_flip(int unsigned pair, inout corner_tag_case_t tag_case);
  int hit_way;
  int third_way;
  corner_wait_retired(pair, tag_case.loop_start + 100);
  hit_way          = corner_way_of(pair, tag_case.hit_line);
  tag_case.bad_way = corner_way_of(pair, tag_case.bad_line);
  third_way        = corner_way_of(pair, tag_case.third_line);
  if (hit_way < 0 || tag_case.bad_way < 0 || third_way < 0 || hit_way == tag_case.bad_way ||
      hit_way == third_way || tag_case.bad_way == third_way) begin
    fail($sformatf(
         "pair %0d set %0d: lines not in three ways (%0d %0d %0d)",
         pair,
         tag_case.set,
         hit_way,
         tag_case.bad_way,
         third_way
         ));
    return;
  end
  if (core_retired[pair][ROLE_MAIN] + 200 > tag_case.loop_end) fail("loop ended before the flip");
  backdoor_flip_tag(pair, tag_case.bad_way, tag_case.set, tag_case.bit_index);
  tag_case.flip_cycle = cycle;
  $display("%0t pair %0d set %0d: tag bit %0d flipped in way %0d, hit way %0d, third way %0d",
           $time, pair, tag_case.set, tag_case.bit_index, tag_case.bad_way, hit_way, third_way);
endtask

// Lines resident until the flip, then the hit line refetched once and the
// other two lines read again by their next fetch
function automatic void corner_tag_reads(int unsigned pair, corner_tag_case_t tag_case,
                                         longint unsigned until_cycle);
  bit          refetch_seen;
  int unsigned hit_reads;
  int unsigned bad_reads;
  int unsigned third_reads;
  refetch_seen = 1'b0;
  foreach (corner_reads[i]) begin
    corner_read_t read;
    read = corner_reads[i];
    if (read.pair != pair || !read.issued || read.request < tag_case.flip_cycle) continue;
    if (!corner_same_line(read.addr, tag_case.hit_line)) continue;
    if (!refetch_seen && read.cls != RD_CLASS_REFETCH) begin
      fail($sformatf("first read of %h after the flip has class %s", read.addr, read.cls.name()));
    end
    refetch_seen = 1'b1;
  end
  hit_reads   = corner_count_reads(pair, tag_case.hit_line, 0, tag_case.flip_cycle);
  bad_reads   = corner_count_reads(pair, tag_case.bad_line, 0, tag_case.flip_cycle);
  third_reads = corner_count_reads(pair, tag_case.third_line, 0, tag_case.flip_cycle);
  if (hit_reads != 1 || bad_reads != 1 || third_reads != 1) begin
    fail($sformatf("a line of set %0d was read twice before the flip", tag_case.set));
  end
  hit_reads   = corner_count_reads(pair, tag_case.hit_line, tag_case.flip_cycle, until_cycle);
  bad_reads   = corner_count_reads(pair, tag_case.bad_line, tag_case.flip_cycle, until_cycle);
  third_reads = corner_count_reads(pair, tag_case.third_line, tag_case.flip_cycle, until_cycle);
  if (hit_reads != 1 || bad_reads != 1 || third_reads != 1) begin
    fail($sformatf(
         "set %0d: lines read %0d, %0d and %0d times after the flip, expected once each",
         tag_case.set,
         hit_reads,
         bad_reads,
         third_reads
         ));
  end
endfunction

task automatic test_corner_tag_other_way();
  mln_tb_program    program_h;
  int unsigned      pair;
  int unsigned      first_set;
  corner_tag_case_t cases     [        2];
  int unsigned      expected  [EVT_TYPES];
  tb_record_t       records   [        $];
  int unsigned      lost;

  pair      = rng.below(NUM_PAIRS);
  first_set = rng.range(8, 60);
  cases[0]  = corner_tag_case(first_set, rng.range(1, TAG_ENTRY_W - 1));
  cases[1]  = corner_tag_case(first_set + 40, 0);

  // Program: the lines of both sets, then per set a loop and the tail
  program_h = corner_program("tag_other_way");
  foreach (cases[k]) begin
    corner_words(program_h, cases[k].hit_line, 0, 8);
    corner_words(program_h, cases[k].bad_line, 0, 8);
    corner_words(program_h, cases[k].third_line, 0, 8);
  end
  foreach (cases[k]) begin
    cases[k].loop_start = program_h.size();
    corner_loop(program_h, cases[k].hit_line, 60);
    cases[k].loop_end = program_h.size();
    corner_words(program_h, cases[k].third_line, 0, 8);
    corner_words(program_h, cases[k].bad_line, 0, 8);
    corner_words(program_h, cases[k].hit_line, 0, 8);
  end

  randomize_traffic();
  corner_background(pair, program_h, 1'b1);
  corner_start();

  corner_tag_flip(pair, cases[0]);
  corner_tag_flip(pair, cases[1]);
  wait_programs();

  corner_tag_reads(pair, cases[0], cases[1].flip_cycle);
  corner_tag_reads(pair, cases[1], cycle);

  // One event with the bad way's flag and one token per flip
  pop_records(pair, records, lost);
  if (records.size() != 2 || lost != 0) begin
    fail($sformatf("pair %0d: %0d records and %0d lost, expected two", pair, records.size(), lost));
  end else begin
    foreach (cases[k]) begin
      corner_check_record(pair, records[k], EVT_TAG_PARITY, 1 << cases[k].bad_way, 0, cases[k].set,
                          records[k].addr, "tag parity");
      if (!corner_same_line(records[k].addr, cases[k].hit_line)) begin
        fail($sformatf(
             "tag parity record address %h outside the hit line %h",
             records[k].addr,
             cases[k].hit_line
             ));
      end
    end
  end
  expected = '{default: 0};
  expected[EVT_TAG_PARITY] = 2;
  corner_expect_counters(pair, expected);
  corner_expect_bucket(pair, CORNER_FULL_BUCKET - 2, "after two tag parity errors");
  corner_check_others(pair, 1'b1);
endtask

// ============================================================================
// test_scrub_findings.svh : flips in lines no fetch touches
// ============================================================================

typedef struct {
  string             label;
  logic [ADDR_W-1:0] line;
  logic [ADDR_W-1:0] word;
  int unsigned       first_bit;
  int unsigned       second_bit;
  bit                double_flip;
  int                way;
  longint unsigned   planted;
  longint unsigned   raised;
  logic [7:0]        syndrome;
} scrub_data_case_t;

// Plants a flip and waits for its one finding
task automatic scrub_find_data(int unsigned pair, tb_scrub_ref model,
                               inout scrub_data_case_t data_case);
  bit         seen;
  tb_record_t records[$];

  data_case.way = corner_way_of(pair, data_case.line);
  if (data_case.way < 0) begin
    fail($sformatf("pair %0d: line %h not resident before its flip", pair, data_case.line));
    return;
  end
  corner_flip_word(pair, data_case.way, data_case.word, data_case.first_bit);
  if (data_case.double_flip) begin
    corner_flip_word(pair, data_case.way, data_case.word, data_case.second_bit);
  end
  data_case.planted = cycle;

  scrub_wait_event(pair, model.sweep_bound() + 64, data_case.raised, seen);
  if (!seen) begin
    fail($sformatf("pair %0d %s: no finding within %0d cycles", pair, data_case.label,
                   model.sweep_bound() + 64));
    return;
  end
  $display("top_scrub_findings: %s in way %0d row %0d found after %0d cycles (bound %0d)",
           data_case.label, data_case.way, row_of(data_case.word),
           data_case.raised - data_case.planted, model.sweep_bound());
  if (data_case.raised > model.deadline(data_case.planted)) begin
    fail($sformatf("pair %0d %s: found %0d cycles after the flip, bound %0d", pair,
                   data_case.label, data_case.raised - data_case.planted, model.sweep_bound()));
  end

  scrub_take_records(pair, 1, records, data_case.label);
  if (records.size() > 0) begin
    model.check_data(pair, records[0], data_case.way, data_case.word, data_case.label);
    data_case.syndrome = records[0].syndrome;
  end
endtask

task automatic test_scrub_findings();
  localparam int unsigned INTERVAL = 8;
  mln_tb_program                   program_h;
  tb_scrub_ref                     model;
  int unsigned                     pair;
  int unsigned                     base;
  int unsigned                     tag_set;
  logic             [  ADDR_W-1:0] neighbour;
  logic             [  ADDR_W-1:0] control;
  logic             [  ADDR_W-1:0] hot;
  logic             [  ADDR_W-1:0] tag_lines [3];
  logic             [  ADDR_W-1:0] two_lines [2];
  int                              two_ways  [2];
  longint unsigned                 two_planted;
  longint unsigned                 two_raised;
  scrub_data_case_t                data_cases[3];
  int unsigned                     bit_a;
  int unsigned                     bit_b;
  int unsigned                     word_index;
  int unsigned                     hot_start;
  int unsigned                     hot_end;
  int                              tag_way;
  longint unsigned                 tag_planted;
  longint unsigned                 tag_raised;
  bit                              seen;
  tb_record_t                      records   [$];
  int unsigned                     expected  [EVT_TYPES];

  model      = new(ROLLBACK_EN);
  pair       = rng.below(NUM_PAIRS);
  base       = rng.range(4, 40);
  tag_set    = base + 16;
  bit_a      = rng.below(ECC_CODE_W);
  bit_b      = (bit_a + rng.range(1, ECC_CODE_W - 1)) % ECC_CODE_W;
  word_index = rng.below(8);

  // Single flips of bits a and b, and both in a third line
  data_cases[0] = '{label: "single flip", line: corner_line(0, base), word: '0,
                    first_bit: bit_a, second_bit: 0, double_flip: 1'b0, way: -1,
                    planted: 0, raised: 0, syndrome: '0};
  data_cases[1] = data_cases[0];
  data_cases[1].label = "second single flip";
  data_cases[1].line = corner_line(0, base + 4);
  data_cases[1].first_bit = bit_b;
  data_cases[2] = data_cases[0];
  data_cases[2].label = "double flip";
  data_cases[2].line = corner_line(0, base + 8);
  data_cases[2].second_bit = bit_b;
  data_cases[2].double_flip = 1'b1;
  foreach (data_cases[k]) data_cases[k].word = data_cases[k].line + ADDR_W'(8 * word_index);

  neighbour = corner_line(1, base);
  control   = corner_line(0, base + 24);
  hot       = corner_line(3, base + 40);
  foreach (tag_lines[k]) tag_lines[k] = corner_line(k, tag_set);
  foreach (two_lines[k]) two_lines[k] = corner_line(k, base + 12);

  // Program: every line once, the hot loop, every line again
  program_h = corner_program("scrub_findings");
  foreach (data_cases[k]) corner_words(program_h, data_cases[k].line, 0, 8);
  corner_words(program_h, neighbour, 0, 8);
  corner_words(program_h, control, 0, 8);
  foreach (tag_lines[k]) corner_words(program_h, tag_lines[k], 0, 8);
  foreach (two_lines[k]) corner_words(program_h, two_lines[k], 0, 8);
  hot_start = program_h.size();
  model.interval = INTERVAL;
  corner_loop(program_h, hot, 7 * model.sweep_bound() / 8 + 200);
  hot_end = program_h.size();
  foreach (data_cases[k]) corner_words(program_h, data_cases[k].line, 0, 8);
  corner_words(program_h, neighbour, 0, 8);
  corner_words(program_h, control, 0, 8);
  foreach (tag_lines[k]) corner_words(program_h, tag_lines[k], 0, 8);
  foreach (two_lines[k]) corner_words(program_h, two_lines[k], 0, 8);

  quiet_traffic();
  corner_background(pair, program_h, 1'b1);
  boot_addr[pair] = program_h.records[0].pc;
  corner_start();
  scrub_set_interval(model, INTERVAL);
  corner_wait_retired(pair, hot_start + 64);

  // Data findings, one at a time
  foreach (data_cases[k]) scrub_find_data(pair, model, data_cases[k]);
  if (data_cases[2].syndrome !== (data_cases[0].syndrome ^ data_cases[1].syndrome)) begin
    fail($sformatf(
         "syndromes %h and %h of bits %0d and %0d, but %h for both",
         data_cases[0].syndrome,
         data_cases[1].syndrome,
         bit_a,
         bit_b,
         data_cases[2].syndrome
         ));
  end

  // One read with the same bad word in two ways: one finding per way
  foreach (two_lines[k]) begin
    two_ways[k] = corner_way_of(pair, two_lines[k]);
    if (two_ways[k] < 0) fail($sformatf("pair %0d: line %h not resident before its flip", pair,
                                        two_lines[k]));
    else corner_flip_word(pair, two_ways[k], two_lines[k] + ADDR_W'(8 * word_index), bit_a);
  end
  two_planted = cycle;
  scrub_wait_event(pair, model.sweep_bound() + 64, two_raised, seen);
  if (!seen) fail($sformatf("pair %0d: no finding in two ways within one sweep", pair));
  if (seen && two_raised > model.deadline(two_planted)) fail("two-way flip found after the bound");
  $display("top_scrub_findings: flip in ways %0d and %0d of row %0d found after %0d cycles", two_ways[0],
           two_ways[1], row_of(two_lines[0] + ADDR_W'(8 * word_index)), two_raised - two_planted);
  scrub_take_records(pair, 2, records, "flip in two ways");
  if (records.size() == 2) begin
    foreach (records[i]) begin
      int k;
      k = (records[i].way == WAY_W'(two_ways[1])) ? 1 : 0;
      model.check_data(pair, records[i], two_ways[k], two_lines[k] + ADDR_W'(8 * word_index),
                       "flip in two ways");
      if (records[i].syndrome !== data_cases[0].syndrome) begin
        fail($sformatf("syndrome %h in way %0d, %h for the same bit before", records[i].syndrome,
                       records[i].way, data_cases[0].syndrome));
      end
    end
    if (records[0].way == records[1].way) fail("two findings of one way");
  end

  // Tag parity of one of three valid ways
  tag_way = corner_way_of(pair, tag_lines[1]);
  if (tag_way < 0) begin
    fail($sformatf("pair %0d: line %h not resident before its flip", pair, tag_lines[1]));
  end else begin
    backdoor_flip_tag(pair, tag_way, tag_set, rng.below(TAG_ENTRY_W));
    tag_planted = cycle;
    scrub_wait_event(pair, model.sweep_bound() + 64, tag_raised, seen);
    if (!seen) begin
      fail($sformatf("pair %0d: no tag finding within %0d cycles", pair, model.sweep_bound() + 64));
    end else begin
      $display("top_scrub_findings: tag flip in way %0d set %0d found after %0d cycles (bound %0d)",
               tag_way, tag_set, tag_raised - tag_planted, model.sweep_bound());
      if (tag_raised > model.deadline(tag_planted)) fail("tag flip found after the sweep bound");
      scrub_take_records(pair, 1, records, "tag flip");
      if (records.size() > 0) model.check_tag(pair, records[0], 1 << tag_way, tag_set, "tag flip");
    end
  end
  if (core_retired[pair][ROLE_MAIN] + 100 > hot_end) fail("hot loop ended before the findings");

  wait_programs();

  // Found lines and the whole tag set fetched again, without a token
  foreach (data_cases[k]) begin
    scrub_expect_reads(pair, data_cases[k].line, 1, data_cases[k].planted, cycle,
                       data_cases[k].label);
  end
  scrub_expect_reads(pair, neighbour, 0, data_cases[0].planted, cycle, "same set as a finding");
  scrub_expect_reads(pair, control, 0, data_cases[0].planted, cycle, "no flip");
  foreach (tag_lines[k]) scrub_expect_reads(pair, tag_lines[k], 1, tag_planted, cycle, "tag set");
  foreach (two_lines[k]) scrub_expect_reads(pair, two_lines[k], 1, two_planted, cycle, "two ways");

  expected = '{default: 0};
  expected[EVT_SCRUB_DATA] = 5;
  expected[EVT_SCRUB_TAG] = 1;
  corner_expect_counters(pair, expected);
  scrub_expect_full_bucket(pair, "after the scrub findings");
  corner_check_others(pair, 1'b1);
endtask

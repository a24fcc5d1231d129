// ============================================================================
// test_scrub_same_set.svh : scrubber and fetch on one set in one cycle
// ============================================================================

// Four lines fill the four ways of a set. The core loops in one half of the
// hot line, so that every fetch reads the set, and the other lines are cold.
typedef struct {
  int unsigned       set;
  logic [ADDR_W-1:0] hot;
  logic [ADDR_W-1:0] cold[3];
  int unsigned       loop_start;
  int unsigned       loop_end;
} scrub_set_case_t;

function automatic scrub_set_case_t scrub_set_case(int unsigned set);
  scrub_set_case_t set_case;
  set_case.set = set;
  set_case.hot = corner_line(0, set);
  foreach (set_case.cold[k]) set_case.cold[k] = corner_line(k + 1, set);
  return set_case;
endfunction

function automatic scrub_set_case_t scrub_set_program(mln_tb_program program_h,
                                                      scrub_set_case_t set_case, int unsigned half,
                                                      int unsigned records);
  foreach (set_case.cold[k]) corner_words(program_h, set_case.cold[k], 0, 8);
  corner_words(program_h, set_case.hot, 0, 8);
  set_case.loop_start = program_h.size();
  scrub_half_loop(program_h, set_case.hot, half, records / 4);
  set_case.loop_end = program_h.size();
  return set_case;
endfunction

function automatic logic [ADDR_W-1:0] scrub_word_in(logic [ADDR_W-1:0] line, int unsigned half,
                                                   int unsigned word);
  return line + ADDR_W'(32 * half + 8 * word);
endfunction

// The forced read that found a fault: held fetch of the set in the same cycle
function automatic longint unsigned scrub_meeting(int unsigned pair, int unsigned set,
                                                  longint unsigned raised, string what);
  int index;
  index = scrub_stall_before(pair, raised);
  if (index < 0 || raised - scrub_stalls[pair][index].cycle > SCRUB_MEET_WINDOW) begin
    fail($sformatf("pair %0d %s: no held fetch within %0d cycles before the finding", pair, what,
                   SCRUB_MEET_WINDOW));
    return 0;
  end
  if (set_of(scrub_stalls[pair][index].addr) != set) begin
    fail($sformatf(
         "pair %0d %s: fetch of %h held at the forced read, expected set %0d",
         pair,
         what,
         scrub_stalls[pair][index].addr,
         set
         ));
  end
  return scrub_stalls[pair][index].cycle;
endfunction

task automatic scrub_flip_cold(int unsigned pair, logic [ADDR_W-1:0] line, int unsigned half,
                               int unsigned bit_index, output int way);
  way = corner_way_of(pair, line);
  if (way < 0) fail($sformatf("pair %0d: line %h not resident before its flip", pair, line));
  else corner_flip_word(pair, way, scrub_word_in(line, half, rng.below(4)), bit_index);
endtask

task automatic scrub_expect_one(int unsigned pair, tb_scrub_ref model, string what,
                                output longint unsigned raised, output tb_record_t record);
  bit         seen;
  tb_record_t records[$];
  scrub_wait_event(pair, model.sweep_bound() + 64, raised, seen);
  if (!seen) fail($sformatf("pair %0d %s: no finding within one sweep", pair, what));
  scrub_take_records(pair, 1, records, what);
  record      = records.size() > 0 ? records[0] : record;
  record.kind = records.size() > 0 ? records[0].kind : EVT_NONE;
endtask

task automatic test_scrub_same_set();
  localparam int unsigned SPARSE = 40;
  localparam int unsigned DENSE = 8;
  mln_tb_program                program_h;
  tb_scrub_ref                  model;
  int unsigned                  pair;
  scrub_set_case_t              plain;
  scrub_set_case_t              filling;
  int                           ways       [3];
  logic            [CACHE_WAYS-1:0] hot_ways;
  int unsigned                  word_index;
  int unsigned                  bit_index;
  tb_record_t                   record;
  tb_record_t                   records    [$];
  longint unsigned              raised     [2];
  longint unsigned              forced     [4];
  longint unsigned              period;
  int unsigned                  depth;
  int unsigned                  tag_bit;
  int unsigned                  tokens;
  longint unsigned              planted;
  int unsigned                  expected   [EVT_TYPES];
  corner_read_t                 fill;
  bit                           fill_found;

  model   = new(ROLLBACK_EN);
  pair    = rng.below(NUM_PAIRS);
  plain   = scrub_set_case(rng.range(8, 60));
  filling = scrub_set_case(plain.set + rng.range(8, 60));
  tag_bit = rng.below(TAG_ENTRY_W);

  program_h = corner_program("scrub_same_set");
  model.interval = SPARSE;
  plain = scrub_set_program(program_h, plain, 0, 6 * model.sweep_bound());
  model.interval = DENSE;
  filling = scrub_set_program(program_h, filling, 1, 6 * model.sweep_bound());

  quiet_traffic();
  corner_background(pair, program_h, 1'b0);
  boot_addr[pair] = program_h.records[0].pc;
  corner_start();
  scrub_clear_logs();
  scrub_log_stalls = 1'b1;
  scrub_monitor_on = 1'b1;
  scrub_set_interval(model, SPARSE);
  corner_wait_retired(pair, plain.loop_start + 64);

  // ---------------------------------------------------------------------------
  // Data error: two cold lines, found in two sweeps, give the period
  // ---------------------------------------------------------------------------
  for (int k = 0; k < 2; k++) begin
    scrub_flip_cold(pair, plain.cold[k], 1, rng.below(ECC_CODE_W), ways[k]);
    scrub_expect_one(pair, model, "data error, clean fetch", raised[k], record);
    model.check_data(pair, record, ways[k], {record.addr[ADDR_W-1:5], 5'b0},
                     "data error, clean fetch");
    if (!corner_same_line(record.addr, plain.cold[k]) || record.addr[5] !== 1'b1) begin
      fail($sformatf("data finding at %h, flip in the second half of %h", record.addr,
                     plain.cold[k]));
    end
    forced[k] = scrub_meeting(pair, plain.set, raised[k], "data error");
  end
  period = forced[1] - forced[0];
  depth  = 32'(raised[0] - forced[0]);
  $display("top_scrub_same_set: forced reads of row %0d at %0d and %0d, period %0d, finding %0d cycles after the read",
           2 * plain.set + 1, forced[0], forced[1], period, depth);
  if (period < model.sweep_time() || period > model.sweep_time() + SCRUB_FIND_SLACK) begin
    fail($sformatf("sweep period %0d outside %0d to %0d", period, model.sweep_time(),
                   model.sweep_time() + SCRUB_FIND_SLACK));
  end

  // ---------------------------------------------------------------------------
  // Clean set: the forced read wins one sweep later, nothing is raised
  // ---------------------------------------------------------------------------
  forced[2] = forced[1] + period;
  corner_wait_until(forced[2] + SCRUB_FIND_SLACK);
  if (scrub_stall_at(pair, forced[2]) < 0) begin
    fail($sformatf("pair %0d: fetch not held in cycle %0d of the forced read of a clean set", pair,
                   forced[2]));
  end
  if (irq_error[pair] !== 1'b0) fail("event raised by the read of a clean set");

  // ---------------------------------------------------------------------------
  // Tag parity error planted in the cycle of the next forced read
  // ---------------------------------------------------------------------------
  forced[3] = forced[2] + period;
  ways[2]   = corner_way_of(pair, plain.cold[2]);
  scrub_enter_cycle(forced[3]);
  backdoor_flip_tag(pair, ways[2], plain.set, tag_bit);
  planted = cycle;
  scrub_expect_one(pair, model, "tag error, clean fetch", raised[0], record);
  if (scrub_stall_at(pair, forced[3]) < 0) begin
    fail($sformatf("pair %0d: fetch not held in cycle %0d of the forced read", pair, forced[3]));
  end
  if (record.kind == EVT_SCRUB_TAG) begin
    model.check_tag(pair, record, 1 << ways[2], plain.set, "tag error, clean fetch");
    tokens = 0;
  end else begin
    corner_check_record(pair, record, EVT_TAG_PARITY, 1 << ways[2], 0, plain.set, record.addr,
                        "tag error found by the fetch");
    if (!corner_same_line(record.addr, plain.hot)) fail("tag parity record outside the hot line");
    tokens = 1;
  end
  $display("top_scrub_same_set: tag flip in way %0d planted in cycle %0d, reported by %s in cycle %0d",
           ways[2], planted, record.kind.name(), raised[0]);
  wait_cycles(200);
  scrub_expect_reads(pair, plain.hot, 1, planted, cycle, "hot line after the tag error",
                     tokens == 1);
  if (tokens == 1) begin
    // The fetch's own refetch is an error refetch
    corner_expect_bucket(pair, SCRUB_FULL_BUCKET - 1, "after a tag error found by the fetch");
  end else begin
    scrub_expect_full_bucket(pair, "after a tag error found by the scrubber");
  end

  // ---------------------------------------------------------------------------
  // A fill to the set in flight at the forced read
  // ---------------------------------------------------------------------------
  // A flip in the hot line's other half invalidates it, so that the fetch
  // waits for its refill, and the forced read of the next row meets that
  // fill. The hot line was filled after the read and must stay valid.
  corner_wait_retired(pair, filling.loop_start + 64, 2_000_000);
  scrub_set_interval(model, DENSE);
  wait_cycles(model.sweep_bound());
  for (int round = 0; round < 3; round++) begin
    string       what;
    int unsigned findings;
    case (round)
      0:       what = "data error with a fill in flight";
      1:       what = "tag error with a fill in flight";
      default: what = "clean set with a fill in flight";
    endcase
    findings = round == 2 ? 1 : 2;

    // An earlier copy of the hot line can sit in an invalid way, which the
    // scrubber does not check, so the flip goes to every way with its tag
    hot_ways = corner_ways_holding(pair, filling.hot);
    if (hot_ways == '0) fail($sformatf("hot line %h not resident", filling.hot));
    if (round == 0) scrub_flip_cold(pair, filling.cold[0], 1, rng.below(ECC_CODE_W), ways[0]);
    if (round == 1) ways[1] = corner_way_of(pair, filling.cold[1]);
    word_index = rng.below(4);
    bit_index  = rng.below(ECC_CODE_W);
    for (int way = 0; way < CACHE_WAYS; way++) begin
      if (hot_ways[way]) corner_flip_word(pair, way, scrub_word_in(filling.hot, 0, word_index), bit_index);
    end
    planted = cycle;

    // The tag flip waits until the fetch is held for the refill, which
    // reads no tag
    scrub_wait_event(pair, model.sweep_bound() + 64, raised[0], fill_found);
    if (!fill_found) fail($sformatf("%s: no finding in the hot line", what));
    if (round == 1) backdoor_flip_tag(pair, ways[1], filling.set, tag_bit);
    scrub_take_records(pair, findings, records, what);
    if (records.size() == findings) begin
      if (!hot_ways[records[0].way]) fail($sformatf("%s: finding in way %0d", what, records[0].way));
      model.check_data(pair, records[0], records[0].way, scrub_word_in(filling.hot, 0, 0), what);
      if (round == 0) begin
        model.check_data(pair, records[1], ways[0], {records[1].addr[ADDR_W-1:5], 5'b0}, what);
        if (!corner_same_line(records[1].addr, filling.cold[0])) begin
          fail("second finding in another line");
        end
      end
      if (round == 1) model.check_tag(pair, records[1], 1 << ways[1], filling.set, what);
    end

    // The refill of the hot line was in flight at the next forced read
    wait_cycles(200);
    fill_found = 1'b0;
    foreach (corner_reads[i]) begin
      if (corner_reads[i].pair == pair && corner_reads[i].request >= planted &&
          corner_same_line(corner_reads[i].addr, filling.hot)) begin
        fill = corner_reads[i];
        fill_found = 1'b1;
        break;
      end
    end
    if (!fill_found) begin
      fail($sformatf("%s: hot line not refilled", what));
    end else begin
      longint unsigned second;
      second = raised[0] - depth + model.interval + 1;
      $display("top_scrub_same_set: %s: hot line refill %0d to %0d, next forced read near %0d", what,
               fill.issue, fill.last, second);
      if (second < fill.issue || second > fill.last + 1) begin
        fail($sformatf("%s: forced read of row %0d near cycle %0d outside the refill %0d to %0d",
                       what, 2 * filling.set + 1, second, fill.issue, fill.last));
      end
    end
    scrub_expect_reads(pair, filling.hot, 1, planted, cycle, what);
    corner_expect_bucket(pair, SCRUB_FULL_BUCKET - tokens, what);
  end
  scrub_monitor_on = 1'b0;
  scrub_log_stalls = 1'b0;

  wait_programs();

  expected = '{default: 0};
  expected[EVT_SCRUB_DATA] = 6;
  expected[EVT_SCRUB_TAG] = tokens == 0 ? 2 : 1;
  expected[EVT_TAG_PARITY] = tokens;
  corner_expect_counters(pair, expected);
  corner_check_others(pair, 1'b0);
endtask

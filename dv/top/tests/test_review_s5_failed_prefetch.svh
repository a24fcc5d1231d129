// ============================================================================
// test_review_s5_failed_prefetch.svh : failed prefetches take no token
// ============================================================================

// The program runs in every other line of a region where the L2 decodes
// only those lines. Each demand miss prefetches the line after it, which
// ends with DECERR: far more failures than the bucket holds.
task automatic test_review_s5_failed_prefetch();
  localparam int unsigned LINES = 24;
  localparam logic [ADDR_W-1:0] SPARSE_BASE = 40'h00_9600_0000;
  mln_tb_program      program_h;
  int unsigned        pair;
  mln_tb_error_rule_t rule;
  bit                 done;
  int unsigned        polls;
  int unsigned        holes_read;
  int unsigned        fill_errors;
  mln_pair_state_e    state;
  bit                 demoted;
  int unsigned        tokens;
  tb_record_t         records     [        $];
  int unsigned        lost;
  int unsigned        expected    [EVT_TYPES];

  pair = rng.below(NUM_PAIRS);

  program_h = corner_program("sparse_lines");
  for (int unsigned i = 0; i < LINES; i++)
    corner_loop(program_h, SPARSE_BASE + ADDR_W'(128 * i), 4);

  randomize_traffic();
  corner_background(pair, program_h, 1'b1);
  for (int unsigned i = 0; i < LINES; i++) begin
    rule.id        = {PAIR_W'(pair), 2'b00};
    rule.id_mask   = 4'b1100;
    rule.addr      = SPARSE_BASE + ADDR_W'(128 * i + 64);
    rule.addr_mask = CORNER_LINE_MASK;
    rule.beat      = rng.below(FILL_BEATS);
    rule.resp      = AXI_RESP_DECERR;
    rule.count     = 0;
    l2_read_errors.push_back(rule);
  end
  corner_start();
  corner_wait_run(pair);

  // Never demoted, full bucket at every poll
  done  = 1'b0;
  polls = 0;
  fork
    begin
      corner_wait_retired(pair, program_h.size());
      done = 1'b1;
    end
    while (!done) begin
      corner_status(pair, state, demoted, tokens);
      polls++;
      if (state != PAIR_RUN || demoted || tokens != CORNER_FULL_BUCKET) begin
        fail($sformatf(
             "pair %0d in %s, demoted %b with %0d tokens after failed prefetches",
             pair,
             state.name(),
             demoted,
             tokens
             ));
      end
      wait_cycles(rng.range(10, 40));
    end
  join

  wait_programs();

  // Every hole was prefetched and failed
  holes_read = 0;
  foreach (corner_reads[i]) begin
    corner_read_t read;
    read = corner_reads[i];
    if (read.pair != pair || !read.addr[6]) continue;
    holes_read++;
    if (!read.error) fail($sformatf("read of %h not failed", read.addr));
    if (read.cls != RD_CLASS_PREFETCH)
      fail($sformatf("read of %h has class %s", read.addr, read.cls.name()));
  end
  read_counter(pair, EVT_FILL_ERROR, fill_errors);
  $display("pair %0d: %0d failed prefetches, %0d fill error events, %0d status polls", pair,
           holes_read, fill_errors, polls);
  if (holes_read <= CORNER_FULL_BUCKET) fail($sformatf("only %0d prefetches failed", holes_read));
  expected = '{default: 0};
  expected[EVT_FILL_ERROR] = holes_read;
  corner_expect_counters(pair, expected);

  pop_records(pair, records, lost);
  if (records.size() != RECORD_DEPTH || records.size() + lost != holes_read) begin
    fail($sformatf(
         "pair %0d: %0d records and %0d lost for %0d failures",
         pair,
         records.size(),
         lost,
         holes_read
         ));
  end
  foreach (records[i]) begin
    tb_record_t record;
    record = records[i];
    corner_check_record(pair, record, EVT_FILL_ERROR, 0, record.way, set_of(record.addr),
                        record.addr, "failed prefetch");
    if (!record.addr[6] || record.addr[5:0] != '0) begin
      fail($sformatf("fill error record at %h, not a missing line", record.addr));
    end
  end
  corner_expect_bucket(pair, CORNER_FULL_BUCKET, "after the failed prefetches");
  corner_check_others(pair, 1'b1);
endtask

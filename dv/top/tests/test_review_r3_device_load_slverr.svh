// ============================================================================
// test_review_r3_device_load_slverr.svh : device load answered with SLVERR
// ============================================================================

// The base build has no replay, so the test checks what R3 leaves at the
// ports: the load is read once and answered with the error flag, the event
// carries its address, no token is taken and the pair keeps running. After
// a pair reset the rerun issues the load again as a new load.
task automatic test_review_r3_device_load_slverr();
  mln_tb_program                   program_h;
  int unsigned                     pair;
  logic               [ADDR_W-1:0] code;
  logic               [ADDR_W-1:0] load_addr;
  int unsigned                     load_index;
  longint unsigned                 start;
  longint unsigned                 rerun;
  int unsigned                     first_reads;
  int unsigned                     rerun_reads;
  mln_tb_error_rule_t              rule;
  tb_record_t                      records     [        $];
  int unsigned                     lost;
  int unsigned                     expected    [EVT_TYPES];

  pair      = rng.below(NUM_PAIRS);
  code      = corner_line(1, rng.range(0, 120));
  load_addr = CORNER_DEVICE_WORD + ADDR_W'(8 * rng.range(16, 31));

  program_h = corner_program("r3_device_load");
  corner_words(program_h, code, 0, 8);
  load_index = program_h.size();
  corner_device_load(program_h, code + 64, load_addr, corner_hash(64'(load_addr)));
  corner_words(program_h, code + 64, 1, 7);

  randomize_traffic();
  corner_background(pair, program_h, 1'b1);
  load_error_ok[pair] = 1'b1;
  rule.id             = {PAIR_W'(pair), 2'(RD_KIND_DEV)};
  rule.id_mask        = 4'b1111;
  rule.addr           = load_addr;
  rule.addr_mask      = '1;
  rule.beat           = 0;
  rule.resp           = AXI_RESP_SLVERR;
  rule.count          = 1;
  l2_read_errors.push_back(rule);
  corner_start();

  // Load answered with the error flag
  start = cycle;
  while (corner_load_rsp[pair].size() == 0 && cycle < start + 50_000) @(posedge clk);
  if (corner_load_rsp[pair].size() == 0) begin
    fail("device load never answered");
    return;
  end
  if (corner_load_rsp[pair][0].error !== 1'b1) fail("device load answered without the error flag");
  wait_cycles(200);
  first_reads = corner_count_reads(pair, '0, 0, cycle, 1'b1);
  if (first_reads != 1) fail($sformatf("%0d device reads for one load", first_reads));
  if (corner_trace_count[pair] != load_index) begin
    fail($sformatf("%0d records committed, expected %0d", corner_trace_count[pair], load_index));
  end

  // Event with the load address, no token, no fence
  pop_records(pair, records, lost);
  if (records.size() != 1 || lost != 0) begin
    fail($sformatf("pair %0d: %0d records and %0d lost, expected one", pair, records.size(), lost));
  end else begin
    corner_check_record(pair, records[0], EVT_LOAD_ERROR, 0, 0, 0, load_addr, "load error");
  end
  expected = '{default: 0};
  expected[EVT_LOAD_ERROR] = 1;
  corner_expect_counters(pair, expected);
  corner_expect_bucket(pair, CORNER_FULL_BUCKET, "after a device load error");

  // Rerun: one new read of the load, answered normally
  corner_pair_reset(pair);
  corner_wait_run(pair);
  wait_programs();
  rerun       = corner_runs[pair][1].released;
  rerun_reads = corner_count_reads(pair, '0, rerun, cycle, 1'b1);
  if (rerun_reads != 1) fail($sformatf("%0d device reads in the rerun", rerun_reads));
  if (corner_load_rsp[pair].size() != 2 || corner_load_rsp[pair][1].error !== 1'b0) begin
    fail("rerun load not answered once without error");
  end
  corner_expect_counters(pair, expected);
  reg_expect(pair_reg(pair, PAIR_STATUS), STATUS_RUNNING);
  corner_check_others(pair, 1'b1);
endtask

// ============================================================================
// test_review_r1_clean_store.svh : clean store right after a mismatching record
// ============================================================================

task automatic test_review_r1_clean_store();
  mln_tb_program                program_h;
  int unsigned                  pair;
  logic            [ADDR_W-1:0] code;
  logic            [ADDR_W-1:0] victim_store;
  int unsigned                  fault_index;
  longint unsigned              rerun;
  int unsigned                  run_traces;
  int unsigned                  first_writes;
  int unsigned                  rerun_writes;
  bit                           store_taken;
  tb_record_t                   records      [        $];
  int unsigned                  lost;
  int unsigned                  expected     [EVT_TYPES];

  pair         = rng.below(NUM_PAIRS);
  code         = corner_line(2, rng.range(0, 120));
  victim_store = CORNER_DATA_BASE + 40'h1000 + ADDR_W'(8 * rng.below(64));

  // Register write I, then store J in the next record
  program_h    = corner_program("r1_clean_store");
  corner_words(program_h, code, 0, 8);
  corner_words(program_h, code, 0, 6);
  fault_index = program_h.size();
  corner_alu(program_h, code + 48);
  corner_store(program_h, code + 56, victim_store, corner_hash(64'(victim_store)));
  corner_words(program_h, code, 0, 8);

  randomize_traffic();
  core_gap_percent = 0;
  corner_background(pair, program_h, 1'b1);
  shadow_fault[pair] = fault_on_record(FAULT_RETIRE_VALUE, fault_index, 64'h1);
  corner_start();

  wait_programs();

  if (!shadow_fault[pair].fired) fail("shadow fault never applied");
  if (corner_runs[pair].size() != 2) begin
    fail($sformatf("pair %0d released %0d times, expected two", pair, corner_runs[pair].size()));
    return;
  end
  rerun = corner_runs[pair][1].released;

  // J reached the block in the first run, was never written, and nothing
  // after I was committed
  store_taken = 1'b0;
  for (int i = 0; i < corner_data_log[pair].size(); i++) begin
    corner_access_t access;
    access = corner_data_log[pair][i];
    if (access.cycle < rerun && access.addr == victim_store) store_taken = 1'b1;
  end
  if (!store_taken) fail("store after the mismatching record not accepted in the first run");
  first_writes = corner_count_writes(pair, 0, rerun);
  rerun_writes = corner_count_writes(pair, rerun, cycle);
  if (first_writes != 0) fail($sformatf("%0d stores written in the first run", first_writes));
  if (rerun_writes != 1) fail($sformatf("%0d stores written in the rerun", rerun_writes));
  run_traces = corner_runs[pair][1].traces - corner_runs[pair][0].traces;
  if (run_traces != fault_index) begin
    fail($sformatf("first run committed %0d records, expected %0d", run_traces, fault_index));
  end

  // One retire-channel mismatch
  pop_records(pair, records, lost);
  if (records.size() != 1 || lost != 0) begin
    fail($sformatf("pair %0d: %0d records and %0d lost, expected one", pair, records.size(), lost));
  end else begin
    corner_check_record(pair, records[0], EVT_MISMATCH, 8'b100, 0, 0, '0, "mismatch");
  end
  expected = '{default: 0};
  expected[EVT_MISMATCH] = 1;
  corner_expect_counters(pair, expected);
  reg_expect(pair_reg(pair, PAIR_STATUS), STATUS_RUNNING);
  corner_check_others(pair, 1'b1);
endtask

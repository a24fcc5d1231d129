// ============================================================================
// test_rbreview_s3_reset_state.svh : rollback soon after a block or pair reset
// ============================================================================

task automatic test_rbreview_s3_reset_state();
  mln_tb_program                program_first;
  mln_tb_program                program_second;
  int unsigned                  pair;
  logic            [ADDR_W-1:0] code_first;
  logic            [ADDR_W-1:0] code_second;
  int unsigned                  early_fault;
  bit              [      63:0] expected_state[GOLDEN_WORDS];
  rbreview_event_t              events        [$];
  int unsigned                  counts        [EVT_TYPES];

  pair        = rng.below(NUM_PAIRS);
  code_first  = corner_line(4, rng.range(0, 60));
  code_second = corner_line(5, rng.range(64, 120));
  early_fault = rng.range(2, 5);

  // Two programs with their own boot addresses
  program_first = corner_program("rbreview_s3_first");
  corner_loop(program_first, code_first, 60);
  program_second = corner_program("rbreview_s3_second");
  corner_words(program_second, code_second, 1, 7);
  corner_loop(program_second, code_second, 40);

  randomize_traffic();
  shadow_fault[pair] = fault_on_record(FAULT_RETIRE_VALUE, 0, RBREVIEW_VALUE_FLIP);
  rbreview_start(pair, program_first, 1'b1);
  counts = '{default: 0};
  events.push_back(rbreview_event(EVT_MISMATCH, 8'b100));

  // Mismatch on the first record after the block reset
  rbreview_wait_runs(pair, 2);
  rbreview_check_reset_restore(pair, program_first.records[0].pc, "after the block reset");
  rbreview_log_state(program_first, 0, boot_addr[pair], expected_state);
  rbreview_check_restore(pair, 0, expected_state, "rollback after the block reset");
  rbreview_check_first_fetch(pair, boot_addr[pair], "after the first rollback");
  rbreview_expect_records(pair, events, "after the first rollback");
  counts[EVT_MISMATCH]++;

  // Second program from its own boot address after a pair reset in mid-run
  corner_wait_retired(pair, program_first.size() / 2);
  pair_program[pair] = program_second;
  rbreview_pair_reset(pair);
  wait_cycles(4);
  shadow_fault[pair] = fault_on_record(FAULT_RETIRE_VALUE, 0, RBREVIEW_VALUE_FLIP);
  rbreview_wait_runs(pair, 4);
  rbreview_check_reset_restore(pair, program_second.records[0].pc, "after the pair reset");
  rbreview_log_state(program_second, 0, boot_addr[pair], expected_state);
  if (boot_addr[pair] != program_second.records[0].pc) fail("boot address not the second one");
  rbreview_check_restore(pair, 1, expected_state, "rollback after the pair reset");
  rbreview_check_first_fetch(pair, boot_addr[pair], "after the second rollback");
  rbreview_expect_records(pair, events, "after the second rollback");
  counts[EVT_MISMATCH]++;

  // A few records in after another pair reset
  corner_wait_retired(pair, program_second.size() / 2);
  rbreview_pair_reset(pair);
  wait_cycles(4);
  shadow_fault[pair] = fault_on_record(FAULT_RETIRE_VALUE, early_fault, RBREVIEW_VALUE_FLIP);
  rbreview_wait_runs(pair, 6);
  rbreview_log_state(program_second, early_fault, boot_addr[pair], expected_state);
  rbreview_check_restore(pair, 2, expected_state, "rollback a few records after the pair reset");
  rbreview_expect_records(pair, events, "after the third rollback");
  counts[EVT_MISMATCH]++;

  wait_programs();
  if (rbreview_restores[pair].size() != 3) begin
    fail($sformatf("%0d restores, expected three", rbreview_restores[pair].size()));
  end
  rbreview_expect_counters(pair, counts);
  rbreview_expect_status(pair, PAIR_RUN, 0, "at the end");
  corner_check_others(pair, 1'b1);
endtask

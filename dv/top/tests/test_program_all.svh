// ============================================================================
// test_program_all.svh : the four programs on the four pairs at once
// ============================================================================

task automatic test_program_all();
  int unsigned rotation;
  rotation = rng.below(NUM_PROGRAMS);

  randomize_traffic();
  assign_all_programs(rotation);

  block_reset();
  first_access_after_block_reset();
  for (int p = 0; p < NUM_PAIRS; p++) reg_expect(pair_reg(p, PAIR_STATUS), STATUS_AFTER_RESET);

  wait_programs();

  for (int p = 0; p < NUM_PAIRS; p++) check_no_events(p);
endtask

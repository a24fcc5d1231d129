// ============================================================================
// test_program_pair0.svh : one program on pair 0, the others idle
// ============================================================================

task automatic test_program_pair0();
  string name;
  if (!$value$plusargs("PROGRAM=%s", name)) name = program_name(0);

  randomize_traffic();
  for (int p = 0; p < NUM_PAIRS; p++) assign_program(p, "");
  assign_program(0, name);

  block_reset();
  first_access_after_block_reset();
  for (int p = 0; p < NUM_PAIRS; p++) reg_expect(pair_reg(p, PAIR_STATUS), STATUS_AFTER_RESET);
  check_reset_registers();

  wait_programs();

  for (int p = 0; p < NUM_PAIRS; p++) check_no_events(p);
endtask

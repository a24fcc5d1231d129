// ============================================================================
// test_reset_block.svh : block reset in mid-traffic, then a full rerun
// ============================================================================

task automatic test_reset_block();
  randomize_traffic();
  assign_all_programs(rng.below(NUM_PROGRAMS));

  block_reset();
  first_access_after_block_reset(1'b1);

  // Reset while every pair fetches, stores and fills
  wait_cycles(rng.range(3000, 9000));
  for (int p = 0; p < NUM_PAIRS; p++) begin
    if (core_retired[p][ROLE_MAIN] == 0 || core_finished[p][ROLE_MAIN]) begin
      fail($sformatf(
           "pair %0d not in mid-program at the reset (%0d retired)", p, core_retired[p][ROLE_MAIN]
           ));
    end
  end
  block_reset(rng.range(3, 12));

  // First cycle out of reset, then the reset values
  first_access_after_block_reset(1'b1);
  for (int p = 0; p < NUM_PAIRS; p++) reg_expect(pair_reg(p, PAIR_STATUS), STATUS_AFTER_RESET);
  check_reset_registers();

  wait_programs();

  for (int p = 0; p < NUM_PAIRS; p++) begin
    check_no_events(p);
    if (pair_ref[p].releases != 2) begin
      fail($sformatf("pair %0d released %0d times", p, pair_ref[p].releases));
    end
  end
endtask

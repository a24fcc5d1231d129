// ============================================================================
// test_compare_idle_payload.svh : programs with noise under every low valid
// ============================================================================

// Both cores of every pair put different random values on each field of a
// channel whose valid is low, in RUN and in reset. Only the planned faults
// may mismatch, and a software pair reset of one pair must change nothing
// for the others.
task automatic test_compare_idle_payload();
  // verilog_format: off
  localparam int unsigned FAULTS_PER_PAIR = 3;
  // verilog_format: on
  int unsigned fault_pair;
  int unsigned reset_pair;
  int unsigned popped;

  randomize_traffic();
  assign_all_programs(rng.below(NUM_PROGRAMS));
  clear_fault_plans();
  fault_pair = rng.below(NUM_PAIRS);
  reset_pair = (fault_pair + 1 + rng.below(NUM_PAIRS - 1)) % NUM_PAIRS;
  if (ROLLBACK_EN) begin
    for (int p = 0; p < NUM_PAIRS; p++) begin
      plan_random_faults(p, FAULTS_PER_PAIR, RETRY_WINDOW_RESET, 600,
                         pair_program[p].size() / FAULTS_PER_PAIR);
    end
  end else begin
    plan_fault(fault_pair, FAULT_FIELDS[rng.below(7)], pair_program[fault_pair].size() / 2);
  end
  set_idle_noise(1'b1);
  records_monitor_start();
  block_reset();
  first_access_after_block_reset();

  fork
    wait_programs();
    begin
      corner_wait_retired(reset_pair, pair_program[reset_pair].size() / 4);
      reg_write(pair_reg(reset_pair, PAIR_CTRL), CTRL_RESET);
    end
  join

  for (int p = 0; p < NUM_PAIRS; p++) drain_records(p, popped);
  read_all_counters();
  for (int p = 0; p < NUM_PAIRS; p++) begin
    int unsigned count;
    $display("pair %0d %s: %0d faults fired, %0d mismatches, %0d fences, %0d releases", p,
             pair_program[p].name, faults_fired[p], lockstep_mismatches[p].size(),
             lockstep_fences[p], lockstep_releases[p]);
    read_counter(p, EVT_MISMATCH, count);
    if (count != faults_fired[p] || lockstep_mismatches[p].size() != faults_fired[p]) begin
      fail($sformatf("pair %0d: %0d faults fired, %0d mismatch events, %0d in the reference", p,
                     faults_fired[p], count, lockstep_mismatches[p].size()));
    end
    if (lockstep_fences[p] != faults_fired[p] + (p == reset_pair)) begin
      fail($sformatf("pair %0d: %0d fences for %0d faults", p, lockstep_fences[p],
                     faults_fired[p]));
    end
    if (ROLLBACK_EN) expect_recovery(p, faults_fired[p], faults_fired[p]);
  end
  if (faults_fired[fault_pair] == 0) fail($sformatf("pair %0d: no fault fired", fault_pair));
  expect_reference_clean(4 * 10);
  set_idle_noise(1'b0);
endtask

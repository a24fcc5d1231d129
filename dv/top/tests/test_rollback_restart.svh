// ============================================================================
// test_rollback_restart.svh : worst mismatch-to-restart time against 120 cycles
// ============================================================================

localparam int unsigned RESTART_TARGET      = 120;
localparam int unsigned RESTART_FAULTS      = 14;
localparam int unsigned RESTART_SAMPLES_MIN = 40;

// Four programs, many faults per pair on every channel, on plain L2 timing
// or with the random backpressure of the program tests. The figure leaves
// out the drain cycles spent waiting on the bus, so restarts with and
// without reads and writes in flight must both occur, and under
// backpressure also restarts whose verified stores wait for AW or W.
task automatic test_target_restart_120(bit backpressure = 1'b0);
  int unsigned busy;
  int unsigned idle;
  int unsigned stores;
  int unsigned over;
  int unsigned fired;
  tb_flip_log  no_flips;

  no_flips = new();
  if (backpressure) randomize_traffic();
  else quiet_traffic();
  assign_all_programs(rng.below(NUM_PROGRAMS));
  clear_fault_plans();
  restart_log.delete();
  restart_worst        = 0;
  restart_worst_issued = 0;
  for (int p = 0; p < NUM_PAIRS; p++) begin
    plan_random_faults(p, RESTART_FAULTS, RETRY_WINDOW_RESET, 300,
                       pair_program[p].size() / RESTART_FAULTS);
  end

  block_reset();
  first_access_after_block_reset();
  wait_programs();

  busy   = 0;
  idle   = 0;
  stores = 0;
  over   = 0;
  fired  = 0;
  foreach (restart_log[i]) begin
    if (restart_log[i].bus_wait > 0) busy++;
    else idle++;
    if (restart_log[i].store_wait > 0) stores++;
    if (restart_log[i].figure > RESTART_TARGET) over++;
  end
  for (int p = 0; p < NUM_PAIRS; p++) begin
    fired += faults_fired[p];
    check_rollback_events(p, no_flips);
  end
  foreach (FAULT_FIELDS[k]) begin
    $display("faults on %s: %0d", FAULT_FIELDS[k].name(), fault_fields_fired[FAULT_FIELDS[k]]);
    if (fault_fields_fired[FAULT_FIELDS[k]] == 0) begin
      fail($sformatf("no fault on %s", FAULT_FIELDS[k].name()));
    end
  end

  $display("%0d restarts, %0d with bus traffic in the drain, %0d without, %0d over %0d cycles",
           restart_log.size(), busy, idle, over, RESTART_TARGET);
  $display("%0d restarts with verified stores waiting for the write channel", stores);
  $display("restart worst %0d cycles, %0d counting the waits of verified stores", restart_worst,
           restart_worst_issued);
  if (restart_log.size() != fired || restart_log.size() < RESTART_SAMPLES_MIN) begin
    fail($sformatf("%0d restarts measured for %0d faults, at least %0d needed", restart_log.size(),
                   fired, RESTART_SAMPLES_MIN));
  end
  if (busy == 0 || idle == 0) fail("restarts not measured both with and without bus traffic");
  if (backpressure && stores == 0) fail("no restart with a verified store waiting to be written");
  if (restart_worst > RESTART_TARGET) begin
    fail($sformatf("restart took %0d cycles, target %0d", restart_worst, RESTART_TARGET));
  end
  // The drain waits of verified stores that no AXI transfer holds yet are
  // counted in with RESTART_COUNT_STORES
  if ($test$plusargs("RESTART_COUNT_STORES") && restart_worst_issued > RESTART_TARGET) begin
    fail($sformatf("restart took %0d cycles with the waits of verified stores, target %0d",
                   restart_worst_issued, RESTART_TARGET));
  end
endtask

// ============================================================================
// test_rollback_programs.svh : programs under random shadow faults
// ============================================================================

localparam int unsigned ROLLBACK_FAULTS_PER_PAIR = 8;
localparam int unsigned ROLLBACK_FIRED_MIN       = 4;

// Event counts of a pair that rolled back once per fired fault, with or
// without cache flips, and the records that go with them
task automatic check_rollback_events(int unsigned pair, tb_flip_log log);
  int unsigned counts[EVT_TYPES];
  tb_record_t  records[$];
  int unsigned lost;
  int unsigned total;

  for (int k = 1; k < EVT_TYPES; k++) read_counter(pair, mln_event_e'(k), counts[k]);

  if (counts[EVT_MISMATCH] != faults_fired[pair]) begin
    fail($sformatf("pair %0d: %0d mismatch events for %0d faults", pair, counts[EVT_MISMATCH],
                   faults_fired[pair]));
  end
  if (counts[EVT_DATA_SINGLE] > CACHE_WAYS * log.ops[pair][FLIP_SINGLE] ||
      counts[EVT_DATA_DOUBLE] > CACHE_WAYS * log.ops[pair][FLIP_DOUBLE] ||
      counts[EVT_TAG_PARITY] > CACHE_WAYS * log.ops[pair][FLIP_TAG]) begin
    fail($sformatf(
         "pair %0d: %0d single, %0d double, %0d tag events from %0d, %0d, %0d flips",
         pair,
         counts[EVT_DATA_SINGLE],
         counts[EVT_DATA_DOUBLE],
         counts[EVT_TAG_PARITY],
         log.ops[pair][FLIP_SINGLE],
         log.ops[pair][FLIP_DOUBLE],
         log.ops[pair][FLIP_TAG]
         ));
  end
  // The scrubber of the full build may find a flipped word before a fetch does
  if (counts[EVT_SCRUB_DATA] > CACHE_WAYS * (log.ops[pair][FLIP_SINGLE] +
                                             log.ops[pair][FLIP_DOUBLE]) ||
      counts[EVT_SCRUB_TAG] > CACHE_WAYS * log.ops[pair][FLIP_TAG]) begin
    fail($sformatf("pair %0d: %0d scrub data and %0d scrub tag events from %0d data and %0d tag flips",
                   pair, counts[EVT_SCRUB_DATA], counts[EVT_SCRUB_TAG],
                   log.ops[pair][FLIP_SINGLE] + log.ops[pair][FLIP_DOUBLE], log.ops[pair][FLIP_TAG]));
  end
  for (int k = int'(EVT_FILL_ERROR); k < EVT_TYPES; k++) begin
    mln_event_e kind;
    kind = mln_event_e'(k);
    if (!(kind inside {EVT_MISMATCH, EVT_SCRUB_DATA, EVT_SCRUB_TAG}) && counts[k] != 0) begin
      fail($sformatf("pair %0d: %0d events of type %s", pair, counts[k], kind.name()));
    end
  end

  pop_records(pair, records, lost);
  total = counts[EVT_MISMATCH] + counts[EVT_DATA_SINGLE] + counts[EVT_DATA_DOUBLE] +
      counts[EVT_TAG_PARITY] + counts[EVT_SCRUB_DATA] + counts[EVT_SCRUB_TAG];
  if (records.size() + lost != total) begin
    fail($sformatf(
         "pair %0d: %0d records and %0d lost for %0d events", pair, records.size(), lost, total));
  end
  foreach (records[i]) begin
    if (32'(records[i].pair) != pair) fail($sformatf("pair %0d: record of pair %0d", pair,
                                                     records[i].pair));
    if (records[i].kind == EVT_MISMATCH && (records[i].syndrome == '0 ||
                                            records[i].syndrome[7:3] != '0)) begin
      fail($sformatf("pair %0d: mismatch record with channels %b", pair, records[i].syndrome));
    end
  end

  reg_expect(pair_reg(pair, PAIR_STATUS), 32'(PAIR_RUN), 32'h7);
  expect_recovery(pair, faults_fired[pair], faults_fired[pair]);
  if (pair_ref[pair].rollbacks != faults_fired[pair] ||
      pair_ref[pair].releases != faults_fired[pair] + 1) begin
    fail($sformatf(
         "pair %0d: %0d faults, %0d rollbacks, %0d releases",
         pair,
         faults_fired[pair],
         pair_ref[pair].rollbacks,
         pair_ref[pair].releases
         ));
  end
endtask

// The first fault of a program with device loads hits the record of one of
// them, after its read, so that the replay slot must answer the replay
function automatic void plan_device_load_fault(int unsigned pair);
  int unsigned   loads[$];
  mln_tb_fault_t fault;
  for (int unsigned i = 0; i < pair_program[pair].size() / 3; i++) begin
    if (pair_program[pair].is_device_load(i, device_base, device_mask)) loads.push_back(i);
  end
  if (loads.size() == 0) return;
  fault = fault_on_record(rng.chance(50) ? FAULT_RETIRE_VALUE : FAULT_RETIRE_PC,
                          loads[rng.below(loads.size())], 64'h1 << rng.below(64));
  fault.absolute = 1'b1;

  // Keep the random plan's first group clear of the retry window
  if (fault_plan[pair].size() > 0) fault_plan[pair][0].record += 2 * RETRY_WINDOW_RESET + 16;
  fault_plan[pair].push_front(fault);
endfunction

task automatic run_rollback_programs(bit flips);
  tb_flip_log  log;
  bit          stop_flips;
  int unsigned fired;

  log = new();
  randomize_traffic();
  assign_all_programs(rng.below(NUM_PROGRAMS));
  clear_fault_plans();
  for (int p = 0; p < NUM_PAIRS; p++) begin
    plan_random_faults(p, ROLLBACK_FAULTS_PER_PAIR, RETRY_WINDOW_RESET, 600,
                       pair_program[p].size() / ROLLBACK_FAULTS_PER_PAIR);
    plan_device_load_fault(p);
  end

  block_reset();
  first_access_after_block_reset();

  // Flips as in the bit flip test, spaced so that refetches never empty a bucket
  stop_flips = 1'b0;
  fork
    begin
      wait_programs();
      stop_flips = 1'b1;
    end
    while (flips && !stop_flips) begin
      int unsigned gap;
      gap = rng.range(1500, 3000);
      for (int k = 0; k < gap && !stop_flips; k++) @(posedge clk);
      if (!stop_flips) flip_one(log);
    end
  join

  fired = 0;
  for (int p = 0; p < NUM_PAIRS; p++) begin
    $display("pair %0d %s: %0d faults fired, %0d left, %0d rollbacks, %0d loads replayed", p,
             pair_program[p].name, faults_fired[p], fault_plan[p].size() + shadow_fault[p].armed,
             pair_ref[p].rollbacks, pair_ref[p].replays);
    if (faults_fired[p] < ROLLBACK_FIRED_MIN) begin
      fail($sformatf("pair %0d: only %0d faults fired", p, faults_fired[p]));
    end
    fired += faults_fired[p];
    check_rollback_events(p, log);
    if (pair_program[p].name == "device_regs" && pair_ref[p].replays == 0) begin
      fail($sformatf("pair %0d: no device load replayed", p));
    end
  end
  foreach (FAULT_FIELDS[k]) begin
    $display("faults on %s: %0d", FAULT_FIELDS[k].name(), fault_fields_fired[FAULT_FIELDS[k]]);
  end
  if (flips && log.count < 4) fail($sformatf("only %0d flips were made", log.count));
  $display("%0d faults, %0d restarts measured", fired, restart_log.size());
  if (restart_log.size() != fired) begin
    fail($sformatf("%0d restarts measured for %0d faults", restart_log.size(), fired));
  end
  $display("restart worst %0d cycles", restart_worst);
endtask

task automatic test_rollback_programs();
  run_rollback_programs(1'b0);
endtask

task automatic test_rollback_programs_bitflip();
  run_rollback_programs(1'b1);
endtask

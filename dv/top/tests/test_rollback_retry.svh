// ============================================================================
// test_rollback_retry.svh : retry limit, HELD and the retry window
// ============================================================================

localparam int unsigned RETRY_SMALL_WINDOW = 8;
localparam int unsigned HELD_WATCH_CYCLES  = 400;

// ============================================================================
// Helpers
// ============================================================================

function automatic int unsigned retry_count_of(logic [31:0] status);
  return 32'(status[5:4]);
endfunction

// Waits for the main core of the pair to leave reset and reads PAIR_STATUS
// with the setup phase in that first RUN cycle
task automatic status_at_release(int unsigned pair, output logic [31:0] status,
                                 input int unsigned limit = 20_000);
  logic            slverr;
  longint unsigned start;
  start = cycle;
  do @(negedge clk); while (dcls_core[pair][ROLE_MAIN].rst_n !== 1'b1 && cycle < start + limit);
  if (dcls_core[pair][ROLE_MAIN].rst_n !== 1'b1) begin
    fail($sformatf("pair %0d: not released within %0d cycles", pair, limit));
    status = '0;
    return;
  end
  u_apb.read(pair_reg(pair, PAIR_STATUS), status, slverr, 1'b1);
  if (slverr !== 1'b0) fail($sformatf("pair %0d: PAIR_STATUS read with PSLVERR", pair));
endtask

// Waits for the next release of the pair, so that the caller sees the
// fence of the next mismatch
task automatic wait_fence(int unsigned pair, int unsigned limit = 200_000);
  longint unsigned start;
  start = cycle;
  do @(negedge clk); while (dcls_core[pair][ROLE_MAIN].rst_n === 1'b1 && cycle < start + limit);
  if (dcls_core[pair][ROLE_MAIN].rst_n === 1'b1) begin
    fail($sformatf("pair %0d: no fence within %0d cycles", pair, limit));
  end
endtask

// HELD with both cores in reset and the fatal interrupt raised, for a while
task automatic expect_held(int unsigned pair);
  logic [31:0] status;
  wait_pair_state(pair, PAIR_HELD);
  wait_cycles(2);
  reg_read(pair_reg(pair, PAIR_STATUS), status);
  if (status[2:0] != 3'(PAIR_HELD) || status[18] !== 1'b1 || irq_fatal[pair] !== 1'b1) begin
    fail($sformatf("pair %0d: PAIR_STATUS %h, irq_fatal %b in HELD", pair, status, irq_fatal[pair]));
  end
  repeat (HELD_WATCH_CYCLES) begin
    @(posedge clk);
    if (dcls_core[pair][ROLE_MAIN].rst_n !== 1'b0 || dcls_core[pair][ROLE_SHADOW].rst_n !== 1'b0 ||
        irq_fatal[pair] !== 1'b1) begin
      fail($sformatf("pair %0d left HELD without a pair reset", pair));
      break;
    end
  end
endtask

// Records of the pair in order against the expected event kinds
task automatic expect_records(int unsigned pair, mln_event_e kinds[$]);
  tb_record_t  records[$];
  int unsigned lost;
  pop_records(pair, records, lost);
  if (records.size() + lost != kinds.size()) begin
    fail($sformatf("pair %0d: %0d records and %0d lost, expected %0d events", pair, records.size(),
                   lost, kinds.size()));
  end
  foreach (records[i]) begin
    if (i < kinds.size() && records[i].kind != kinds[i]) begin
      fail($sformatf("pair %0d: record %0d is %s, expected %s", pair, i, records[i].kind.name(),
                     kinds[i].name()));
    end
  end
endtask

// Software pair reset out of HELD, then a clean run from the start
task automatic recover_from_held(int unsigned pair);
  logic [31:0] status;
  reg_write(pair_reg(pair, PAIR_CTRL), CTRL_RESET);
  status_at_release(pair, status);
  if (status !== STATUS_RUNNING) begin
    fail($sformatf("pair %0d: PAIR_STATUS %h in the first cycle after the pair reset", pair, status));
  end
endtask

// ============================================================================
// Four consecutive mismatches
// ============================================================================

// The same instruction fails four times, each before K instructions commit.
// Fetch and retire faults fire within a few cycles of the release.
task automatic test_rollback_retry_limit();
  localparam mln_tb_fault_e QUICK_FIELDS[5] = '{
      FAULT_FETCH_ADDR,
      FAULT_RETIRE_PC,
      FAULT_RETIRE_NEXT_PC,
      FAULT_RETIRE_VALUE,
      FAULT_RETIRE_DROP
  };
  int unsigned pair;
  logic [31:0] status;
  int unsigned counts[EVT_TYPES];

  pair = rng.below(NUM_PAIRS);
  randomize_traffic();
  assign_all_programs(rng.below(NUM_PROGRAMS));
  clear_fault_plans();
  fatal_ok[pair] = 1'b1;
  plan_fault(pair, QUICK_FIELDS[rng.below(5)], rng.range(500, pair_program[pair].size() / 3));
  repeat (RETRY_LIMIT) plan_fault(pair, QUICK_FIELDS[rng.below(5)], 0);
  $display("pair %0d runs %s with four faults on one instruction", pair, pair_program[pair].name);

  block_reset();
  first_access_after_block_reset();

  // Retry count after each of the three rollbacks
  status_at_release(pair, status);
  for (int unsigned k = 1; k <= RETRY_LIMIT; k++) begin
    wait_fence(pair);
    status_at_release(pair, status);
    if (status[2:0] != 3'(PAIR_RUN) || retry_count_of(status) != k) begin
      fail($sformatf("pair %0d: PAIR_STATUS %h after rollback %0d, expected RUN with retry count %0d",
                     pair, status, k, k));
    end
  end

  // Fourth mismatch
  expect_held(pair);
  if (faults_fired[pair] != RETRY_LIMIT + 1) begin
    fail($sformatf("pair %0d: %0d faults fired before HELD", pair, faults_fired[pair]));
  end
  for (int k = 1; k < EVT_TYPES; k++) read_counter(pair, mln_event_e'(k), counts[k]);
  if (counts[EVT_MISMATCH] != RETRY_LIMIT + 1 || counts[EVT_HELD] != 1) begin
    fail($sformatf("pair %0d: %0d mismatch and %0d held events", pair, counts[EVT_MISMATCH],
                   counts[EVT_HELD]));
  end
  expect_records(pair, '{EVT_MISMATCH, EVT_MISMATCH, EVT_MISMATCH, EVT_MISMATCH, EVT_HELD});

  // The others ran on while the pair was held
  for (int p = 0; p < NUM_PAIRS; p++) begin
    if (p != pair && core_retired[p][ROLE_MAIN] == 0) begin
      fail($sformatf("pair %0d retired nothing while pair %0d was held", p, pair));
    end
  end

  recover_from_held(pair);
  wait_programs();

  for (int p = 0; p < NUM_PAIRS; p++) begin
    if (p != pair) begin
      check_no_events(p);
      if (pair_ref[p].releases != 1) fail($sformatf("pair %0d released %0d times", p,
                                                    pair_ref[p].releases));
    end
  end
  if (pair_ref[pair].rollbacks != RETRY_LIMIT || pair_ref[pair].releases != RETRY_LIMIT + 2) begin
    fail($sformatf("pair %0d: %0d rollbacks and %0d releases", pair, pair_ref[pair].rollbacks,
                   pair_ref[pair].releases));
  end
  reg_expect(pair_reg(pair, PAIR_STATUS), STATUS_RUNNING);
  expect_recovery(pair, RETRY_LIMIT, RETRY_LIMIT);
endtask

// ============================================================================
// Retry window
// ============================================================================

// With K small, retire faults spaced exactly K records apart keep the retry
// count at 1, because K instructions commit between them. Spaced K - 1
// apart, the count climbs to 3 and the fourth mismatch holds the pair.
task automatic test_rollback_retry_window();
  localparam int unsigned WIDE_FAULTS = 5;
  localparam mln_tb_fault_e RETIRE_FIELDS[4] = '{
      FAULT_RETIRE_PC,
      FAULT_RETIRE_NEXT_PC,
      FAULT_RETIRE_VALUE,
      FAULT_RETIRE_DROP
  };
  int unsigned pair;
  logic [31:0] status;
  int unsigned expected[$];
  int unsigned counts[EVT_TYPES];
  mln_event_e  kinds[$];

  pair = rng.below(NUM_PAIRS);
  randomize_traffic();
  assign_all_programs(rng.below(NUM_PROGRAMS));
  clear_fault_plans();
  fatal_ok[pair] = 1'b1;

  // K apart, then K - 1 apart
  plan_fault(pair, RETIRE_FIELDS[rng.below(4)], rng.range(300, pair_program[pair].size() / 4));
  expected.push_back(1);
  repeat (WIDE_FAULTS - 1) begin
    plan_fault(pair, RETIRE_FIELDS[rng.below(4)], RETRY_SMALL_WINDOW);
    expected.push_back(1);
  end
  plan_fault(pair, RETIRE_FIELDS[rng.below(4)], 4 * RETRY_SMALL_WINDOW);
  expected.push_back(1);
  for (int unsigned k = 2; k <= RETRY_LIMIT + 1; k++) begin
    plan_fault(pair, RETIRE_FIELDS[rng.below(4)], RETRY_SMALL_WINDOW - 1);
    if (k <= RETRY_LIMIT) expected.push_back(k);
  end
  $display("pair %0d runs %s, K = %0d", pair, pair_program[pair].name, RETRY_SMALL_WINDOW);

  block_reset();
  first_access_after_block_reset();
  reg_write(REG_RETRY_WINDOW, RETRY_SMALL_WINDOW);
  reg_expect(REG_RETRY_WINDOW, RETRY_SMALL_WINDOW);

  status_at_release(pair, status);
  foreach (expected[i]) begin
    wait_fence(pair);
    status_at_release(pair, status);
    if (status[2:0] != 3'(PAIR_RUN) || retry_count_of(status) != expected[i]) begin
      fail($sformatf("pair %0d: PAIR_STATUS %h after rollback %0d, expected retry count %0d",
                     pair, status, i + 1, expected[i]));
    end
  end

  expect_held(pair);
  for (int k = 1; k < EVT_TYPES; k++) read_counter(pair, mln_event_e'(k), counts[k]);
  if (counts[EVT_MISMATCH] != expected.size() + 1 || counts[EVT_HELD] != 1) begin
    fail($sformatf("pair %0d: %0d mismatch and %0d held events, expected %0d and 1", pair,
                   counts[EVT_MISMATCH], counts[EVT_HELD], expected.size() + 1));
  end
  repeat (expected.size() + 1) kinds.push_back(EVT_MISMATCH);
  kinds.push_back(EVT_HELD);
  expect_records(pair, kinds);

  recover_from_held(pair);
  wait_programs();
  for (int p = 0; p < NUM_PAIRS; p++) if (p != pair) check_no_events(p);
  if (pair_ref[pair].rollbacks != expected.size()) begin
    fail($sformatf("pair %0d: %0d rollbacks, expected %0d", pair, pair_ref[pair].rollbacks,
                   expected.size()));
  end
  expect_recovery(pair, expected.size(), expected.size());
endtask

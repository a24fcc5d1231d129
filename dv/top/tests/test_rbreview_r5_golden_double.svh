// ============================================================================
// test_rbreview_r5_golden_double.svh : golden double-bit error cuts the restore
// ============================================================================

task automatic test_rbreview_r5_golden_double();
  mln_tb_program                program_h;
  int unsigned                  pair;
  logic            [ADDR_W-1:0] code;
  int unsigned                  first_fault;
  int unsigned                  second_fault;
  int unsigned                  target;
  int unsigned                  position[2];
  bit              [      63:0] expected_state[GOLDEN_WORDS];
  rbreview_event_t              events        [$];
  int unsigned                  counts        [EVT_TYPES];

  pair         = rng.below(NUM_PAIRS);
  code         = corner_line(2, rng.range(0, 100));
  first_fault  = rng.range(100, 140);
  second_fault = rng.range(40, 70);
  target       = int'(RESTORE_CSR_BASE) + rng.range(4, 12);
  position[0]  = rng.below(ECC_CODE_W);
  position[1]  = (position[0] + rng.range(1, ECC_CODE_W - 1)) % ECC_CODE_W;

  program_h = corner_program("rbreview_r5");
  corner_loop(program_h, code, 40);

  randomize_traffic();
  fatal_ok[pair]     = 1'b1;
  shadow_fault[pair] = fault_on_record(FAULT_RETIRE_VALUE, first_fault, RBREVIEW_VALUE_FLIP);
  rbreview_start(pair, program_h, 1'b1);

  // Two bits of one CSR slot word flipped as the restore starts
  rbreview_wait_restore(pair, 0);
  if (rbreview_restores[pair].size() == 0) return;
  rbreview_flip(pair, target, position[0]);
  rbreview_flip(pair, target, position[1]);

  // HELD, cores kept in reset, no final restore word
  wait_cycles(600);
  if (corner_runs[pair].size() != 1 || dcls_core[pair][ROLE_MAIN].rst_n !== 1'b0 ||
      dcls_core[pair][ROLE_SHADOW].rst_n !== 1'b0) begin
    fail($sformatf("pair %0d left reset after a golden double-bit error", pair));
  end
  if (rbreview_restores[pair][0].complete || rbreview_restores[pair][0].words != target ||
      !rbreview_restores[pair][0].ordered) begin
    fail($sformatf("restore cut at word %0d sent %0d words, ordered %b, final word %b", target,
                   rbreview_restores[pair][0].words, rbreview_restores[pair][0].ordered,
                   rbreview_restores[pair][0].complete));
  end
  if (irq_fatal[pair] !== 1'b1) fail("irq_fatal low in HELD");
  rbreview_expect_status(pair, PAIR_HELD, 0, "after the double-bit error");
  events.push_back(rbreview_event(EVT_MISMATCH, 8'b100));
  events.push_back(rbreview_event(EVT_GOLDEN_DOUBLE, -1, target));
  events.push_back(rbreview_event(EVT_HELD));
  rbreview_expect_records(pair, events, "after the double-bit error");
  counts                    = '{default: 0};
  counts[EVT_MISMATCH]      = 1;
  counts[EVT_GOLDEN_DOUBLE] = 1;
  counts[EVT_HELD]          = 1;
  rbreview_expect_counters(pair, counts);

  // Software pair reset: both cores start at the boot address
  shadow_fault[pair] = fault_on_record(FAULT_RETIRE_VALUE, second_fault, RBREVIEW_VALUE_FLIP);
  rbreview_pair_reset(pair);
  corner_wait_run(pair);
  wait_cycles(4);
  rbreview_check_first_fetch(pair, boot_addr[pair], "after the pair reset");
  rbreview_check_reset_restore(pair, boot_addr[pair], "after the pair reset");
  if (rbreview_restores[pair].size() != 1) fail("rollback restore sent for a pair reset");
  if (corner_runs[pair].size() != 2) fail("pair not released once by its pair reset");
  rbreview_expect_status(pair, PAIR_RUN, 0, "after the pair reset");
  if (irq_fatal[pair] !== 1'b0) fail("irq_fatal still high after the pair reset");

  // The golden file works again after the pair reset
  wait_programs();
  if (!shadow_fault[pair].fired) fail("second shadow fault never applied");
  rbreview_log_state(program_h, second_fault, boot_addr[pair], expected_state);
  rbreview_check_restore(pair, 1, expected_state, "restore after the pair reset");
  events.delete();
  events.push_back(rbreview_event(EVT_MISMATCH, 8'b100));
  rbreview_expect_records(pair, events, "after the second mismatch");
  counts[EVT_MISMATCH] = 2;
  rbreview_expect_counters(pair, counts);
  corner_check_others(pair, 1'b1);
endtask

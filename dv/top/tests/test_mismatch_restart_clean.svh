// ============================================================================
// test_mismatch_restart_clean.svh : mismatches with nothing to drain
// ============================================================================

// A resident loop with no stores, so that every drain is complete in its
// first judged cycle (d = t + 5). The cores restart after the shortest reset
// the specification allows, and the comparator must see no stale shadow
// output then: one EVT_MISMATCH for each fault and nothing more.
task automatic test_mismatch_restart_clean();
  // verilog_format: off
  localparam int unsigned FAULTS       = 6;
  localparam int unsigned FAULT_OFFSET = 100;
  localparam int unsigned FAULT_STEP   = 12;
  localparam int unsigned NO_DRAIN     = 5;
  // verilog_format: on
  mln_tb_program                program_h;
  int unsigned                  pair;
  logic            [ADDR_W-1:0] code;
  int unsigned                  passes;
  int unsigned                  main_first;
  int unsigned                  main_last;
  int unsigned                  expected   [EVT_TYPES];
  longint unsigned              main_delay;
  longint unsigned              shadow_delay;

  pair = rng.below(NUM_PAIRS);
  code = corner_line(5, rng.range(0, 100));

  // Faults at least K records apart, so that the retry count clears
  passes = (FAULT_OFFSET + FAULTS * FAULT_STEP) / 8 + 4;
  if (ROLLBACK_EN) passes = FAULTS * FAULT_OFFSET / 8 + 4;
  program_h = corner_program("mismatch_restart_clean");
  corner_loop(program_h, code, passes);

  // Rollback: d+84 to d+86 after the drain, else d+17 (sections 6.3, 6.5)
  main_first = ROLLBACK_EN ? NO_DRAIN + 84 : NO_DRAIN + PAIR_RESET_CYCLES + 1;
  main_last  = ROLLBACK_EN ? NO_DRAIN + 86 : main_first;

  quiet_traffic();
  clear_fault_plans();
  for (int k = 0; k < FAULTS; k++) begin
    int unsigned offset;
    offset = ROLLBACK_EN ? FAULT_OFFSET : FAULT_OFFSET + k * FAULT_STEP;
    plan_fault(pair, FAULT_RETIRE_VALUE, offset);
  end
  restart_log.delete();
  corner_background(pair, program_h, 1'b0);
  corner_start();
  wait_programs();

  if (faults_fired[pair] != FAULTS || restart_log.size() != FAULTS) begin
    fail($sformatf("%0d faults fired and %0d restarts measured, expected %0d", faults_fired[pair],
                   restart_log.size(), FAULTS));
  end
  foreach (restart_log[i]) begin
    main_delay   = restart_log[i].main_release - restart_log[i].mismatch;
    shadow_delay = restart_log[i].shadow_release - restart_log[i].mismatch;
    if (main_delay < main_first || main_delay > main_last || shadow_delay != main_delay + 2 ||
        restart_log[i].bus_wait != 0 || restart_log[i].store_wait != 0) begin
      fail($sformatf(
           "restart %0d: main core released at t+%0d, shadow at t+%0d, bus wait %0d, store wait %0d; expected t+%0d to t+%0d and two cycles later",
           i, main_delay, shadow_delay, restart_log[i].bus_wait, restart_log[i].store_wait,
           main_first, main_last));
    end
  end

  expected               = '{default: 0};
  expected[EVT_MISMATCH] = FAULTS;
  corner_expect_counters(pair, expected);
  if (ROLLBACK_EN) expect_recovery(pair, FAULTS, FAULTS);
  reg_expect(pair_reg(pair, PAIR_STATUS), 32'(PAIR_RUN), 32'h7);
  corner_check_others(pair, 1'b0);
endtask

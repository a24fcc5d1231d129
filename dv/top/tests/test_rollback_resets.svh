// ============================================================================
// test_rollback_resets.svh : block and pair resets in DRAIN, RESTORE and HELD
// ============================================================================

// One pair is brought into the state while the other three run their
// programs, then reset. Afterwards every pair must run its program through
// to the end, the reset pair from its start.
task automatic run_rollback_reset(bit block, mln_pair_state_e state);
  int unsigned     pair;
  int unsigned     first;
  int unsigned     word;
  int unsigned     counts[EVT_TYPES];
  int unsigned     releases_before[NUM_PAIRS];
  logic [31:0]     status;
  longint unsigned fence;
  bit              restoring;

  pair = rng.below(NUM_PAIRS);
  randomize_traffic();
  assign_all_programs(rng.below(NUM_PROGRAMS));
  clear_fault_plans();
  fatal_ok[pair] = state == PAIR_HELD;
  first = rng.range(1000, pair_program[pair].size() / 3);
  case (state)
    PAIR_HELD: begin
      plan_fault(pair, FAULT_RETIRE_VALUE, first);
      repeat (RETRY_LIMIT) plan_fault(pair, FAULT_RETIRE_PC, 0);
    end
    PAIR_DRAIN: plan_fault(pair, FAULT_DATA_WDATA, first);
    default:    plan_fault(pair, FAULT_FETCH_ADDR, first);
  endcase
  $display("pair %0d runs %s, %s reset in %s", pair, pair_program[pair].name,
           block ? "block" : "pair", state.name());

  block_reset();
  first_access_after_block_reset();

  // Write responses held back, so that the drain of the faulty store waits
  // for the verified stores ahead of it
  if (state == PAIR_DRAIN) l2_b_gap_pct = 90;

  // --------------------------------------------------------------------------
  // Into the state
  // --------------------------------------------------------------------------
  wait (faults_fired[pair] == 1);
  wait_fence(pair);
  fence = cycle;
  case (state)
    PAIR_DRAIN: begin
      reg_read(pair_reg(pair, PAIR_STATUS), status);
      if (status[2:0] != 3'(PAIR_DRAIN)) begin
        fail($sformatf("pair %0d: PAIR_STATUS %h after the fence, expected DRAIN", pair, status));
      end
    end
    PAIR_RESTORE: begin
      while (dcls_core[pair][ROLE_MAIN].restore.valid !== 1'b1 && cycle < fence + 2000) begin
        @(negedge clk);
      end
      if (dcls_core[pair][ROLE_MAIN].restore.valid !== 1'b1) begin
        fail($sformatf("pair %0d: no restore within 2000 cycles of the fence", pair));
        return;
      end
      reg_read(pair_reg(pair, PAIR_STATUS), status);
      if (status[2:0] != 3'(PAIR_RESTORE)) begin
        fail($sformatf("pair %0d: PAIR_STATUS %h in the restore", pair, status));
      end
      word = rng.range(10, GOLDEN_WORDS - 20);
      while (!(dcls_core[pair][ROLE_MAIN].restore.valid === 1'b1 &&
               32'(dcls_core[pair][ROLE_MAIN].restore.target) >= word) && cycle < fence + 2000) begin
        @(negedge clk);
      end
    end
    default: expect_held(pair);
  endcase
  restoring = dcls_core[pair][ROLE_MAIN].restore.valid === 1'b1;
  l2_b_gap_pct = 0;

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  for (int p = 0; p < NUM_PAIRS; p++) begin
    releases_before[p] = pair_ref[p].releases;
    if (p != pair && (core_retired[p][ROLE_MAIN] == 0 || core_finished[p][ROLE_MAIN])) begin
      $display("pair %0d not in mid-program at the reset (%0d retired)", p,
               core_retired[p][ROLE_MAIN]);
    end
  end

  if (block) begin
    if (state == PAIR_DRAIN && u_scoreboard.restart[pair].restore_first != 0) begin
      fail($sformatf("pair %0d: restore started before the block reset", pair));
    end
    block_reset(rng.range(3, 12));
    first_access_after_block_reset(1'b1);
    for (int p = 0; p < NUM_PAIRS; p++) reg_expect(pair_reg(p, PAIR_STATUS), STATUS_AFTER_RESET);
    check_reset_registers();
    fatal_ok[pair] = 1'b0;
  end else begin
    reg_write(pair_reg(pair, PAIR_CTRL), CTRL_RESET);

    // The reset must join the drain, so no restore may have started
    if (state == PAIR_DRAIN && u_scoreboard.restart[pair].restore_first != 0) begin
      fail($sformatf("pair %0d: drain ended before the pair reset", pair));
    end
    if (state == PAIR_RESTORE && !restoring) fail("pair reset issued outside the restore");
    // The mismatch records stay queued across the pair reset
    status_at_release(pair, status);
    if ((status & ~STATUS_IRQ_ERROR) !== STATUS_RUNNING || status[17] !== irq_error[pair]) begin
      fail($sformatf("pair %0d: PAIR_STATUS %h in the first cycle after the pair reset", pair,
                     status));
    end
    fatal_ok[pair] = 1'b0;
  end

  wait_programs();

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------
  for (int p = 0; p < NUM_PAIRS; p++) begin
    int unsigned expected;
    if (pair_ref[p].first_fetches != pair_ref[p].releases) begin
      fail($sformatf("pair %0d: first fetch accepted in %0d of %0d first RUN cycles", p,
                     pair_ref[p].first_fetches, pair_ref[p].releases));
    end
    if (p != pair || block) begin
      expected = (p != pair) ? releases_before[p] + (block ? 1 : 0) : releases_before[p] + 1;
      if (p != pair) check_no_events(p);
      if (pair_ref[p].releases != expected) begin
        fail($sformatf("pair %0d released %0d times, expected %0d", p, pair_ref[p].releases,
                       expected));
      end
    end
  end
  if (block) begin
    check_no_events(pair);
  end else begin
    for (int k = 1; k < EVT_TYPES; k++) read_counter(pair, mln_event_e'(k), counts[k]);
    if (counts[EVT_MISMATCH] != faults_fired[pair] ||
        counts[EVT_HELD] != (state == PAIR_HELD ? 1 : 0)) begin
      fail($sformatf("pair %0d: %0d mismatch and %0d held events for %0d faults", pair,
                     counts[EVT_MISMATCH], counts[EVT_HELD], faults_fired[pair]));
    end
    if (pair_ref[pair].releases != releases_before[pair] + 1) begin
      fail($sformatf("pair %0d released %0d times after the pair reset", pair,
                     pair_ref[pair].releases - releases_before[pair]));
    end

    // A drain joined by the pair reset never reaches RESTORE, and a restore
    // cut by it does not complete
    case (state)
      PAIR_DRAIN:   expect_recovery(pair, 0, 0);
      PAIR_RESTORE: expect_recovery(pair, 1, 0);
      default:      expect_recovery(pair, RETRY_LIMIT, RETRY_LIMIT);
    endcase
  end
  if (block) expect_recovery(pair, 0, 0);
  $display("pair %0d: fence in cycle %0d, reset %s", pair, fence, restoring ? "in the restore" :
                                                                              "outside the restore");
endtask

task automatic test_rollback_block_reset_drain();
  run_rollback_reset(1'b1, PAIR_DRAIN);
endtask

task automatic test_rollback_block_reset_restore();
  run_rollback_reset(1'b1, PAIR_RESTORE);
endtask

task automatic test_rollback_block_reset_held();
  run_rollback_reset(1'b1, PAIR_HELD);
endtask

task automatic test_rollback_pair_reset_drain();
  run_rollback_reset(1'b0, PAIR_DRAIN);
endtask

task automatic test_rollback_pair_reset_restore();
  run_rollback_reset(1'b0, PAIR_RESTORE);
endtask

task automatic test_rollback_pair_reset_held();
  run_rollback_reset(1'b0, PAIR_HELD);
endtask

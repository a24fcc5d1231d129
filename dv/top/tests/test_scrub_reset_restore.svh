// ============================================================================
// test_scrub_reset_restore.svh : software pair resets in RESTORE with the scrubber
// ============================================================================

// A rollback is cut by a software pair reset at a random word of its
// restore, many times, with the scrubber at N = 1 so that the golden scan
// often waits at the pause. The golden file must take no scrub read while
// the restore level is high or an initialisation runs, which its bound
// checker asserts, and every reset must end in RUN.
task automatic test_scrub_reset_restore();
  // verilog_format: off
  localparam int unsigned CUTS         = 24;
  localparam int unsigned FAULT_OFFSET = 40;
  // verilog_format: on
  mln_tb_program              program_h;
  int unsigned                pair;
  logic          [ADDR_W-1:0] code;
  int unsigned                expected  [EVT_TYPES];
  int unsigned                delay;

  pair = rng.below(NUM_PAIRS);
  code = corner_line(7, rng.range(0, 100));
  program_h = corner_program("scrub_reset_restore");
  corner_loop(program_h, code, 2 * FAULT_OFFSET / 8 + 4);

  quiet_traffic();
  clear_fault_plans();
  for (int k = 0; k < CUTS; k++) begin
    plan_fault(pair, FAULT_RETIRE_VALUE, rng.range(FAULT_OFFSET / 2, FAULT_OFFSET));
  end
  rbreview_start(pair, program_h, 1'b0);
  reg_write(REG_SCRUB_INTERVAL, 32'd1);

  for (int k = 0; k < CUTS; k++) begin
    if ($test$plusargs("CUT_DRAIN")) begin
      rbreview_wait_fence(pair);
      delay = rng.range(0, 6);
      wait_cycles(delay);
      $display("%0t cut %0d: pair reset written %0d cycles after the fence", $time, k, delay);
      rbreview_pair_reset(pair);
      corner_wait_run(pair, 2000);
      continue;
    end
    rbreview_wait_restore(pair, k);
    if (rbreview_restores[pair].size() <= k) return;
    delay = rng.range(0, GOLDEN_WORDS + 4);
    wait_cycles(delay);
    $display("%0t cut %0d: pair reset written %0d cycles after the first restore word", $time, k,
             delay);
    rbreview_pair_reset(pair);
    corner_wait_run(pair, 2000);
  end
  wait_programs();

  expected               = '{default: 0};
  expected[EVT_MISMATCH] = CUTS;
  corner_expect_counters(pair, expected);
  rbreview_expect_status(pair, PAIR_RUN, 0, "at the end");
  corner_check_others(pair, 1'b0);
endtask

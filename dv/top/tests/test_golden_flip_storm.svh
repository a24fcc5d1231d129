// ============================================================================
// test_golden_flip_storm.svh : golden register flips among commits and rollbacks
// ============================================================================

// The loop writes an x register in every record, so commits keep the golden
// register file's write port busy while single bits of x register words are
// flipped every few hundred cycles and rollbacks come every few hundred
// records. A restore or scrub write-back that landed over a newer commit
// would show as a wrong restored word, which the core models check against
// the log. Each flip is reported at most once, and never as a double error.
task automatic test_golden_flip_storm();
  // verilog_format: off
  localparam int unsigned FAULTS      = 12;
  localparam int unsigned FAULT_GAP   = 150;
  localparam int unsigned X_REGISTERS = 31;
  // verilog_format: on
  mln_tb_program              program_h;
  int unsigned                pair;
  logic          [ADDR_W-1:0] code;
  int unsigned                flips;
  int unsigned                target;
  int unsigned                singles;
  int unsigned                doubles;
  int unsigned                mismatches;
  bit                         done;

  pair = rng.below(NUM_PAIRS);
  code = corner_line(8, rng.range(0, 100));
  program_h = corner_program("golden_flip_storm");
  corner_loop(program_h, code, (FAULTS + 2) * 2 * FAULT_GAP / 8);

  quiet_traffic();
  clear_fault_plans();
  for (int k = 0; k < FAULTS; k++) begin
    plan_fault(pair, FAULT_RETIRE_VALUE, rng.range(FAULT_GAP, 2 * FAULT_GAP));
  end
  rbreview_start(pair, program_h, 1'b0);
  if (SCRUBBER_EN) reg_write(REG_SCRUB_INTERVAL, 32'd1);

  // One bit of the next x register word in turn, while the pair runs
  flips  = 0;
  target = rng.range(1, X_REGISTERS);
  done   = 1'b0;
  fork
    begin
      wait_programs();
      done = 1'b1;
    end
    while (!done) begin
      wait_cycles(rng.range(50, 300));
      if (!done && dcls_core[pair][ROLE_MAIN].rst_n === 1'b1) begin
        rbreview_flip(pair, target, rng.below(ECC_CODE_W));
        flips++;
        target = target % X_REGISTERS + 1;
      end
    end
  join

  read_counter(pair, EVT_GOLDEN_SINGLE, singles);
  read_counter(pair, EVT_GOLDEN_DOUBLE, doubles);
  read_counter(pair, EVT_MISMATCH, mismatches);
  $display("pair %0d: %0d flips, %0d single reports, %0d rollbacks", pair, flips, singles,
           mismatches);
  if (singles > flips || doubles != 0) begin
    fail($sformatf(
         "pair %0d: %0d single and %0d double reports for %0d single flips",
         pair,
         singles,
         doubles,
         flips
         ));
  end
  if (mismatches != FAULTS || faults_fired[pair] != FAULTS) begin
    fail($sformatf("pair %0d: %0d mismatch events for %0d faults", pair, mismatches, FAULTS));
  end
  if (flips < 2 * FAULTS) fail($sformatf("only %0d flips", flips));
  expect_recovery(pair, FAULTS, FAULTS);
  rbreview_expect_status(pair, PAIR_RUN, -1, "at the end");
  corner_check_others(pair, 1'b0);
endtask

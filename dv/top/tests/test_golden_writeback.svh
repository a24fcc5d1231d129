// ============================================================================
// test_golden_writeback.svh : golden single error corrected by the restore
// ============================================================================

// Single-bit errors in two golden words that no commit rewrites, one in the
// register file and one in a CSR slot. The first restore reports each and
// writes it back, so a second rollback restores them clean with no new event.
// With the scrubber, the bits are flipped after the first restore has started,
// while the golden scan pauses, so that the restore and not the scrubber finds
// them, and the scans that follow find nothing.
task automatic test_golden_writeback();
  // verilog_format: off
  localparam int unsigned SWEEPS_AFTER = 2;
  // verilog_format: on
  mln_tb_program              program_h;
  int unsigned                pair;
  logic          [ADDR_W-1:0] code;
  int unsigned                first_fault;
  int unsigned                second_fault;
  int unsigned                target        [           2];
  int unsigned                position      [           2];
  bit                         reported      [           2];
  int unsigned                sweeps;
  int unsigned                counts        [   EVT_TYPES];
  int unsigned                mismatches;
  int unsigned                singles;
  int unsigned                lost;
  logic          [      31:0] recovery;
  bit            [      63:0] expected_state[GOLDEN_WORDS];
  tb_record_t                 records       [           $];

  pair         = rng.below(NUM_PAIRS);
  code         = corner_line(3, rng.range(0, 100));
  first_fault  = rng.range(100, 160);
  second_fault = first_fault + rng.range(1500, 2000);
  target[0]    = rng.range(int'(RESTORE_F_BASE) + 8, int'(RESTORE_CSR_BASE) - 1);
  target[1]    = rng.range(int'(RESTORE_CSR_BASE), int'(RESTORE_COUNT) - 1);
  foreach (position[k]) position[k] = rng.below(ECC_CODE_W);
  $display("pair %0d: faults on records %0d and %0d", pair, first_fault, second_fault);

  // The loop writes x registers only, so f registers and CSR slots keep
  // their reset value of zero
  program_h = corner_program("golden_writeback");
  corner_loop(program_h, code, second_fault / 8 + 40);

  randomize_traffic();
  shadow_fault[pair] = fault_on_record(FAULT_RETIRE_VALUE, first_fault, RBREVIEW_VALUE_FLIP);
  rbreview_start(pair, program_h, 1'b1);
  if (SCRUBBER_EN) reg_write(REG_SCRUB_INTERVAL, 32'd1);

  // Flip, then the first rollback
  if (SCRUBBER_EN) rbreview_wait_restore(pair, 0);
  else corner_wait_retired(pair, first_fault - 40);
  foreach (target[k]) rbreview_flip(pair, target[k], position[k]);
  rbreview_wait_runs(pair, 2);
  if (rbreview_restores[pair].size() == 0) return;
  rbreview_log_state(program_h, first_fault, boot_addr[pair], expected_state);
  rbreview_check_restore(pair, 0, expected_state, "first restore");
  reg_read(pair_reg(pair, PAIR_RECOVERY), recovery);
  sweeps = 32'(recovery[31:16]);

  // Second rollback, long enough after the first for several sweeps
  shadow_fault[pair] = fault_on_record(FAULT_RETIRE_VALUE, second_fault, RBREVIEW_VALUE_FLIP);
  wait_programs();
  if (!shadow_fault[pair].fired) fail("second shadow fault never applied");
  if (rbreview_restores[pair].size() != 2) begin
    fail($sformatf("%0d rollback restores, expected two", rbreview_restores[pair].size()));
    return;
  end
  rbreview_log_state(program_h, second_fault, boot_addr[pair], expected_state);
  rbreview_check_restore(pair, 1, expected_state, "second restore");

  // One single-error report for each word in all, from the first restore
  pop_records(pair, records, lost);
  mismatches = 0;
  singles    = 0;
  reported   = '{default: 1'b0};
  foreach (records[i]) begin
    $display("pair %0d record %0d: %s syndrome %h set %0d", pair, i, records[i].kind.name(),
             records[i].syndrome, records[i].set);
    if (records[i].kind == EVT_MISMATCH) begin
      mismatches++;
      corner_check_record(pair, records[i], EVT_MISMATCH, 8'b100, 0, 0, '0, "mismatch");
    end else if (records[i].kind == EVT_GOLDEN_SINGLE) begin
      singles++;
      foreach (target[k]) if (records[i].set == SET_W'(target[k])) reported[k] = 1'b1;
      corner_check_record(pair, records[i], EVT_GOLDEN_SINGLE, -1, 0, -1, '0,
                          "golden single error");
    end else begin
      fail($sformatf("pair %0d: unexpected %s record", pair, records[i].kind.name()));
    end
  end
  if (mismatches != 2 || singles != 2 || lost != 0 || reported != '{1'b1, 1'b1}) begin
    fail($sformatf(
         "pair %0d: %0d mismatch and %0d golden single records, %0d lost, words %0d and %0d reported %b%b; expected 2, 2, 0, both",
         pair,
         mismatches,
         singles,
         lost,
         target[0],
         target[1],
         reported[0],
         reported[1]
         ));
  end
  counts                    = '{default: 0};
  counts[EVT_MISMATCH]      = 2;
  counts[EVT_GOLDEN_SINGLE] = 2;
  corner_expect_counters(pair, counts);
  expect_recovery(pair, 2, 2);
  if (SCRUBBER_EN) begin
    reg_read(pair_reg(pair, PAIR_RECOVERY), recovery);
    $display("pair %0d: %0d sweeps after the first restore", pair, 32'(recovery[31:16]) - sweeps);
    if (32'(recovery[31:16]) < sweeps + SWEEPS_AFTER) begin
      fail($sformatf(
           "pair %0d: only %0d sweeps after the first restore", pair, 32'(recovery[31:16]) - sweeps
           ));
    end
  end
  rbreview_expect_status(pair, PAIR_RUN, -1, "at the end");
  corner_check_others(pair, 1'b1);
endtask

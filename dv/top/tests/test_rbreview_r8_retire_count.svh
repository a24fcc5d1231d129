// ============================================================================
// test_rbreview_r8_retire_count.svh : retire count restored across folds
// ============================================================================

task automatic test_rbreview_r8_retire_count();
  // verilog_format: off
  localparam int unsigned ROLLBACKS   = 4;
  localparam int unsigned SPACING     = 160;
  localparam int unsigned BURST_SPAN  = 16;
  localparam int unsigned BURST_MIN   = 14;
  localparam int unsigned FLIP_BASE   = 1;
  localparam int unsigned FLIP_DELTA  = 2;
  localparam int unsigned DELTA_BIT   = 1;
  localparam logic [7:0]  DELTA_SYND  = 8'b1011;
  // verilog_format: on
  mln_tb_program                program_h;
  int unsigned                  pair;
  logic            [ADDR_W-1:0] code;
  int unsigned                  fault_at      [ROLLBACKS];
  int unsigned                  committed;
  int unsigned                  burst;
  bit              [      63:0] expected_state[GOLDEN_WORDS];
  rbreview_event_t              events        [$];
  int unsigned                  counts        [EVT_TYPES];

  pair = rng.below(NUM_PAIRS);
  code = corner_line(3, rng.range(0, 100));

  // One fault in each phase of the four-commit fold, far enough apart for
  // the retry count to clear in between
  for (int k = 0; k < ROLLBACKS; k++) fault_at[k] = 100 + SPACING * k + (ROLLBACKS - 1 - k);

  program_h = corner_program("rbreview_r8");
  corner_loop(program_h, code, 100);

  quiet_traffic();
  shadow_fault[pair] = fault_on_record(FAULT_RETIRE_VALUE, fault_at[0], RBREVIEW_VALUE_FLIP);
  rbreview_start(pair, program_h, 1'b1);
  counts = '{default: 0};

  for (int k = 0; k < ROLLBACKS; k++) begin
    string what;
    what = $sformatf("rollback %0d at record %0d", k, fault_at[k]);

    // Restore starts once the drain and the fold are done
    rbreview_wait_restore(pair, k);
    if (rbreview_restores[pair].size() <= k) return;
    committed = corner_trace_count[pair];
    case (k)
      FLIP_BASE:  rbreview_flip(pair, RESTORE_COUNT, rng.below(ECC_CODE_W));
      FLIP_DELTA: rbreview_flip_delta(pair, DELTA_BIT);
      default:    ;
    endcase
    if (k + 1 < ROLLBACKS) begin
      shadow_fault[pair] = fault_on_record(FAULT_RETIRE_VALUE, fault_at[k+1], RBREVIEW_VALUE_FLIP);
    end
    rbreview_wait_runs(pair, k + 2);

    // Commits were back to back before the faulty record
    burst = 0;
    for (int i = 0; i < rbreview_retires[pair].size(); i++) begin
      if (rbreview_retires[pair][i].cycle + BURST_SPAN + 4 >= corner_fence_cycle[pair] &&
          rbreview_retires[pair][i].cycle + 4 < corner_fence_cycle[pair]) begin
        burst++;
      end
    end
    if (burst < BURST_MIN) begin
      fail($sformatf("%s: only %0d commits in the %0d cycles before the fault", what, burst,
                     BURST_SPAN));
    end

    // Restored count equals the committed records and the log
    if (committed != fault_at[k]) begin
      fail($sformatf("%s: %0d records committed before the restore", what, committed));
    end
    if (rbreview_restores[pair][k].value[RESTORE_COUNT] != 64'(committed)) begin
      fail($sformatf("%s: retire count restored as %0d, %0d records committed", what,
                     rbreview_restores[pair][k].value[RESTORE_COUNT], committed));
    end
    rbreview_log_state(program_h, fault_at[k], boot_addr[pair], expected_state);
    rbreview_check_restore(pair, k, expected_state, what);

    // One mismatch, and a corrected count word for each flip
    events.delete();
    events.push_back(rbreview_event(EVT_MISMATCH, 8'b100));
    counts[EVT_MISMATCH]++;
    if (k == FLIP_BASE || k == FLIP_DELTA) begin
      events.push_back(rbreview_event(EVT_GOLDEN_SINGLE, (k == FLIP_DELTA) ? int'(DELTA_SYND) : -1,
                                      RESTORE_COUNT));
      counts[EVT_GOLDEN_SINGLE]++;
    end
    rbreview_expect_records(pair, events, what);
    rbreview_expect_counters(pair, counts);
  end

  wait_programs();
  if (corner_trace_count[pair] != program_h.size()) begin
    fail($sformatf("%0d records committed in all, the log has %0d", corner_trace_count[pair],
                   program_h.size()));
  end
  rbreview_expect_status(pair, PAIR_RUN, 0, "at the end");
  corner_check_others(pair, 1'b1);
endtask

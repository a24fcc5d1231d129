// ============================================================================
// test_rbreview_second_error.svh : second error while a rollback runs
// ============================================================================

// +SECOND=mismatch|golden_single|golden_double|fill_error picks the second
// error and +PHASE=drain|restore the state it arrives in.
task automatic test_rbreview_second_error();
  // verilog_format: off
  localparam int unsigned WARM_PASSES = 20;
  localparam int unsigned COLD_LINES  = 6;
  // verilog_format: on
  string                           second;
  string                           phase;
  bit                              in_drain;
  bit                              held;
  mln_tb_program                   program_h;
  int unsigned                     pair;
  logic               [ADDR_W-1:0] warm;
  logic               [ADDR_W-1:0] cold;
  int unsigned                     fault_index;
  int unsigned                     target;
  int unsigned                     position;
  longint unsigned                 fence;
  longint unsigned                 arrival;
  longint unsigned                 restore_start;
  bit                              error_seen;
  mln_tb_error_rule_t              rule;
  bit                 [      63:0] expected_state[GOLDEN_WORDS];
  rbreview_event_t                 events        [$];
  int unsigned                     counts        [EVT_TYPES];

  if (!$value$plusargs("SECOND=%s", second)) second = "mismatch";
  if (!$value$plusargs("PHASE=%s", phase)) phase = "drain";
  if (!(second inside {"mismatch", "golden_single", "golden_double", "fill_error"}) ||
      !(phase inside {"drain", "restore"})) begin
    fail($sformatf("unknown second error %s in %s", second, phase));
    return;
  end
  in_drain = phase == "drain";
  held     = second == "golden_double";
  $display("second error: %s in %s", second, phase);

  pair     = rng.below(NUM_PAIRS);
  warm     = corner_line(9, rng.range(0, 50));
  cold     = corner_line(10, rng.range(60, 100));
  target   = in_drain ? int'(RESTORE_CSR_BASE) + rng.range(0, 15) :
                        int'(RESTORE_CSR_BASE) + rng.range(8, 15);
  position = rng.below(ECC_CODE_W);

  // Warm loop whose last record mismatches while the first cold line fills
  program_h = corner_program("rbreview_second_error");
  corner_loop(program_h, warm, WARM_PASSES);
  fault_index = program_h.size() - 1;
  for (int unsigned line = 0; line < COLD_LINES; line++) begin
    corner_words(program_h, cold + ADDR_W'(CORNER_LINE_BYTES * line), 0, 8);
  end
  corner_loop(program_h, warm, 10);

  randomize_traffic();
  l2_ar_ready_pct  = 100;
  core_gap_percent = 0;
  fatal_ok[pair]   = held;
  if (second == "fill_error") begin
    rule.id        = {PAIR_W'(pair), 2'b00};
    rule.id_mask   = 4'b1110;
    rule.addr      = cold;
    rule.addr_mask = CORNER_LINE_MASK;
    rule.beat      = in_drain ? 0 : FILL_BEATS - 1;
    rule.resp      = AXI_RESP_SLVERR;
    rule.count     = 1;
    l2_read_errors.push_back(rule);
  end
  shadow_fault[pair] = fault_on_record(FAULT_RETIRE_VALUE, fault_index, RBREVIEW_VALUE_FLIP);
  rbreview_start(pair, program_h, 1'b1);

  // Second error
  rbreview_wait_fence(pair);
  fence = corner_fence_cycle[pair];
  if (in_drain) wait_cycles(3);
  else rbreview_wait_restore(pair, 0);
  arrival = cycle;
  case (second)
    "mismatch":      rbreview_shadow_glitch(pair);
    "golden_single": rbreview_flip(pair, target, position);
    "golden_double": begin
      rbreview_flip(pair, target, position);
      rbreview_flip(pair, target, (position + 1 + rng.below(ECC_CODE_W - 1)) % ECC_CODE_W);
    end
    default:         ;
  endcase

  // Restore and release, or HELD
  rbreview_wait_restore(pair, 0);
  if (rbreview_restores[pair].size() == 0) return;
  restore_start = rbreview_restores[pair][0].start;
  if (second != "fill_error" && (arrival < restore_start) != in_drain) begin
    fail($sformatf("second error in cycle %0d, restore started in %0d: not in %s", arrival,
                   restore_start, phase));
  end
  events.push_back(rbreview_event(EVT_MISMATCH, 8'b100));
  counts               = '{default: 0};
  counts[EVT_MISMATCH] = 1;

  if (held) begin
    wait_cycles(400);
    if (corner_runs[pair].size() != 1) fail("pair released after a golden double-bit error");
    if (rbreview_restores[pair][0].complete || rbreview_restores[pair][0].words != target) begin
      fail($sformatf("restore cut at word %0d sent %0d words, final word %b", target,
                     rbreview_restores[pair][0].words, rbreview_restores[pair][0].complete));
    end
    rbreview_expect_status(pair, PAIR_HELD, 0, "after the double-bit error");
    events.push_back(rbreview_event(EVT_GOLDEN_DOUBLE, -1, target));
    events.push_back(rbreview_event(EVT_HELD));
    counts[EVT_GOLDEN_DOUBLE] = 1;
    counts[EVT_HELD]          = 1;
    rbreview_expect_records(pair, events, "in HELD");
    rbreview_expect_counters(pair, counts);
    rbreview_pair_reset(pair);
    corner_wait_run(pair);
    wait_programs();
    rbreview_expect_status(pair, PAIR_RUN, 0, "after the pair reset");
    rbreview_expect_counters(pair, counts);
    corner_check_others(pair, 1'b1);
    return;
  end

  wait_programs();
  if (corner_runs[pair].size() != 2 || rbreview_restores[pair].size() != 1) begin
    fail($sformatf("%0d releases and %0d restores, expected two and one", corner_runs[pair].size(),
                   rbreview_restores[pair].size()));
  end
  rbreview_log_state(program_h, fault_index, boot_addr[pair], expected_state);
  rbreview_check_restore(pair, 0, expected_state, "restore with a second error");

  case (second)
    "golden_single": begin
      events.push_back(rbreview_event(EVT_GOLDEN_SINGLE, -1, target));
      counts[EVT_GOLDEN_SINGLE] = 1;
    end
    "fill_error": begin
      // The failed fill ends inside the drain, never in the restore
      error_seen = 1'b0;
      foreach (corner_reads[i]) begin
        if (corner_reads[i].pair == pair && corner_reads[i].error &&
            corner_same_line(corner_reads[i].addr, cold)) begin
          error_seen = 1'b1;
          if (corner_reads[i].last <= fence || corner_reads[i].last >= restore_start) begin
            fail($sformatf("failed fill ended in cycle %0d, drain from %0d to %0d",
                           corner_reads[i].last, fence, restore_start));
          end
        end
      end
      if (!error_seen) fail("fill of the cold line never failed");
      if (rbreview_restore_reads[pair] != 0) begin
        fail($sformatf("%0d read beats of the pair during the restore",
                       rbreview_restore_reads[pair]));
      end
      events.push_back(rbreview_event(EVT_FILL_ERROR, 0, set_of(cold), cold));
      counts[EVT_FILL_ERROR] = 1;
      corner_expect_bucket(pair, CORNER_FULL_BUCKET - 1, "after the failed fill");
    end
    default: ;
  endcase
  rbreview_expect_records(pair, events, "at the end");
  rbreview_expect_counters(pair, counts);
  rbreview_expect_status(pair, PAIR_RUN, 0, "at the end");
  corner_check_others(pair, 1'b1);
endtask

// ============================================================================
// test_second_error_drain.svh : second error while a base-build pair drains
// ============================================================================

// +SECOND=mismatch|fill_error picks the second error. The first mismatch
// falls on the last record of a warm loop while the first cold line fills,
// so the drain waits for that fill. A second mismatch three cycles into the
// drain is ignored, and a fill that fails inside the drain raises its event
// and takes its token, which the pair clear then refills.
task automatic test_second_error_drain();
  // verilog_format: off
  localparam int unsigned WARM_PASSES = 20;
  localparam int unsigned COLD_LINES  = 6;
  // verilog_format: on
  string                           second;
  mln_tb_program                   program_h;
  int unsigned                     pair;
  logic               [ADDR_W-1:0] warm;
  logic               [ADDR_W-1:0] cold;
  int unsigned                     fault_index;
  longint unsigned                 fence;
  longint unsigned                 rerun;
  longint unsigned                 arrival;
  longint unsigned                 drained;
  bit                              error_seen;
  mln_tb_error_rule_t              rule;
  tb_record_t                      records    [$];
  int unsigned                     lost;
  int unsigned                     expected   [EVT_TYPES];

  if (!$value$plusargs("SECOND=%s", second)) second = "mismatch";
  if (!(second inside {"mismatch", "fill_error"})) begin
    fail($sformatf("unknown second error %s", second));
    return;
  end
  $display("second error in the drain: %s", second);

  pair = rng.below(NUM_PAIRS);
  warm = corner_line(9, rng.range(0, 50));
  cold = corner_line(10, rng.range(60, 100));

  program_h = corner_program("second_error_drain");
  corner_loop(program_h, warm, WARM_PASSES);
  fault_index = program_h.size() - 1;
  for (int unsigned line = 0; line < COLD_LINES; line++) begin
    corner_words(program_h, cold + ADDR_W'(CORNER_LINE_BYTES * line), 0, 8);
  end
  corner_loop(program_h, warm, 10);

  randomize_traffic();
  l2_ar_ready_pct  = 100;
  core_gap_percent = 0;
  if (second == "fill_error") begin
    rule.id        = {PAIR_W'(pair), 2'b00};
    rule.id_mask   = 4'b1110;
    rule.addr      = cold;
    rule.addr_mask = CORNER_LINE_MASK;
    rule.beat      = 0;
    rule.resp      = AXI_RESP_SLVERR;
    rule.count     = 1;
    l2_read_errors.push_back(rule);
  end
  shadow_fault[pair] = fault_on_record(FAULT_RETIRE_VALUE, fault_index, RBREVIEW_VALUE_FLIP);
  rbreview_start(pair, program_h, 1'b1);

  rbreview_wait_fence(pair);
  fence = corner_fence_cycle[pair];
  wait_cycles(3);
  arrival = cycle;
  if (second == "mismatch") rbreview_shadow_glitch(pair);
  wait_programs();

  if (!shadow_fault[pair].fired) fail("shadow fault never applied");
  if (corner_runs[pair].size() != 2) begin
    fail($sformatf("pair %0d released %0d times, expected two", pair, corner_runs[pair].size()));
    return;
  end
  rerun   = corner_runs[pair][1].released;
  drained = rerun - PAIR_RESET_CYCLES - 1;
  if (arrival + 1 > drained) begin
    fail($sformatf("second error in cycle %0d, drain complete in %0d", arrival + 1, drained));
  end
  if (corner_runs[pair][1].traces - corner_runs[pair][0].traces != fault_index) begin
    fail($sformatf("first run committed %0d records, expected %0d",
                   corner_runs[pair][1].traces - corner_runs[pair][0].traces, fault_index));
  end

  expected               = '{default: 0};
  expected[EVT_MISMATCH] = 1;
  if (second == "fill_error") begin
    error_seen = 1'b0;
    foreach (corner_reads[i]) begin
      if (corner_reads[i].pair == pair && corner_reads[i].error &&
          corner_same_line(corner_reads[i].addr, cold)) begin
        error_seen = 1'b1;
        if (corner_reads[i].last <= fence || corner_reads[i].last > drained) begin
          fail($sformatf("failed fill ended in cycle %0d, drain from %0d to %0d",
                         corner_reads[i].last, fence, drained));
        end
      end
    end
    if (!error_seen) fail("fill of the cold line never failed");
    expected[EVT_FILL_ERROR] = 1;
  end

  // One mismatch on the retire channel, the failed fill's event, a full
  // bucket after the pair clear
  pop_records(pair, records, lost);
  if (records.size() != 1 + expected[EVT_FILL_ERROR] || lost != 0) begin
    fail($sformatf("pair %0d: %0d records and %0d lost, expected %0d", pair, records.size(), lost,
                   1 + expected[EVT_FILL_ERROR]));
  end
  foreach (records[i]) begin
    if (records[i].kind == EVT_MISMATCH) begin
      corner_check_record(pair, records[i], EVT_MISMATCH, 8'b100, 0, 0, '0, "mismatch");
    end else begin
      corner_check_record(pair, records[i], EVT_FILL_ERROR, 0, -1, int'(set_of(cold)),
                          {cold[ADDR_W-1:6], 6'b0}, "fill error");
    end
  end
  corner_expect_counters(pair, expected);
  corner_expect_bucket(pair, CORNER_FULL_BUCKET, "after the restart");
  corner_check_others(pair, 1'b1);
endtask

// ============================================================================
// test_rbreview_write_burst.svh : rollback in the middle of a store burst
// ============================================================================

task automatic test_rbreview_write_burst();
  // verilog_format: off
  localparam int unsigned STORES_PER_PASS = 6;
  localparam int unsigned PASSES          = 10;
  localparam int unsigned FAULTY_STORE    = 31;
  // verilog_format: on
  mln_tb_program                program_h;
  int unsigned                  pair;
  logic            [ADDR_W-1:0] head;
  logic            [ADDR_W-1:0] body;
  int unsigned                  store_count;
  int unsigned                  fault_index;
  longint unsigned              fence;
  longint unsigned              restart;
  int unsigned                  drain_writes;
  int unsigned                  wrong;
  bit              [      63:0] expected_state[GOLDEN_WORDS];
  rbreview_event_t              events        [$];
  int unsigned                  counts        [EVT_TYPES];

  pair = rng.below(NUM_PAIRS);
  head = corner_line(7, rng.range(0, 60));
  body = corner_line(8, rng.range(64, 127));

  // Six stores and two register writes per pass
  program_h   = corner_program("rbreview_store_loop");
  store_count = 0;
  fault_index = 0;
  corner_words(program_h, head, 0, 8);
  for (int unsigned pass = 0; pass < PASSES; pass++) begin
    for (int unsigned slot = 0; slot < STORES_PER_PASS; slot++) begin
      logic [ADDR_W-1:0] addr;
      addr = CORNER_DATA_BASE + 40'h4000 + ADDR_W'(8 * store_count);
      if (store_count == FAULTY_STORE) fault_index = program_h.size();
      corner_store(program_h, body + ADDR_W'(8 * slot), addr, corner_hash(64'(addr)));
      store_count++;
    end
    corner_words(program_h, body, STORES_PER_PASS, 2);
  end
  corner_words(program_h, head, 0, 8);

  // Slow AW and W, so that verified stores queue up when the mismatch latches
  randomize_traffic();
  l2_aw_ready_pct  = 25;
  l2_w_ready_pct   = 30;
  l2_b_delay_max   = 12;
  core_gap_percent = 0;
  shadow_fault[pair] = fault_on_record(FAULT_DATA_WDATA, fault_index, 64'h0000_0100_0000_0000);
  rbreview_start(pair, program_h, 1'b1);

  wait_programs();
  if (!shadow_fault[pair].fired) fail("shadow fault never applied");
  if (corner_runs[pair].size() != 2 || rbreview_restores[pair].size() != 1) begin
    fail($sformatf("%0d releases and %0d restores, expected two and one", corner_runs[pair].size(),
                   rbreview_restores[pair].size()));
    return;
  end
  fence   = corner_fence_cycle[pair];
  restart = corner_runs[pair][1].released;
  rbreview_log_state(program_h, fault_index, boot_addr[pair], expected_state);
  rbreview_check_restore(pair, 0, expected_state, "restore into the burst");

  // Stores before the faulty one once before the restart, the others once
  // after it
  wrong        = 0;
  drain_writes = 0;
  foreach (program_h.records[i]) begin
    logic [ADDR_W-1:0] addr;
    int unsigned       written_before;
    int unsigned       written_after;
    if (!program_h.is_store(i)) continue;
    addr   = program_h.records[i].mem_addr;
    written_before = rbreview_writes_to(pair, addr, 0, restart);
    written_after  = rbreview_writes_to(pair, addr, restart);
    if (i < fault_index) drain_writes += rbreview_writes_to(pair, addr, fence, restart);
    if ((i < fault_index && (written_before != 1 || written_after != 0)) ||
        (i >= fault_index && (written_before != 0 || written_after != 1))) begin
      wrong++;
      if (wrong <= 4) begin
        fail($sformatf("store %0d to %h written %0d times before the restart and %0d after", i,
                       addr, written_before, written_after));
      end
    end
  end
  $display("%0d verified stores written during the drain", drain_writes);
  if (drain_writes == 0) fail("no verified store was still queued at the fence");
  if (corner_trace_count[pair] != program_h.size()) begin
    fail($sformatf("%0d records committed, the log has %0d", corner_trace_count[pair],
                   program_h.size()));
  end

  events.push_back(rbreview_event(EVT_MISMATCH, 8'b010));
  rbreview_expect_records(pair, events, "at the end");
  counts               = '{default: 0};
  counts[EVT_MISMATCH] = 1;
  rbreview_expect_counters(pair, counts);
  rbreview_expect_status(pair, PAIR_RUN, rbreview_retries_left(program_h.size() - fault_index, 1),
                         "at the end");
  corner_check_others(pair, 1'b1);
endtask

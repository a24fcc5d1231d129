// ============================================================================
// test_corner_mismatch_write_burst.svh : mismatch in the middle of a store loop
// ============================================================================

task automatic test_corner_mismatch_write_burst();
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
  int unsigned                  stores_before;
  longint unsigned              diverge;
  longint unsigned              fence;
  longint unsigned              rerun;
  int unsigned                  run_traces;
  int unsigned                  run_writes;
  int unsigned                  drain_writes;
  int unsigned                  count;
  tb_record_t                   records       [$];
  int unsigned                  lost;
  mln_core_in_t                 main_in;

  pair = rng.below(NUM_PAIRS);
  head = corner_line(0, rng.range(0, 60));
  body = corner_line(1, rng.range(64, 127));

  // Store-heavy loop: six stores and two register writes per pass
  program_h = corner_program("store_loop");
  store_count = 0;
  fault_index = 0;
  corner_words(program_h, head, 0, 8);
  for (int unsigned pass = 0; pass < PASSES; pass++) begin
    for (int unsigned slot = 0; slot < STORES_PER_PASS; slot++) begin
      logic [ADDR_W-1:0] addr;
      addr = CORNER_DATA_BASE + ADDR_W'(8 * store_count);
      if (store_count == FAULTY_STORE) fault_index = program_h.size();
      corner_store(program_h, body + ADDR_W'(8 * slot), addr, corner_hash(64'(addr)));
      store_count++;
    end
    corner_words(program_h, body, STORES_PER_PASS, 2);
  end
  corner_words(program_h, head, 0, 8);

  // Slow AW and W so that verified stores queue up when the mismatch latches
  randomize_traffic();
  l2_aw_ready_pct  = 25;
  l2_w_ready_pct   = 30;
  l2_b_delay_max   = 12;
  core_gap_percent = 0;
  corner_background(pair, program_h, 1'b1);
  shadow_fault[pair] = fault_on_record(FAULT_DATA_WDATA, fault_index, 64'h0000_0100_0000_0000);
  corner_start();

  wait_programs();

  // Timing of the no-rollback sequence
  if (!shadow_fault[pair].fired) fail("shadow fault never applied");
  if (corner_runs[pair].size() != 2) begin
    fail($sformatf("pair %0d released %0d times, expected two", pair, corner_runs[pair].size()));
    return;
  end
  diverge = corner_data_diverge[pair];
  fence   = corner_fence_cycle[pair];
  rerun   = corner_runs[pair][1].released;
  $display("store data differs at %0d, main core reset at %0d, rerun at %0d", diverge, fence,
           rerun);
  if (diverge == 0 || fence != diverge + 2) begin
    fail($sformatf("main core reset at %0d for a store differing at %0d", fence, diverge));
  end
  if (corner_ready_latch[pair] !== 2'b00) begin
    fail($sformatf("fetch_ready and data_ready %b at the latch", corner_ready_latch[pair]));
  end
  if (rerun < fence + PAIR_RESET_CYCLES + 1)
    fail($sformatf("rerun only %0d cycles after the fence", rerun - fence));

  // Exactly the stores older than the faulty one, each once
  stores_before = 0;
  for (int unsigned i = 0; i < fault_index; i++) if (program_h.is_store(i)) stores_before++;
  run_traces   = corner_runs[pair][1].traces - corner_runs[pair][0].traces;
  run_writes   = corner_count_writes(pair, 0, rerun);
  drain_writes = corner_count_writes(pair, fence, rerun);
  $display("first run: %0d records committed, %0d stores written, %0d of them during the drain",
           run_traces, run_writes, drain_writes);
  if (run_traces != fault_index) begin
    fail($sformatf("first run committed %0d records, expected %0d", run_traces, fault_index));
  end
  if (run_writes != stores_before) begin
    fail($sformatf("first run wrote %0d stores, expected %0d", run_writes, stores_before));
  end
  if (drain_writes == 0) fail("no verified store was still queued at the fence");
  if (corner_count_writes(pair, rerun, cycle) != store_count) begin
    fail($sformatf("rerun did not write its %0d stores", store_count));
  end

  // One mismatch on the data channel, pair running again
  read_counter(pair, EVT_MISMATCH, count);
  if (count != 1) fail($sformatf("pair %0d: %0d mismatch events", pair, count));
  pop_records(pair, records, lost);
  if (records.size() != 1 || lost != 0) begin
    fail($sformatf("pair %0d: %0d records and %0d lost, expected one", pair, records.size(), lost));
  end else begin
    corner_check_record(pair, records[0], EVT_MISMATCH, 8'b010, 0, 0, '0, "mismatch");
  end
  reg_expect(pair_reg(pair, PAIR_STATUS), STATUS_RUNNING);
  main_in = dcls_core[pair][ROLE_MAIN];
  if (main_in.rst_n !== 1'b1) fail("pair not running at the end");
  corner_check_others(pair, 1'b1);
endtask

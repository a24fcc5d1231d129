// ============================================================================
// test_store_buffer_full.svh : mismatch while a store waits for a full buffer
// ============================================================================

// Twelve stores back to back while the L2 holds every write response, so
// the first eight fill the store buffer and the ninth waits with data_ready
// low. The shadow core's copy of the waiting store then differs. The waiting
// store's record was never presented, so the restore point stays before it,
// and every store is written exactly once per run.
task automatic test_store_buffer_full();
  // verilog_format: off
  localparam int unsigned STORE_ENTRIES = 8;
  localparam int unsigned STORES        = 12;
  localparam int unsigned WAIT_CYCLES   = 6;
  localparam int unsigned HOLD_CYCLES   = 40;
  // verilog_format: on
  mln_tb_program                program_h;
  int unsigned                  pair;
  logic            [ADDR_W-1:0] code;
  logic            [ADDR_W-1:0] store_addr    [STORES];
  int unsigned                  store_index   [STORES];
  int unsigned                  accepted;
  int unsigned                  waited;
  longint unsigned              start;
  longint unsigned              fault_cycle;
  longint unsigned              fence;
  longint unsigned              rerun;
  int unsigned                  writes;
  int unsigned                  expected      [EVT_TYPES];
  bit              [      63:0] expected_state[GOLDEN_WORDS];
  tb_record_t                   records       [$];
  int unsigned                  lost;

  pair = rng.below(NUM_PAIRS);
  code = corner_line(4, rng.range(0, 100));

  // Warm loop, the stores in the next lines, then the loop again
  program_h = corner_program("store_buffer_full");
  corner_loop(program_h, code, 6);
  for (int k = 0; k < STORES; k++) begin
    store_addr[k]  = CORNER_DATA_BASE + 40'h3000 + ADDR_W'(8 * k);
    store_index[k] = program_h.size();
    corner_store(program_h, code + ADDR_W'(CORNER_LINE_BYTES + 8 * k), store_addr[k],
                 corner_hash(64'(store_addr[k])));
  end
  corner_loop(program_h, code, 6);

  quiet_traffic();
  l2_b_gap_pct = 100;
  rbreview_start(pair, program_h, 1'b0);

  // A store waits for several cycles with the buffer full
  waited = 0;
  start  = cycle;
  while (waited < WAIT_CYCLES && cycle < start + 20_000) begin
    @(negedge clk);
    if (dcls_core[pair][ROLE_MAIN].rst_n === 1'b1 &&
        core_dcls[pair][ROLE_MAIN].data_req.valid === 1'b1 &&
        dcls_core[pair][ROLE_MAIN].data_ready === 1'b0) begin
      waited++;
    end else begin
      waited = 0;
    end
  end
  if (waited < WAIT_CYCLES) begin
    fail("no store waited for the full store buffer");
    return;
  end
  accepted = 0;
  foreach (corner_data_log[pair][i]) if (!corner_data_log[pair][i].load) accepted++;
  if (accepted != STORE_ENTRIES || core_dcls[pair][ROLE_MAIN].data_req.addr != store_addr[accepted])
  begin
    fail($sformatf("store buffer full after %0d stores, expected %0d", accepted, STORE_ENTRIES));
  end

  // Shadow copy of the waiting store differs, then the write responses flow
  fault_cycle        = cycle + 2;
  shadow_fault[pair] = fault_in_cycle(FAULT_DATA_WDATA, fault_cycle, RBREVIEW_VALUE_FLIP);
  rbreview_wait_fence(pair);
  fence = cycle;
  wait_cycles(HOLD_CYCLES);
  if (dcls_core[pair][ROLE_MAIN].rst_n !== 1'b0) fail("drain ended with every write response held");
  l2_b_gap_pct = 0;
  wait_programs();

  if (!shadow_fault[pair].fired) fail("shadow fault never applied");
  if (corner_runs[pair].size() != 2) begin
    fail($sformatf("pair %0d released %0d times, expected two", pair, corner_runs[pair].size()));
    return;
  end
  rerun = corner_runs[pair][1].released;
  $display("store %0d waited, fault in cycle %0d, fence in %0d, release in %0d", accepted,
           fault_cycle, fence, rerun);

  // The eight buffered stores written once before the release, the others
  // not before it. After a rollback the run continues from the waiting store,
  // without rollback it starts again from the first record.
  for (int k = 0; k < STORES; k++) begin
    writes = rbreview_writes_to(pair, store_addr[k], 0, rerun);
    if (writes != ((k < STORE_ENTRIES) ? 1 : 0)) begin
      fail($sformatf("store %0d at %h written %0d times before the release", k, store_addr[k],
                     writes));
    end
    writes = rbreview_writes_to(pair, store_addr[k], rerun);
    if (writes != ((ROLLBACK_EN && k < STORE_ENTRIES) ? 0 : 1)) begin
      fail($sformatf("store %0d at %h written %0d times after the release", k, store_addr[k],
                     writes));
    end
  end
  if (ROLLBACK_EN) begin
    if (corner_runs[pair][1].traces - corner_runs[pair][0].traces != store_index[STORE_ENTRIES]) begin
      fail($sformatf("%0d records committed before the rollback, expected %0d",
                     corner_runs[pair][1].traces - corner_runs[pair][0].traces,
                     store_index[STORE_ENTRIES]));
    end
    rbreview_log_state(program_h, store_index[STORE_ENTRIES], boot_addr[pair], expected_state);
    rbreview_check_restore(pair, 0, expected_state, "restore");
    expect_recovery(pair, 1, 1);
  end

  // One data-channel mismatch and nothing else
  pop_records(pair, records, lost);
  if (records.size() != 1 || lost != 0) begin
    fail($sformatf("pair %0d: %0d records and %0d lost, expected one", pair, records.size(), lost));
  end else begin
    corner_check_record(pair, records[0], EVT_MISMATCH, 8'b010, 0, 0, '0, "mismatch");
  end
  expected               = '{default: 0};
  expected[EVT_MISMATCH] = 1;
  corner_expect_counters(pair, expected);
  rbreview_expect_status(pair, PAIR_RUN, -1, "at the end");
  corner_check_others(pair, 1'b0);
endtask

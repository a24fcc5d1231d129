// ============================================================================
// test_review_r2_fence_device_load.svh : fence with a device load behind a store
// ============================================================================

task automatic test_review_r2_fence_device_load();
  mln_tb_program                program_h;
  int unsigned                  pair;
  logic            [ADDR_W-1:0] code;
  logic            [ADDR_W-1:0] store_addr;
  logic            [ADDR_W-1:0] load_addr;
  longint unsigned              load_cycle;
  longint unsigned              fault_cycle;
  longint unsigned              start;
  longint unsigned              rerun;
  int unsigned                  fenced_reads;
  int unsigned                  rerun_reads;
  int unsigned                  fenced_writes;
  int unsigned                  rerun_writes;
  bit                           found;
  mln_pair_state_e              state;
  bit                           demoted;
  int unsigned                  tokens;
  tb_record_t                   records       [        $];
  int unsigned                  lost;
  int unsigned                  expected      [EVT_TYPES];

  pair       = rng.below(NUM_PAIRS);
  code       = corner_line(0, rng.range(0, 40));
  store_addr = CORNER_DATA_BASE + 40'h2000 + ADDR_W'(8 * rng.below(64));
  load_addr  = CORNER_DEVICE_WORD + ADDR_W'(8 * rng.below(16));

  // Store S, device load D, then code spread over cold lines so that the
  // main core keeps fetching while D waits
  program_h  = corner_program("r2_device_load");
  corner_words(program_h, code, 0, 8);
  corner_store(program_h, code + 64, store_addr, corner_hash(64'(store_addr)));
  corner_device_load(program_h, code + 72, load_addr, corner_hash(64'(load_addr)));
  corner_stride(program_h, code + 128, 40);
  corner_words(program_h, code, 0, 8);

  // Write responses held from the start
  quiet_traffic();
  l2_read_latency = 60;
  l2_b_gap_pct    = 100;
  corner_background(pair, program_h, 1'b0);
  corner_start();

  // D accepted and compared clean, no device read
  found = 1'b0;
  start = cycle;
  while (!found && cycle < start + 20_000) begin
    @(posedge clk);
    for (int i = 0; i < corner_data_log[pair].size(); i++) begin
      if (corner_data_log[pair][i].load && corner_data_log[pair][i].addr == load_addr) begin
        found      = 1'b1;
        load_cycle = corner_data_log[pair][i].cycle;
      end
    end
  end
  if (!found) begin
    fail("device load never accepted");
    return;
  end
  corner_wait_until(load_cycle + 8);
  if (corner_count_writes(pair, 0, cycle) != 1) fail("store not issued before the fence");
  if (corner_open_valid[pair][RD_KIND_DEV] && corner_open[pair][RD_KIND_DEV].issued) begin
    fail("device load issued before the store's write response");
  end

  // Shadow fault on the next fetch the main core presents
  found = 1'b0;
  start = cycle;
  while (!found && cycle < start + 2000) begin
    @(negedge clk);
    if (core_dcls[pair][ROLE_MAIN].fetch_req.valid === 1'b1) begin
      fault_cycle        = cycle + 2;
      shadow_fault[pair] = fault_in_cycle(FAULT_FETCH_ADDR, fault_cycle, 64'h40);
      found              = 1'b1;
    end
  end
  if (!found) begin
    fail("no fetch presented while the device load waited");
    return;
  end
  corner_wait_until(fault_cycle + 6);
  if (dcls_core[pair][ROLE_MAIN].rst_n !== 1'b0) begin
    fail("fetch-channel mismatch did not fence the pair");
    return;
  end

  // The drain waits for the store only
  wait_cycles(100);
  corner_status(pair, state, demoted, tokens);
  if (state != PAIR_DRAIN)
    fail($sformatf("state %s while the store waits for its response", state.name()));
  l2_b_gap_pct    = 0;
  l2_read_latency = 20;
  corner_wait_run(pair, 2000);

  wait_programs();

  // Device reads: none in the fenced run, one in the rerun
  rerun        = corner_runs[pair][1].released;
  fenced_reads = corner_count_reads(pair, '0, 0, rerun, 1'b1);
  rerun_reads  = corner_count_reads(pair, '0, rerun, cycle, 1'b1);
  $display("pair %0d: %0d device reads in the fenced run, %0d in the rerun", pair, fenced_reads,
           rerun_reads);
  if (fenced_reads != 0 || rerun_reads != 1) fail("device load not read once, in the rerun only");
  fenced_writes = corner_count_writes(pair, 0, rerun);
  rerun_writes  = corner_count_writes(pair, rerun, cycle);
  if (fenced_writes != 1 || rerun_writes != 1) fail("store not written exactly once per run");

  pop_records(pair, records, lost);
  if (records.size() != 1 || lost != 0) begin
    fail($sformatf("pair %0d: %0d records and %0d lost, expected one", pair, records.size(), lost));
  end else begin
    corner_check_record(pair, records[0], EVT_MISMATCH, 8'b001, 0, 0, '0, "fetch mismatch");
  end
  expected = '{default: 0};
  expected[EVT_MISMATCH] = 1;
  corner_expect_counters(pair, expected);
  reg_expect(pair_reg(pair, PAIR_STATUS), STATUS_RUNNING);
  corner_check_others(pair, 1'b0);
endtask

// ============================================================================
// test_rbreview_replay_diverge.svh : replayed device load that differs from the slot
// ============================================================================

// The restored core presents a different load: the log record is changed
// during the drain, once to a new address and once to a new size.
task automatic test_rbreview_replay_diverge();
  // verilog_format: off
  localparam int unsigned LOADS = 2;
  // verilog_format: on
  mln_tb_program                program_h;
  int unsigned                  pair;
  logic            [ADDR_W-1:0] code;
  logic            [ADDR_W-1:0] first_addr   [LOADS];
  logic            [ADDR_W-1:0] replay_addr  [LOADS];
  int unsigned                  load_index   [LOADS];
  logic            [      63:0] load_pc      [LOADS];
  longint unsigned              restored     [LOADS];
  longint unsigned              released     [LOADS];
  bit              [      63:0] value;
  bit              [      63:0] expected_state[GOLDEN_WORDS];
  rbreview_event_t              events        [$];
  int unsigned                  counts        [EVT_TYPES];

  pair           = rng.below(NUM_PAIRS);
  code           = corner_line(11, rng.range(0, 80));
  first_addr[0]  = RBREVIEW_DEVICE_WORD + ADDR_W'(8 * rng.range(64, 95));
  replay_addr[0] = first_addr[0] + 40'h100;
  first_addr[1]  = RBREVIEW_DEVICE_WORD + ADDR_W'(8 * rng.range(96, 127));
  replay_addr[1] = first_addr[1];

  program_h     = corner_program("rbreview_diverge");
  corner_words(program_h, code, 0, 8);
  load_index[0] = program_h.size();
  load_pc[0]    = 64'(code + 64);
  corner_device_load(program_h, code + 64, first_addr[0], corner_hash(64'(first_addr[0])));
  corner_words(program_h, code + 64, 1, 7);
  corner_loop(program_h, code + 128, 10);
  load_index[1] = program_h.size();
  load_pc[1]    = 64'(code + 192);
  corner_device_load(program_h, code + 192, first_addr[1], corner_hash(64'(first_addr[1])));
  corner_words(program_h, code + 192, 1, 7);
  corner_loop(program_h, code, 4);
  corner_put(replay_addr[0], corner_hash(64'(replay_addr[0])));

  randomize_traffic();
  shadow_fault[pair] = fault_on_record(FAULT_RETIRE_VALUE, load_index[0], RBREVIEW_VALUE_FLIP);
  rbreview_start(pair, program_h, 1'b1);

  for (int k = 0; k < LOADS; k++) begin
    mln_tb_commit_t rec;

    // Change the load while the pair drains
    rbreview_wait_fence(pair);
    rec = program_h.records[load_index[k]];
    if (k == 0) begin
      value        = corner_hash(64'(replay_addr[0]));
      rec.mem_addr = replay_addr[0];
    end else begin
      value        = corner_hash(64'(first_addr[1])) & size_mask(4);
      rec.mem_size = 4;
    end
    rec.mem_data = value;
    rec.rd_value = value;
    program_h.records[load_index[k]] = rec;
    if (k + 1 < LOADS) begin
      shadow_fault[pair] = fault_on_record(FAULT_RETIRE_VALUE, load_index[k+1],
                                           RBREVIEW_VALUE_FLIP);
    end
    rbreview_wait_runs(pair, k + 2);
    restored[k] = rbreview_restores[pair].size() > k ? rbreview_restores[pair][k].start : cycle;
    released[k] = corner_runs[pair][k+1].released;
  end
  wait_programs();

  for (int k = 0; k < LOADS; k++) begin
    string what;
    int    reads_before;
    int    reads_after;
    what = (k == 0) ? "new address" : "new size";
    rbreview_log_state(program_h, load_index[k], boot_addr[pair], expected_state);
    rbreview_check_restore(pair, k, expected_state, what);

    // The slot's load was read once, the new one is read after the release
    reads_before = rbreview_device_reads(pair, first_addr[k], 0, restored[k]);
    reads_after  = rbreview_device_reads(pair, replay_addr[k], released[k]);
    if (reads_before != 1 || reads_after != 1) begin
      fail($sformatf("%s: %0d reads of %h before the rollback, %0d of %h after it", what,
                     reads_before, first_addr[k], reads_after, replay_addr[k]));
    end
    if (rbreview_traces_at(pair, load_pc[k]) != 1) begin
      fail($sformatf("%s: load committed %0d times", what, rbreview_traces_at(pair, load_pc[k])));
    end
    events.push_back(rbreview_event(EVT_MISMATCH, 8'b100));
    events.push_back(rbreview_event(EVT_REPLAY_DIVERGE, 0, 0, replay_addr[k]));
  end

  rbreview_expect_records(pair, events, "at the end");
  counts                     = '{default: 0};
  counts[EVT_MISMATCH]       = LOADS;
  counts[EVT_REPLAY_DIVERGE] = LOADS;
  rbreview_expect_counters(pair, counts);
  rbreview_expect_status(pair, PAIR_RUN,
                         rbreview_retries_left(program_h.size() - load_index[LOADS-1], 1),
                         "at the end");
  corner_check_others(pair, 1'b1);
endtask

// ============================================================================
// test_rbreview_s4_replay_slot.svh : replay slot freeing and interrupt deferral
// ============================================================================

// Device load without placing its value in the image, for a load that reads
// what an older store wrote
function automatic void rbreview_device_load(mln_tb_program program_h, logic [ADDR_W-1:0] pc,
                                             logic [ADDR_W-1:0] addr, bit [63:0] value);
  mln_tb_commit_t rec;
  rec          = corner_blank(pc);
  rec.rd_file  = RD_X;
  rec.rd_index = 11;
  rec.rd_value = value;
  rec.mem      = MEM_LOAD;
  rec.mem_addr = addr;
  rec.mem_size = 8;
  rec.mem_data = value;
  corner_append(program_h, rec);
endfunction

task automatic test_rbreview_s4_replay_slot();
  // verilog_format: off
  localparam int unsigned ROLLBACKS = 2;
  // verilog_format: on
  mln_tb_program                program_h;
  int unsigned                  pair;
  logic            [ADDR_W-1:0] code;
  logic            [ADDR_W-1:0] load_addr;
  bit              [      63:0] first_value;
  bit              [      63:0] second_value;
  int unsigned                  load_index;
  logic            [      63:0] load_pc;
  logic            [      63:0] reload_pc;
  longint unsigned              released      [ROLLBACKS+1];
  longint unsigned              restored      [ROLLBACKS];
  longint unsigned              retired       [ROLLBACKS+1];
  longint unsigned              low_from;
  bit              [      63:0] expected_state[GOLDEN_WORDS];
  rbreview_event_t              events        [$];
  int unsigned                  counts        [EVT_TYPES];

  pair         = rng.below(NUM_PAIRS);
  code         = corner_line(6, rng.range(0, 80));
  load_addr    = RBREVIEW_DEVICE_WORD + ADDR_W'(8 * rng.range(32, 63));
  first_value  = corner_hash(64'(load_addr) ^ 64'h5A);
  second_value = corner_hash(64'(load_addr) ^ 64'hA5);

  // Load L, a device store to the same word, and a second load of it
  program_h  = corner_program("rbreview_s4");
  corner_words(program_h, code, 0, 8);
  load_index = program_h.size();
  load_pc    = 64'(code + 64);
  corner_device_load(program_h, code + 64, load_addr, first_value);
  corner_words(program_h, code + 64, 1, 7);
  corner_loop(program_h, code + 128, 12);
  corner_store(program_h, code + 192, load_addr, second_value);
  reload_pc = 64'(code + 200);
  rbreview_device_load(program_h, code + 200, load_addr, second_value);
  corner_words(program_h, code + 192, 2, 6);
  corner_loop(program_h, code, 4);

  randomize_traffic();
  shadow_fault[pair] = fault_on_record(FAULT_RETIRE_VALUE, load_index, RBREVIEW_VALUE_FLIP);
  rbreview_start(pair, program_h, 1'b1);

  // L's own record mismatches twice, before and after its first replay
  for (int k = 0; k < ROLLBACKS; k++) begin
    rbreview_wait_restore(pair, k);
    if (rbreview_restores[pair].size() <= k) return;
    if (k + 1 < ROLLBACKS) begin
      shadow_fault[pair] = fault_on_record(FAULT_RETIRE_VALUE, load_index, RBREVIEW_VALUE_FLIP);
    end
    rbreview_wait_runs(pair, k + 2);
  end
  wait_programs();

  for (int k = 0; k <= ROLLBACKS; k++) begin
    released[k] = corner_runs[pair][k].released;
    retired[k]  = rbreview_retire_cycle(pair, load_pc, released[k]);
    if (k < ROLLBACKS) restored[k] = rbreview_restores[pair][k].start;
    if (retired[k] == 0) fail($sformatf("run %0d: main core never retired L", k));
  end

  // Every restore returns to L
  for (int k = 0; k < ROLLBACKS; k++) begin
    rbreview_log_state(program_h, load_index, boot_addr[pair], expected_state);
    rbreview_check_restore(pair, k, expected_state, $sformatf("restore %0d", k));
  end

  // L read once, answered from the slot in both replays; the load after
  // the store is a new read
  if (rbreview_device_reads(pair, load_addr, 0, restored[0]) != 1 ||
      rbreview_device_reads(pair, load_addr, restored[0], retired[ROLLBACKS] + 1) != 0) begin
    fail($sformatf("%0d bus reads of %h for L, %0d of them after the first rollback",
                   rbreview_device_reads(pair, load_addr, 0, retired[ROLLBACKS] + 1), load_addr,
                   rbreview_device_reads(pair, load_addr, restored[0], retired[ROLLBACKS] + 1)));
  end
  if (rbreview_device_reads(pair, load_addr, retired[ROLLBACKS] + 1) != 1) begin
    fail($sformatf("%0d bus reads for the load at %h after L committed",
                   rbreview_device_reads(pair, load_addr, retired[ROLLBACKS] + 1), reload_pc));
  end
  if (rbreview_traces_at(pair, load_pc) != 1 || rbreview_traces_at(pair, reload_pc) != 1) begin
    fail($sformatf("L committed %0d times, the second load %0d times",
                   rbreview_traces_at(pair, load_pc), rbreview_traces_at(pair, reload_pc)));
  end

  // irq_defer: low in the first run, high in each replay until L's record
  // is compared, and low from the cycle after L commits
  if (rbreview_defer_find(pair, 1'b1, released[0], restored[0]) != 0) begin
    fail($sformatf("irq_defer high in cycle %0d of the first run",
                   rbreview_defer_find(pair, 1'b1, released[0], restored[0])));
  end
  for (int k = 1; k <= ROLLBACKS; k++) begin
    longint unsigned low;
    low = rbreview_defer_find(pair, 1'b0, released[k], retired[k] + RBREVIEW_DEFER_LAG);
    if (low != 0) begin
      fail($sformatf("replay %0d: irq_defer low in cycle %0d, L released in %0d, retired in %0d",
                     k, low, released[k], retired[k]));
    end
  end
  low_from = retired[ROLLBACKS] + RBREVIEW_DEFER_LAG;
  if (rbreview_defer_at(pair, low_from) !== 1'b0 ||
      rbreview_defer_find(pair, 1'b1, low_from, cycle) != 0) begin
    fail($sformatf("irq_defer not low from cycle %0d, %0d cycles after L retired",
                   low_from, RBREVIEW_DEFER_LAG));
  end

  events.push_back(rbreview_event(EVT_MISMATCH, 8'b100));
  events.push_back(rbreview_event(EVT_MISMATCH, 8'b100));
  rbreview_expect_records(pair, events, "at the end");
  counts               = '{default: 0};
  counts[EVT_MISMATCH] = ROLLBACKS;
  rbreview_expect_counters(pair, counts);
  rbreview_expect_status(pair, PAIR_RUN, 0, "at the end");
  corner_check_others(pair, 1'b1);
endtask

// ============================================================================
// test_rbreview_s4_trap_at_load.svh : trap at the replayed load's PC ends in HELD
// ============================================================================

// After a rollback to device load L, L's cached word is given a double-bit
// error and its refetch fails, so the restored core traps at L's PC before
// the slot has answered L.
task automatic test_rbreview_s4_trap_at_load();
  mln_tb_program                   program_h;
  int unsigned                     pair;
  logic               [ADDR_W-1:0] code;
  logic               [ADDR_W-1:0] load_addr;
  logic               [ADDR_W-1:0] load_pc;
  int unsigned                     load_index;
  int                              way;
  int unsigned                     position;
  longint unsigned                 restart;
  longint unsigned                 low;
  mln_tb_error_rule_t              rule;
  rbreview_event_t                 events[$];
  int unsigned                     counts[EVT_TYPES];

  pair      = rng.below(NUM_PAIRS);
  code      = corner_line(14, rng.range(0, 80));
  load_addr = RBREVIEW_DEVICE_WORD + ADDR_W'(8 * rng.range(128, 159));
  load_pc   = code + 64;
  position  = rng.below(ECC_CODE_W - 1);

  program_h  = corner_program("rbreview_s4_trap");
  corner_words(program_h, code, 0, 8);
  load_index = program_h.size();
  corner_device_load(program_h, load_pc, load_addr, corner_hash(64'(load_addr) ^ 64'h77));
  corner_words(program_h, load_pc, 1, 7);
  corner_loop(program_h, code + 128, 10);

  randomize_traffic();
  fatal_ok[pair]         = 1'b1;
  fetch_error_trap[pair] = 1'b1;
  trap_vector[pair]      = 64'(corner_line(15, 3));
  shadow_fault[pair]     = fault_on_record(FAULT_RETIRE_VALUE, load_index, RBREVIEW_VALUE_FLIP);
  rbreview_start(pair, program_h, 1'b1);

  // While the restore streams, break L's cached word and its refetch
  rbreview_wait_restore(pair, 0);
  if (rbreview_restores[pair].size() == 0) return;
  way = corner_way_of(pair, load_pc);
  if (way < 0) begin
    fail($sformatf("line of %h not found in the cache after the rollback", load_pc));
    return;
  end
  corner_flip_word(pair, way, load_pc, position);
  corner_flip_word(pair, way, load_pc, position + 1);
  rule.id        = {PAIR_W'(pair), 2'b00};
  rule.id_mask   = 4'b1110;
  rule.addr      = load_pc;
  rule.addr_mask = CORNER_LINE_MASK;
  rule.beat      = 0;
  rule.resp      = AXI_RESP_SLVERR;
  rule.count     = 1;
  l2_read_errors.push_back(rule);

  // The trap record at L's PC commits before the slot answers L: HELD
  rbreview_wait_runs(pair, 2);
  restart = corner_runs[pair][1].released;
  wait_cycles(600);
  if (dcls_core[pair][ROLE_MAIN].rst_n !== 1'b0 || corner_runs[pair].size() != 2) begin
    fail("pair not held after the trap at the load's PC");
  end
  if (rbreview_device_reads(pair, load_addr) != 1) begin
    fail($sformatf("%0d bus reads of %h, expected one", rbreview_device_reads(pair, load_addr),
                   load_addr));
  end
  if (corner_load_rsp[pair].size() > 0 && corner_load_rsp[pair][$].cycle >= restart) begin
    fail("replayed load answered although the core trapped first");
  end
  low = rbreview_defer_find(pair, 1'b0, restart, corner_fence_cycle[pair]);
  if (corner_fence_cycle[pair] <= restart) fail("no fence after the restart");
  else if (low != 0) fail($sformatf("irq_defer low in cycle %0d, before the trap committed", low));
  rbreview_expect_status(pair, PAIR_HELD, -1, "after the trap");
  events.push_back(rbreview_event(EVT_MISMATCH, 8'b100));
  events.push_back('{kind: EVT_DATA_DOUBLE, syndrome: -1, set: set_of(load_pc), addr: load_pc});
  events.push_back(rbreview_event(EVT_FILL_ERROR, 0, set_of(load_pc), load_pc & CORNER_LINE_MASK));
  events.push_back(rbreview_event(EVT_HELD));
  rbreview_expect_records(pair, events, "after the trap");
  counts                  = '{default: 0};
  counts[EVT_MISMATCH]    = 1;
  counts[EVT_DATA_DOUBLE] = 1;
  counts[EVT_FILL_ERROR]  = 1;
  counts[EVT_HELD]        = 1;
  rbreview_expect_counters(pair, counts);

  // A pair reset runs the program again, with one new read of the device
  fetch_error_trap[pair] = 1'b0;
  rbreview_pair_reset(pair);
  corner_wait_run(pair);
  wait_programs();
  if (rbreview_device_reads(pair, load_addr) != 2) begin
    fail($sformatf("%0d bus reads of %h after the rerun, expected two",
                   rbreview_device_reads(pair, load_addr), load_addr));
  end
  rbreview_expect_status(pair, PAIR_RUN, 0, "after the rerun");
  corner_check_others(pair, 1'b1);
endtask

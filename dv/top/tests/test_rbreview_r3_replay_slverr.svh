// ============================================================================
// test_rbreview_r3_replay_slverr.svh : SLVERR device load replayed from the slot
// ============================================================================

task automatic test_rbreview_r3_replay_slverr();
  mln_tb_program                   program_h;
  int unsigned                     pair;
  logic               [ADDR_W-1:0] code;
  logic               [ADDR_W-1:0] load_addr;
  int unsigned                     load_index;
  longint unsigned                 start;
  longint unsigned                 fault_cycle;
  longint unsigned                 restart;
  longint unsigned                 rerun;
  bit                 [      63:0] expected_state[GOLDEN_WORDS];
  bit                              presented;
  mln_tb_error_rule_t              rule;
  rbreview_event_t                 events        [$];
  int unsigned                     counts        [EVT_TYPES];

  pair      = rng.below(NUM_PAIRS);
  code      = corner_line(1, rng.range(0, 80));
  load_addr = RBREVIEW_DEVICE_WORD + ADDR_W'(8 * rng.range(0, 31));

  // Load L, then cold lines so that the main core keeps fetching past it
  program_h  = corner_program("rbreview_r3");
  corner_words(program_h, code, 0, 8);
  load_index = program_h.size();
  corner_device_load(program_h, code + 64, load_addr, corner_hash(64'(load_addr) ^ 64'h33));
  corner_words(program_h, code + 64, 1, 7);
  corner_stride(program_h, code + 128, 40);
  corner_words(program_h, code, 0, 8);

  randomize_traffic();
  load_error_ok[pair] = 1'b1;
  rule.id             = {PAIR_W'(pair), 2'(RD_KIND_DEV)};
  rule.id_mask        = 4'b1111;
  rule.addr           = load_addr;
  rule.addr_mask      = '1;
  rule.beat           = 0;
  rule.resp           = AXI_RESP_SLVERR;
  rule.count          = 1;
  l2_read_errors.push_back(rule);
  rbreview_start(pair, program_h, 1'b1);

  // Mismatch once L is on the bus
  start = cycle;
  while (!(corner_open_valid[pair][RD_KIND_DEV] && corner_open[pair][RD_KIND_DEV].issued) &&
         rbreview_device_reads(pair, load_addr) == 0 && cycle < start + 50_000) begin
    @(posedge clk);
  end
  if (rbreview_device_reads(pair, load_addr) == 0) begin
    fail("device load never issued");
    return;
  end
  rbreview_fault_next_fetch(pair, fault_cycle);
  if (fault_cycle == 0) return;
  $display("%0t device load issued, fetch mismatch forced in cycle %0d", $time, fault_cycle);

  // Restore to L, then L answered from the slot with its error flag
  rbreview_wait_runs(pair, 2);
  restart = corner_runs[pair][1].released;
  rbreview_log_state(program_h, load_index, boot_addr[pair], expected_state);
  rbreview_check_restore(pair, 0, expected_state, "restore before the replay");
  start = cycle;
  while (cycle < start + 2000 &&
         !(corner_load_rsp[pair].size() > 0 && corner_load_rsp[pair][$].cycle >= restart)) begin
    @(posedge clk);
  end
  if (corner_load_rsp[pair].size() == 0 || corner_load_rsp[pair][$].cycle < restart) begin
    fail("replayed device load never answered");
  end else if (corner_load_rsp[pair][$].error !== 1'b1) begin
    fail("replayed device load answered without the error flag");
  end
  presented = 1'b0;
  for (int i = 0; i < corner_data_log[pair].size(); i++) begin
    if (corner_data_log[pair][i].cycle >= restart && corner_data_log[pair][i].load &&
        corner_data_log[pair][i].addr == load_addr) begin
      presented = 1'b1;
    end
  end
  if (!presented) fail("restored core never presented the device load again");

  // One bus read in all, no new event
  wait_cycles(300);
  if (rbreview_device_reads(pair, load_addr) != 1) begin
    fail($sformatf("%0d bus reads of %h for one device load", rbreview_device_reads(pair, load_addr
                   ), load_addr));
  end
  if (corner_trace_count[pair] != load_index) begin
    fail($sformatf("%0d records committed, expected %0d", corner_trace_count[pair], load_index));
  end
  rbreview_expect_status(pair, PAIR_RUN, 1, "after the replay");
  events.push_back(rbreview_event(EVT_MISMATCH, 8'b001));
  events.push_back(rbreview_event(EVT_LOAD_ERROR, 0, 0, load_addr));
  rbreview_expect_records(pair, events, "after the replay");
  counts                 = '{default: 0};
  counts[EVT_MISMATCH]   = 1;
  counts[EVT_LOAD_ERROR] = 1;
  rbreview_expect_counters(pair, counts);

  // Pair reset: a new run reads the device again
  rbreview_pair_reset(pair);
  corner_wait_run(pair);
  rerun = cycle;
  wait_programs();
  if (rbreview_device_reads(pair, load_addr, rerun) != 1) begin
    fail($sformatf("%0d bus reads of %h in the rerun",
                   rbreview_device_reads(pair, load_addr, rerun), load_addr));
  end
  if (corner_load_rsp[pair][$].error !== 1'b0) fail("rerun device load answered with an error");
  rbreview_expect_counters(pair, counts);
  rbreview_expect_status(pair, PAIR_RUN, 0, "after the rerun");
  corner_check_others(pair, 1'b1);
endtask

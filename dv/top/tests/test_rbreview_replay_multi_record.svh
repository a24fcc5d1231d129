// ============================================================================
// test_rbreview_replay_multi_record.svh : device load right behind a trap
// ============================================================================

// The load issues while the commit queue still releases the four records of
// the trap before it, so a slot that took its PC from the queue's output
// would hold the trap's PC and be freed by it.
task automatic test_rbreview_replay_multi_record();
  mln_tb_program                program_h;
  int unsigned                  pair;
  logic            [ADDR_W-1:0] code;
  logic            [ADDR_W-1:0] handler;
  logic            [ADDR_W-1:0] load_addr;
  logic            [ADDR_W-1:0] load_pc;
  int unsigned                  load_index;
  longint unsigned              restart;
  longint unsigned              issue;
  longint unsigned              trap_out;
  bit              [      63:0] expected_state[GOLDEN_WORDS];
  rbreview_event_t              events        [$];
  int unsigned                  counts        [EVT_TYPES];

  pair      = rng.below(NUM_PAIRS);
  code      = corner_line(16, rng.range(0, 60));
  handler   = corner_line(17, rng.range(64, 120));
  load_addr = RBREVIEW_DEVICE_WORD + ADDR_W'(8 * rng.range(160, 191));
  load_pc   = handler + 32;

  // Trap, its handler, then the load as the handler's fifth instruction,
  // straight after the four-record mret stand-in
  program_h = corner_program("rbreview_multi_record");
  corner_loop(program_h, code, 2);
  rbreview_csr_instruction(program_h, code + 64,
                           {RBREVIEW_SLOT_MEPC, RBREVIEW_SLOT_MCAUSE, RBREVIEW_SLOT_MTVAL,
                            RBREVIEW_SLOT_MSTATUS},
                           {64'(code + 64), 64'h2, 64'h0, 64'h1880});
  corner_words(program_h, handler, 0, 3);
  rbreview_csr_instruction(program_h, handler + 24,
                           {RBREVIEW_SLOT_MSCRATCH, RBREVIEW_SLOT_MEPC, RBREVIEW_SLOT_MCAUSE,
                            RBREVIEW_SLOT_MSTATUS},
                           {64'h5A5A, 64'(code + 72), 64'h0, 64'h0080});
  load_index = program_h.size();
  corner_device_load(program_h, load_pc, load_addr, corner_hash(64'(load_addr) ^ 64'h99));
  corner_words(program_h, handler, 5, 3);
  corner_words(program_h, code + 64, 1, 7);
  corner_loop(program_h, code, 12);

  quiet_traffic();
  shadow_fault[pair] = fault_on_record(FAULT_RETIRE_VALUE, load_index, RBREVIEW_VALUE_FLIP);
  rbreview_start(pair, program_h, 1'b1);
  wait_programs();

  if (corner_runs[pair].size() != 2 || rbreview_restores[pair].size() != 1) begin
    fail($sformatf("%0d releases and %0d restores, expected two and one", corner_runs[pair].size(),
                   rbreview_restores[pair].size()));
    return;
  end
  restart = corner_runs[pair][1].released;
  rbreview_log_state(program_h, load_index, boot_addr[pair], expected_state);
  rbreview_check_restore(pair, 0, expected_state, "restore to the load");

  // The load issued while the trap's records still left the commit queue
  issue    = 0;
  trap_out = 0;
  foreach (corner_reads[i]) begin
    if (corner_reads[i].pair == pair && corner_reads[i].kind == RD_KIND_DEV && issue == 0) begin
      issue = corner_reads[i].request;
    end
  end
  for (int i = 0; i < rbreview_traces[pair].size(); i++) begin
    if (rbreview_traces[pair][i].retire.pc == 64'(handler + 24) &&
        rbreview_traces[pair][i].retire.last === 1'b1 && trap_out == 0) begin
      trap_out = rbreview_traces[pair][i].cycle;
    end
  end
  $display("load requested its read in cycle %0d, the last record before it left in %0d", issue,
           trap_out);
  if (issue == 0 || trap_out == 0 || issue > trap_out) begin
    fail("the load did not issue while the records before it were still queued");
  end

  // One read, the replay answered from the slot
  if (rbreview_device_reads(pair, load_addr) != 1) begin
    fail($sformatf("%0d bus reads of %h, expected one", rbreview_device_reads(pair, load_addr),
                   load_addr));
  end
  if (rbreview_traces_at(pair, load_pc) != 1) begin
    fail($sformatf("load committed %0d times", rbreview_traces_at(pair, load_pc)));
  end
  if (corner_load_rsp[pair].size() == 0 || corner_load_rsp[pair][$].cycle < restart) begin
    fail("replayed load never answered");
  end

  events.push_back(rbreview_event(EVT_MISMATCH, 8'b100));
  rbreview_expect_records(pair, events, "at the end");
  counts               = '{default: 0};
  counts[EVT_MISMATCH] = 1;
  rbreview_expect_counters(pair, counts);
  corner_check_others(pair, 1'b1);
endtask

// ============================================================================
// test_rbreview_r4_third_record.svh : mismatch on the third record of a trap
// ============================================================================

// verilog_format: off
localparam logic [CSR_SLOT_W-1:0] RBREVIEW_SLOT_MSTATUS  = 4'd1;
localparam logic [CSR_SLOT_W-1:0] RBREVIEW_SLOT_MEPC     = 4'd2;
localparam logic [CSR_SLOT_W-1:0] RBREVIEW_SLOT_MCAUSE   = 4'd3;
localparam logic [CSR_SLOT_W-1:0] RBREVIEW_SLOT_MTVAL    = 4'd4;
localparam logic [CSR_SLOT_W-1:0] RBREVIEW_SLOT_MSCRATCH = 4'd7;
// verilog_format: on

// Instruction writing the given CSR slots, one record each, the last of
// them also carrying the register write
function automatic void rbreview_csr_instruction(mln_tb_program program_h, logic [ADDR_W-1:0] pc,
                                                 logic [CSR_SLOT_W-1:0] slots[$],
                                                 bit [63:0] values[$]);
  mln_tb_commit_t rec;
  rec           = corner_blank(pc);
  rec.rd_file   = RD_X;
  rec.rd_index  = 1 + corner_record_serial % 31;
  rec.rd_value  = corner_hash(64'(pc) ^ 64'(corner_record_serial) ^ 64'hC5);
  rec.csr_count = slots.size();
  foreach (slots[k]) begin
    rec.csr_slot[k]  = slots[k];
    rec.csr_value[k] = values[k];
  end
  corner_append(program_h, rec);
endfunction

// An illegal instruction traps (mepc, mcause, mtval, mstatus), the handler
// writes mscratch and returns with an mret that restores mstatus
function automatic void rbreview_trap(mln_tb_program program_h, logic [ADDR_W-1:0] pc,
                                      logic [ADDR_W-1:0] handler, bit [63:0] cause);
  rbreview_csr_instruction(program_h, pc,
                           {RBREVIEW_SLOT_MEPC, RBREVIEW_SLOT_MCAUSE, RBREVIEW_SLOT_MTVAL,
                            RBREVIEW_SLOT_MSTATUS},
                           {64'(pc), cause, corner_hash(64'(pc)), 64'h1880});
  corner_alu(program_h, handler);
  rbreview_csr_instruction(program_h, handler + 8, {RBREVIEW_SLOT_MSCRATCH},
                           {corner_hash(64'(pc) ^ cause)});
  corner_alu(program_h, handler + 16);
  rbreview_csr_instruction(program_h, handler + 24, {RBREVIEW_SLOT_MSTATUS}, {64'h0080});
endfunction

task automatic test_rbreview_r4_third_record();
  // verilog_format: off
  localparam int unsigned TRAPS      = 2;
  localparam int unsigned TRAP_PARTS = 4;
  localparam int unsigned FAULT_PART = 2;
  // verilog_format: on
  mln_tb_program                program_h;
  int unsigned                  pair;
  logic            [ADDR_W-1:0] code;
  logic            [ADDR_W-1:0] handler;
  logic            [      63:0] trap_pc      [TRAPS];
  int unsigned                  trap_index   [TRAPS];
  longint unsigned              restart;
  logic            [CSR_SLOT_W-1:0] expected_slot [TRAP_PARTS];
  bit              [      63:0] expected_state[GOLDEN_WORDS];
  rbreview_event_t              events        [$];
  int unsigned                  counts        [EVT_TYPES];

  pair          = rng.below(NUM_PAIRS);
  code          = corner_line(12, rng.range(0, 60));
  handler       = corner_line(13, rng.range(64, 120));
  expected_slot = '{RBREVIEW_SLOT_MEPC, RBREVIEW_SLOT_MCAUSE, RBREVIEW_SLOT_MTVAL,
                    RBREVIEW_SLOT_MSTATUS};

  // Two traps, the second after the first has left values in the CSR slots
  program_h = corner_program("rbreview_r4");
  corner_loop(program_h, code, 3);
  for (int k = 0; k < TRAPS; k++) begin
    trap_pc[k]    = 64'(code + 64 + 64 * k);
    corner_words(program_h, code + 64 + 64 * k, 1, 7);
    trap_index[k] = program_h.size();
    rbreview_trap(program_h, code + 64 + 64 * k, handler, 64'h2 + 64'(k));
    corner_words(program_h, code + 64 + 64 * k, 1, 7);
  end
  corner_loop(program_h, code, 3);

  // Fault on the third record of the second trap
  randomize_traffic();
  shadow_fault[pair]      = fault_on_record(FAULT_RETIRE_PC, trap_index[1], 64'h100);
  shadow_fault[pair].part = FAULT_PART;
  rbreview_start(pair, program_h, 1'b1);
  wait_programs();

  if (!shadow_fault[pair].fired) fail("shadow fault never applied");
  if (corner_runs[pair].size() != 2 || rbreview_restores[pair].size() != 1) begin
    fail($sformatf("%0d releases and %0d restores, expected two and one", corner_runs[pair].size(),
                   rbreview_restores[pair].size()));
    return;
  end
  restart = corner_runs[pair][1].released;
  rbreview_log_state(program_h, trap_index[1], boot_addr[pair], expected_state);
  rbreview_check_restore(pair, 0, expected_state, "restore before the cut trap");

  // Each trap's four records on the verified stream once and in order, the
  // cut one only after the restart
  for (int k = 0; k < TRAPS; k++) begin
    int unsigned part;
    part = 0;
    for (int i = 0; i < rbreview_traces[pair].size(); i++) begin
      rbreview_retire_t seen;
      seen = rbreview_traces[pair][i];
      if (seen.retire.pc != trap_pc[k]) continue;
      if (part >= TRAP_PARTS || seen.retire.csr_valid !== 1'b1 ||
          seen.retire.csr_slot != expected_slot[part] ||
          seen.retire.last !== (part == TRAP_PARTS - 1)) begin
        fail($sformatf("trap %0d: record %0d on the stream has csr %b slot %0d last %b", k, part,
                       seen.retire.csr_valid, seen.retire.csr_slot, seen.retire.last));
      end
      if (k == 1 && seen.cycle < restart) begin
        fail($sformatf("trap %0d: record %0d left in cycle %0d, before the restart in %0d", k,
                       part, seen.cycle, restart));
      end
      part++;
    end
    if (part != TRAP_PARTS) begin
      fail($sformatf("trap %0d: %0d records on the stream, expected %0d", k, part, TRAP_PARTS));
    end
  end
  if (corner_trace_count[pair] != rbreview_record_total(program_h)) begin
    fail($sformatf("%0d records on the stream, the log has %0d", corner_trace_count[pair],
                   rbreview_record_total(program_h)));
  end

  events.push_back(rbreview_event(EVT_MISMATCH, 8'b100));
  rbreview_expect_records(pair, events, "at the end");
  counts               = '{default: 0};
  counts[EVT_MISMATCH] = 1;
  rbreview_expect_counters(pair, counts);
  corner_check_others(pair, 1'b1);
endtask

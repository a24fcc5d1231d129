// ============================================================================
// test_rollback_csr.svh : rollbacks across multi-record CSR instructions
// ============================================================================

// Instruction that writes count CSR slots (one record each) and a register
function automatic void program_csr_instruction(mln_tb_program program_h, logic [ADDR_W-1:0] pc,
                                                int unsigned count);
  mln_tb_commit_t rec;
  rec           = corner_blank(pc);
  rec.rd_file   = RD_X;
  rec.rd_index  = 1 + corner_record_serial % 31;
  rec.rd_value  = corner_hash(64'(pc) ^ 64'(corner_record_serial) ^ 64'h5A);
  rec.csr_count = count;
  for (int unsigned k = 0; k < count && k < RECORDS_MAX; k++) begin
    rec.csr_slot[k]  = 4'(rng.below(CSR_SLOTS));
    rec.csr_value[k] = corner_hash(64'(pc) + 64'(k) + 64'(corner_record_serial) * 7);
  end
  corner_append(program_h, rec);
endfunction

// A loop of eight-word lines in which every third instruction writes one to
// four CSR slots. Faults land on every record part, so restores cut
// instructions after any of their records and must bring back the CSR slots.
task automatic test_rollback_csr_restore();
  localparam int unsigned LINES  = 24;
  localparam int unsigned FAULTS = 10;
  mln_tb_program program_h;
  int unsigned   pair;
  int unsigned   counts[EVT_TYPES];
  int unsigned   multi;

  pair      = rng.below(NUM_PAIRS);
  program_h = corner_program("csr_loop");
  multi     = 0;
  for (int unsigned pass = 0; pass < 16; pass++) begin
    for (int unsigned line = 0; line < LINES; line++) begin
      for (int unsigned word = 0; word < 8; word++) begin
        logic [ADDR_W-1:0] pc;
        pc = corner_line(line % 3, 16 + line) + ADDR_W'(8 * word);
        if ((line * 8 + word) % 3 == 0) begin
          program_csr_instruction(program_h, pc, rng.range(1, RECORDS_MAX));
          multi++;
        end else begin
          corner_alu(program_h, pc);
        end
      end
    end
  end

  // Faults spaced past the retry window, on a record part of a CSR instruction
  clear_fault_plans();
  for (int unsigned i = 0; i < FAULTS; i++) begin
    mln_tb_fault_t fault;
    fault      = fault_on_record(FAULT_FIELDS[3+rng.below(4)], (i == 0) ? rng.range(10, 60) :
                                 2 * RETRY_WINDOW_RESET + 16 + rng.below(80), 64'h1 << rng.below(64));
    fault.part = rng.below(RECORDS_MAX);
    fault_plan[pair].push_back(fault);
  end

  randomize_traffic();
  corner_background(pair, program_h, 1'b1);
  corner_start(1'b0);
  wait_programs();

  for (int k = 1; k < EVT_TYPES; k++) read_counter(pair, mln_event_e'(k), counts[k]);
  $display("pair %0d: %0d instructions, %0d with CSR writes, %0d faults, %0d rollbacks", pair,
           program_h.size(), multi, faults_fired[pair], pair_ref[pair].rollbacks);
  if (faults_fired[pair] != FAULTS || pair_ref[pair].rollbacks != FAULTS ||
      counts[EVT_MISMATCH] != FAULTS) begin
    fail($sformatf("pair %0d: %0d faults fired, %0d rollbacks, %0d mismatch events, expected %0d",
                   pair, faults_fired[pair], pair_ref[pair].rollbacks, counts[EVT_MISMATCH],
                   FAULTS));
  end
  for (int k = 1; k < EVT_TYPES; k++) begin
    mln_event_e kind;
    kind = mln_event_e'(k);
    if (kind != EVT_MISMATCH && counts[k] != 0) begin
      fail($sformatf("pair %0d: %0d events of type %s", pair, counts[k], kind.name()));
    end
  end
  expect_recovery(pair, FAULTS, FAULTS);
  corner_check_others(pair, 1'b1);
endtask

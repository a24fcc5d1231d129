// ============================================================================
// test_load_beside_record.svh : device loads beside the older final record
// ============================================================================

// The L2 holds every write response and lets exactly one through each time
// the main core has waited HOLD_CYCLES on a data request or a device load.
// The store buffer therefore stays full while stores arrive, and the status
// load after the stores of each round of device_regs meets data_ready low
// beside the final record of the instruction before it.
task automatic test_load_beside_record();
  // verilog_format: off
  localparam int unsigned HOLD_CYCLES    = 12;
  localparam int unsigned DRAIN_CYCLES   = 400;
  localparam int unsigned ROUNDS         = 12;
  localparam int unsigned WAITING_FLOOR  = ROUNDS;
  localparam int unsigned TAKEN_FLOOR    = ROUNDS;
  // verilog_format: on
  int unsigned   pair;
  int unsigned   open_pct;
  int unsigned   waited;
  bit            load_open;
  bit            releasing;
  bit            done;
  int unsigned   releases;
  int unsigned   beside_waiting;
  int unsigned   beside_taken;
  int unsigned   device_loads;
  mln_tb_program program_h;

  pair = rng.below(NUM_PAIRS);

  // Traffic and the hold of B
  if ($test$plusargs("BUSY")) randomize_traffic();
  else quiet_traffic();
  open_pct     = l2_b_gap_pct;
  l2_b_gap_pct = 100;

  for (int p = 0; p < NUM_PAIRS; p++) begin
    assign_program(p, "");
    load_beside_record[p] = 1'b1;
  end
  assign_program(pair, "device_regs");
  program_h = pair_program[pair];
  device_loads = 0;
  for (int unsigned i = 0; i < program_h.size(); i++) begin
    if (program_h.is_device_load(i, DEVICE_BASE_RESET, DEVICE_MASK_RESET)) device_loads++;
  end
  $display("pair %0d: %0d device loads, %0d stores", pair, device_loads, program_h.store_count);

  block_reset();
  first_access_after_block_reset();

  // Run, count and release one write response per stall
  waited         = 0;
  load_open      = 1'b0;
  releasing      = 1'b0;
  releases       = 0;
  beside_waiting = 0;
  beside_taken   = 0;
  done           = 1'b0;
  fork
    begin
      wait_programs();
      done = 1'b1;
    end
    while (!done) begin
      mln_core_out_t out;
      mln_core_in_t  in;
      @(negedge clk);
      out = core_dcls[pair][ROLE_MAIN];
      in  = dcls_core[pair][ROLE_MAIN];

      if (in.rst_n === 1'b1 && out.retire.valid === 1'b1 && out.retire.last === 1'b1 &&
          out.data_req.valid === 1'b1 && out.data_req.load === 1'b1) begin
        if (in.data_ready === 1'b0) begin
          beside_waiting++;
          $display("%0t cycle %0d: load of %h waits beside the record of pc %h", $time, cycle,
                   out.data_req.addr, out.retire.pc);
        end else begin
          beside_taken++;
        end
      end

      if (in.rst_n !== 1'b1 || in.load_rsp.valid === 1'b1) load_open = 1'b0;
      if (in.rst_n === 1'b1 && out.data_req.valid === 1'b1 && out.data_req.load === 1'b1 &&
          in.data_ready === 1'b1) begin
        load_open = 1'b1;
      end

      if (releasing && axi_b.valid === 1'b1 && axi_b.id[AXI_ID_W-1:AXI_KIND_W] == PAIR_W'(pair)) begin
        releasing = 1'b0;
        waited    = 0;
        releases++;
      end
      if (in.rst_n !== 1'b1 || core_finished[pair][ROLE_MAIN]) begin
        releasing = 1'b1;
      end else if (!releasing) begin
        if ((out.data_req.valid === 1'b1 && in.data_ready !== 1'b1) || load_open) waited++;
        else waited = 0;
        if (waited >= HOLD_CYCLES) releasing = 1'b1;
      end
      l2_b_gap_pct = releasing ? open_pct : 100;
    end
  join

  l2_b_gap_pct = open_pct;
  wait_cycles(DRAIN_CYCLES);
  $display("pair %0d: %0d loads beside a final record with data_ready low, %0d with it high, %0d write responses released",
           pair, beside_waiting, beside_taken, releases);

  // Stimulus reached
  if (beside_waiting < WAITING_FLOOR) begin
    fail($sformatf("%0d device loads waited beside a final record, expected at least %0d",
                   beside_waiting, WAITING_FLOOR));
  end
  if (beside_taken < TAKEN_FLOOR) begin
    fail($sformatf("%0d device loads were taken beside a final record, expected at least %0d",
                   beside_taken, TAKEN_FLOOR));
  end

  // Streams against the log
  if (pair_ref[pair].trace_index != program_h.size()) begin
    fail($sformatf("%0d of %0d records verified", pair_ref[pair].trace_index, program_h.size()));
  end
  if (pair_ref[pair].stores_written != program_h.store_count) begin
    fail($sformatf("%0d stores written, the log has %0d", pair_ref[pair].stores_written,
                   program_h.store_count));
  end
  if (pair_ref[pair].loads_read != device_loads) begin
    fail($sformatf("%0d device reads, the log has %0d device loads", pair_ref[pair].loads_read,
                   device_loads));
  end
  for (int p = 0; p < NUM_PAIRS; p++) begin
    load_beside_record[p] = 1'b0;
    check_no_events(p);
  end
endtask

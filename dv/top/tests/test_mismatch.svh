// ============================================================================
// test_mismatch.svh : forced shadow mismatches on a record and a store
// ============================================================================

// Pair 1 gets a wrong register value on one record, pair 3 wrong store data.
// Each pair is fenced, cleared and reruns its program from the start.
task automatic test_mismatch();
  localparam int unsigned RECORD_PAIR = 1;
  localparam int unsigned STORE_PAIR = 3;
  mln_tb_program store_program;
  int unsigned   store_index;

  randomize_traffic();
  assign_all_programs(0);

  // Retire value fault a third of the way in
  shadow_fault[RECORD_PAIR] =
      fault_on_record(FAULT_RETIRE_VALUE, pair_program[RECORD_PAIR].size() / 3, 64'h1);

  // Store data fault on the first store past the middle
  store_program = pair_program[STORE_PAIR];
  store_index = store_program.size() / 2;
  while (store_index < store_program.size() && !store_program.is_store(store_index)) store_index++;
  if (store_index == store_program.size()) $fatal(1, "%s has no store", store_program.name);
  shadow_fault[STORE_PAIR] = fault_on_record(FAULT_DATA_WDATA, store_index, 64'h1 << (
                                             8 * store_program.records[store_index].mem_addr[2:0]));

  block_reset();
  first_access_after_block_reset();

  wait_programs();

  for (int p = 0; p < NUM_PAIRS; p++) begin
    if (p == RECORD_PAIR || p == STORE_PAIR) begin
      int unsigned count;
      tb_record_t records[$];
      int unsigned lost;
      logic [7:0] channels;
      channels = (p == RECORD_PAIR) ? 8'b100 : 8'b010;
      if (!shadow_fault[p].fired) fail($sformatf("pair %0d: fault never applied", p));
      if (pair_ref[p].releases != 2) begin
        fail($sformatf("pair %0d released %0d times after a mismatch", p, pair_ref[p].releases));
      end
      read_counter(p, EVT_MISMATCH, count);
      if (count != 1) fail($sformatf("pair %0d: %0d mismatch events", p, count));
      pop_records(p, records, lost);
      if (records.size() != 1 || lost != 0 || records[0].kind != EVT_MISMATCH ||
          records[0].syndrome != channels || 32'(records[0].pair) != p) begin
        fail($sformatf(
             "pair %0d: %0d records, first %s with channels %b, expected one mismatch with %b",
             p,
             records.size(),
             records.size() > 0 ? records[0].kind.name() : "none",
             records.size() > 0 ? records[0].syndrome : 8'h0,
             channels
             ));
      end
      reg_expect(pair_reg(p, PAIR_STATUS), 32'(PAIR_RUN), 32'h7);
    end else begin
      check_no_events(p);
    end
  end
endtask

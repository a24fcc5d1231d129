// ============================================================================
// test_fill_error.svh : demand fill answered with SLVERR, then pair reset
// ============================================================================

// The first fill of pair 0 fails on its critical beat, so the first fetch is
// answered with the error flag and both core models stop. A software pair
// reset then reruns the program to the end.
task automatic test_fill_error();
  mln_tb_error_rule_t              rule;
  tb_record_t                      records[$];
  int unsigned                     lost;
  int unsigned                     count;
  bit                 [ADDR_W-1:0] line;

  randomize_traffic();
  for (int p = 0; p < NUM_PAIRS; p++) assign_program(p, "");
  assign_program(0, program_name(0));
  line           = {pair_program[0].records[0].pc[ADDR_W-1:6], 6'b0};

  rule.id        = '0;
  rule.id_mask   = 4'b1100;
  rule.addr      = '0;
  rule.addr_mask = '0;
  rule.beat      = 0;
  rule.resp      = AXI_RESP_SLVERR;
  rule.count     = 1;
  l2_read_errors.push_back(rule);
  fetch_error_ok[0] = 1'b1;

  block_reset();
  first_access_after_block_reset();

  // Both cores stop on the error response
  fork
    wait (core_stopped[0][ROLE_MAIN] && core_stopped[0][ROLE_SHADOW]);
    wait_cycles(2000);
  join_any
  if (!(core_stopped[0][ROLE_MAIN] && core_stopped[0][ROLE_SHADOW])) begin
    fail("no fetch error reached the cores");
  end
  if (core_retired[0][ROLE_MAIN] != 0) begin
    fail($sformatf("%0d instructions retired before the failed fill", core_retired[0][ROLE_MAIN]));
  end
  wait_cycles(10);

  // One fill error event with the line address
  read_counter(0, EVT_FILL_ERROR, count);
  if (count != 1) fail($sformatf("%0d fill error events", count));
  pop_records(0, records, lost);
  if (records.size() != 1 || lost != 0 || records[0].kind != EVT_FILL_ERROR ||
      records[0].addr != line || records[0].set != set_of(
          line
      ) || records[0].pair != 0) begin
    fail($sformatf(
         "%0d records, first %s at %h set %0d, expected one fill error at %h",
         records.size(),
         records.size() > 0 ? records[0].kind.name() : "none",
         records.size() > 0 ? records[0].addr : '0,
         records.size() > 0 ? records[0].set : '0,
         line
         ));
  end
  if (l2_read_errors.size() != 0) fail("the error rule was never used");

  // Pair reset and a clean rerun
  fetch_error_ok[0] = 1'b0;
  reg_write(pair_reg(0, PAIR_CTRL), CTRL_RESET);
  wait_programs();
  if (pair_ref[0].releases != 2) fail($sformatf("pair 0 released %0d times", pair_ref[0].releases));
  read_counter(0, EVT_FILL_ERROR, count);
  if (count != 1) fail($sformatf("%0d fill error events after the rerun", count));
  for (int p = 1; p < NUM_PAIRS; p++) check_no_events(p);
endtask

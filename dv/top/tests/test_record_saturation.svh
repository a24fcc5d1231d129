// ============================================================================
// test_record_saturation.svh : counter and lost count at their limits
// ============================================================================

// Waits for the given number of failing write responses of a pair, then a
// little longer for their events, and checks that the program is still in
// the quiet loop that follows them
task automatic wait_store_errors(int unsigned pair, int unsigned count, int unsigned quiet_end);
  while (bus_store_errors[pair] < count) next_cycle();
  wait_cycles(32);
  next_cycle();
  if (bus_store_errors[pair] != count || core_retired[pair][ROLE_MAIN] + 100 > quiet_end) begin
    fail($sformatf("pair %0d: %0d store errors, expected %0d, record %0d of a quiet loop ending at %0d",
                   pair, bus_store_errors[pair], count, core_retired[pair][ROLE_MAIN], quiet_end));
  end
endtask

task automatic expect_store_counts(int unsigned pair, int unsigned counted, int unsigned queued,
                                   int unsigned lost, string what);
  logic [31:0] data;
  reg_read(pair_reg(pair, COUNTER_BASE + 4 * (EVT_STORE_ERROR / 2)), data);
  if (32'(data[31:16]) != counted || data[15:0] != '0) begin
    fail($sformatf("pair %0d %s: COUNTER_3 %h, expected %0d store errors and no mismatch", pair,
                   what, data, counted));
  end
  for (int k = 0; k < EVT_TYPES / 2; k++) begin
    if (k == EVT_STORE_ERROR / 2) continue;
    reg_read(pair_reg(pair, COUNTER_BASE + APB_ADDR_W'(4 * k)), data);
    if (data != '0) fail($sformatf("pair %0d %s: COUNTER_%0d reads %h", pair, what, k, data));
  end
  expect_record_status(pair, queued, lost, what);
endtask

// One pair writes 65,541 stores that all fail, in four bursts with a quiet
// loop after each. The store error counter must count to 65,534, stop at
// 65,535, clear, and count again; the lost count stops at 255.
task automatic test_record_saturation();
  // verilog_format: off
  localparam logic [ADDR_W-1:0] STORE_BAD    = 40'h00_9900_0000;
  localparam int unsigned       FIRST_BURST  = COUNTER_MAX - 1;
  localparam int unsigned       QUIET_PASSES = 80;
  // verilog_format: on
  mln_tb_program                program_h;
  mln_tb_error_rule_t           rule;
  int unsigned                  pair;
  logic            [ADDR_W-1:0] code;
  logic            [ADDR_W-1:0] quiet;
  int unsigned                  bursts     [4];
  int unsigned                  quiet_end  [4];
  int unsigned                  stores;
  tb_record_t                   records    [$];
  int unsigned                  lost;

  pair   = rng.below(NUM_PAIRS);
  code   = corner_line(12, rng.range(0, 60));
  quiet  = corner_line(12, rng.range(64, 127));
  bursts = '{FIRST_BURST, 3, 1, 1};
  stores = 0;
  program_h = corner_program("record_saturation");
  foreach (bursts[b]) begin
    for (int k = 0; k < bursts[b]; k++) begin
      corner_store(program_h, code + ADDR_W'(8 * (stores % 8)), STORE_BAD +
                   ADDR_W'(8 * (stores % 4096)), 64'(stores));
      stores++;
    end
    corner_loop(program_h, quiet, QUIET_PASSES);
    quiet_end[b] = program_h.size();
  end

  rule.id        = {PAIR_W'(pair), 2'b00};
  rule.id_mask   = 4'b1100;
  rule.addr      = STORE_BAD;
  rule.addr_mask = 40'hFF_FF00_0000;
  rule.beat      = 0;
  rule.resp      = AXI_RESP_SLVERR;
  rule.count     = 0;
  l2_write_errors.push_back(rule);

  quiet_traffic();
  corner_background(pair, program_h, 1'b0);
  clear_fault_plans();
  records_monitor_start();
  faults_on = 1'b0;
  corner_start();

  // Below the limit, at it and over it, then cleared
  wait_store_errors(pair, bursts[0], quiet_end[0]);
  expect_store_counts(pair, FIRST_BURST, RECORD_DEPTH, LOST_MAX, "one below the limit");
  wait_store_errors(pair, bursts[0] + bursts[1], quiet_end[1]);
  expect_store_counts(pair, COUNTER_MAX, RECORD_DEPTH, LOST_MAX, "over the limit");
  reg_write(pair_reg(pair, PAIR_CTRL), CTRL_CLR_COUNTERS);
  expect_store_counts(pair, 0, RECORD_DEPTH, 0, "after the clear");
  wait_store_errors(pair, bursts[0] + bursts[1] + bursts[2], quiet_end[2]);
  expect_store_counts(pair, 1, RECORD_DEPTH, 1, "one event after the clear");

  // The first four failures are the ones kept
  pop_records(pair, records, lost);
  if (records.size() != RECORD_DEPTH || lost != 1) begin
    fail($sformatf("pair %0d: %0d records and %0d lost", pair, records.size(), lost));
  end
  foreach (records[i]) begin
    corner_check_record(pair, records[i], EVT_STORE_ERROR, 0, 0, 0, STORE_BAD + ADDR_W'(8 * i),
                        "kept store error");
  end
  wait_store_errors(pair, stores, quiet_end[3]);
  expect_store_counts(pair, 2, 1, 1, "after the pops");

  wait_programs();
  for (int p = 0; p < NUM_PAIRS; p++) if (p != pair) check_untouched(p, CORNER_FULL_BUCKET);
endtask

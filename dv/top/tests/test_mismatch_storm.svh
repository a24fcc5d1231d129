// ============================================================================
// test_mismatch_storm.svh : mismatch storm in pair 0, victims on 1 to 3
// ============================================================================

localparam int unsigned STORM_FAULTS     = 2000;
localparam int unsigned STORM_OFFSET_MAX = 8;

// verilog_format: off
localparam mln_tb_fault_e STORM_FIELDS[5] = '{
    FAULT_FETCH_ADDR,
    FAULT_RETIRE_PC,
    FAULT_RETIRE_NEXT_PC,
    FAULT_RETIRE_VALUE,
    FAULT_RETIRE_DROP
};
// verilog_format: on

// Pair 0 strides through new lines and, in the storm, meets a shadow fault
// a few records after every release. Faults closer than K records apart
// exhaust the retries, so the pair ends in HELD every fourth mismatch and is
// reset by software. Returns the records each pair committed in the window.
task automatic mismatch_storm_phase(bit storm, bit backpressure, int unsigned window,
                                    output int unsigned retired[NUM_PAIRS],
                                    output longint unsigned start, output int unsigned holds);
  int unsigned committed_before[NUM_PAIRS];
  string       storm_program;
  if (backpressure) begin
    randomize_traffic();
    assign_all_programs(rng.below(NUM_PROGRAMS));
  end else begin
    quiet_traffic();
    for (int p = 1; p < NUM_PAIRS; p++) pair_program[p] = programs["cache_thrash"];
  end
  pair_program[0] = corner_storm_program();
  if ($value$plusargs("STORM_PROGRAM=%s", storm_program)) assign_program(0, storm_program);
  clear_fault_plans();
  if (storm) begin
    for (int k = 0; k < STORM_FAULTS; k++) begin
      mln_tb_fault_e field;
      field = STORM_FIELDS[rng.below(5)];
      if (pair_program[0].store_count != 0) field = FAULT_FIELDS[rng.below(7)];
      plan_fault(0, field, rng.range(1, STORM_OFFSET_MAX));
    end
  end
  fatal_ok[0] = storm;
  corner_start(1'b0);

  corner_wait_run(1);
  start = cycle;
  for (int p = 0; p < NUM_PAIRS; p++) committed_before[p] = corner_trace_count[p];
  holds = 0;
  while (backpressure ? !(cores_done_except(0) || cycle > start + 2_000_000) :
         cycle < start + window) begin
    @(posedge clk);
    if (irq_fatal[0] === 1'b1) begin
      longint unsigned reset_at;
      reg_write(pair_reg(0, PAIR_CTRL), CTRL_RESET);
      holds++;
      reset_at = cycle;
      while (irq_fatal[0] === 1'b1 && cycle < reset_at + 2000) @(posedge clk);
      if (irq_fatal[0] === 1'b1) fail("pair 0 still held after its pair reset");
    end
  end
  for (int p = 0; p < NUM_PAIRS; p++) retired[p] = corner_trace_count[p] - committed_before[p];
endtask

// Every assigned program except one pair's retired, verified and written
function automatic bit cores_done_except(int unsigned skip);
  for (int p = 0; p < NUM_PAIRS; p++) begin
    if (p == skip || pair_program[p] == null) continue;
    if (!(core_finished[p][ROLE_MAIN] && core_finished[p][ROLE_SHADOW] && pair_ref[p].complete())) begin
      return 1'b0;
    end
  end
  return 1'b1;
endfunction

// Mismatches, retries to HELD and software resets in pair 0 must not
// corrupt, stall or starve pairs 1 to 3. On plain L2 timing the window is run
// without and with the storm, and each victim keeps 90% of its throughput
// and every fill within 48 cycles. Under the random backpressure of the
// program tests the victims run their programs to the end.
task automatic test_mismatch_storm(bit backpressure);
  localparam int unsigned WINDOW = 6000;
  int unsigned     quiet    [NUM_PAIRS];
  int unsigned     storm    [NUM_PAIRS];
  longint unsigned start;
  int unsigned     holds;
  int unsigned     count;

  if (!backpressure) begin
    mismatch_storm_phase(1'b0, 1'b0, WINDOW, quiet, start, holds);
    void'(corner_report_fills("mismatch storm quiet", start - PAIR_RESET_CYCLES, start + WINDOW));
  end
  mismatch_storm_phase(1'b1, backpressure, WINDOW, storm, start, holds);
  read_counter(0, EVT_MISMATCH, count);
  $display("mismatch storm: %0d cycles, pair 0 %0d mismatch events, %0d holds, %0d faults fired",
           cycle - start, count, holds, faults_fired[0]);
  if (holds == 0 || count < 4 * holds) begin
    fail($sformatf("pair 0 storm: %0d mismatch events and %0d holds", count, holds));
  end

  if (!backpressure) begin
    for (int p = 1; p < NUM_PAIRS; p++) begin
      real share;
      share = quiet[p] == 0 ? 0.0 : 100.0 * real'(storm[p]) / real'(quiet[p]);
      $display("mismatch storm: pair %0d retired %0d quiet, %0d storm, %0.1f%% (target %0d%%)", p,
               quiet[p], storm[p], share, CORNER_VICTIM_SHARE);
      if (quiet[p] == 0 || share < real'(CORNER_VICTIM_SHARE)) begin
        fail($sformatf("pair %0d kept %0.1f%% of its quiet throughput", p, share));
      end
    end
    if (!corner_report_fills("mismatch storm", start, start + WINDOW)) begin
      fail($sformatf("a victim fill took more than %0d cycles in the storm", CORNER_VICTIM_FILL));
    end
  end

  clear_fault_plans();
  corner_storm_stop();
  wait_programs();
  for (int p = 1; p < NUM_PAIRS; p++) begin
    check_no_events(p);
    if (pair_ref[p].releases != (backpressure ? 1 : 2)) begin
      fail($sformatf("pair %0d released %0d times, once in each phase", p, pair_ref[p].releases));
    end
  end
endtask

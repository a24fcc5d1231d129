// ============================================================================
// test_record_carry_sweep.svh : counters read around every power of two
// ============================================================================

// verilog_format: off
localparam int unsigned SWEEP_GUARD       = 6;
localparam int          SWEEP_LOW         = -2;
localparam int          SWEEP_HIGH        = 3;
localparam int unsigned SWEEP_AFTER       = 3;
localparam int unsigned SWEEP_PASSES      = 3;
localparam int unsigned SWEEP_LOST_PASSES = 3;
// verilog_format: on

// Responses of the pair let through from four cycles ahead, and one read
// every other cycle from then until the stream has reached stop events
// past base and the pair is quiet again. With a crossing target given, the
// first read is placed on the side of the crossing that want selects.
task automatic sweep_burst(int unsigned pair, logic [11:0] offset, int unsigned quantity,
                           int unsigned base, int unsigned stop, int target, int unsigned want);
  longint unsigned release_cycle;
  longint unsigned access;
  longint unsigned limit;
  logic [31:0]     data;
  bit              held;

  release_cycle = cycle + 4;
  access        = release_cycle + rng.below(2);
  if (target >= 0) begin
    int unsigned now_value;
    int unsigned needed;
    now_value = unit_quantity(pair, quantity);
    needed    = 32'(target) - now_value;
    if (now_value < 32'(target) && needed <= unit_held(pair)) begin
      longint unsigned visible;
      visible = release_cycle + 64'(needed - 1) + 64'(unit_store_lag) + 1;
      if (((visible + 64'(want) - release_cycle) % 2) != 0) access = release_cycle + 1;
      else access = release_cycle;
    end
  end
  limit = cycle + 64'(4 * (stop + base - unit_store_errors[pair])) + 4000;
  l2_b_hold_until[pair] = release_cycle;
  held = 1'b0;
  forever begin
    apb_read_at(pair_reg(pair, offset), access, data);
    access += 2;
    if (!held && unit_store_errors[pair] - base >= stop) begin
      unit_hold(pair);
      held = 1'b1;
    end
    if (held && cycle >= unit_last_b[pair] + UNIT_QUIET_CYCLES && !unit_events_pending(pair)) break;
    if (cycle > limit) begin
      fail($sformatf("pair %0d: %0d of %0d stream events after %0d cycles", pair,
                     unit_store_errors[pair] - base, stop, cycle - release_cycle));
      unit_hold(pair);
      break;
    end
  end
endtask

// One pass over the targets of one quantity, read through one register,
// from a cleared count. The window seen around each crossing is merged
// into seen.
task automatic sweep_pass(int unsigned pair, logic [11:0] offset, int unsigned quantity,
                          int unsigned targets[$], int unsigned want, bit drain,
                          ref bit [7:0] seen[$]);
  int unsigned base;
  int          first_watch;

  if (drain) unit_drain(pair);
  unit_clear_pair(pair);
  first_watch = unit_watches.size();
  foreach (targets[i]) unit_watch(pair, quantity, targets[i]);
  base = unit_store_errors[pair];

  foreach (targets[i]) begin
    int unsigned done;
    done = unit_store_errors[pair] - base;
    if (unit_quantity(pair, quantity) >= targets[i]) continue;
    if (done + SWEEP_GUARD < targets[i]) begin
      sweep_burst(pair, offset, quantity, base, targets[i] - SWEEP_GUARD, -1, 0);
    end
    if (unit_quantity(pair, quantity) >= targets[i]) continue;
    sweep_burst(pair, offset, quantity, base, unit_store_errors[pair] - base +
                (targets[i] - unit_quantity(pair, quantity)) + SWEEP_AFTER, int'(targets[i]),
                want);
  end

  foreach (targets[i]) begin
    bit [7:0] window;
    void'(unit_window_covered(unit_watches[first_watch+i], offset, SWEEP_LOW, SWEEP_HIGH,
                              window));
    if (!unit_watches[first_watch+i].reached) begin
      fail($sformatf("pair %0d: quantity %0d never reached %0d", pair, quantity, targets[i]));
    end
    seen[i] |= window;
  end
endtask

function automatic bit sweep_complete(bit [7:0] seen[$]);
  foreach (seen[i]) if (seen[i] != 8'((1 << (SWEEP_HIGH - SWEEP_LOW + 1)) - 1)) return 1'b0;
  return 1'b1;
endfunction

task automatic sweep_report(string what, int unsigned targets[$], bit [7:0] seen[$]);
  foreach (targets[i]) begin
    if (seen[i] != 8'((1 << (SWEEP_HIGH - SWEEP_LOW + 1)) - 1)) begin
      fail($sformatf("%s %0d: reads only at offsets %b of %0d to %0d from its first visible cycle",
                     what, targets[i], seen[i], SWEEP_LOW, SWEEP_HIGH));
    end
  end
endtask

// One pair writes failing stores. Its store error counter is taken from
// zero across every power of two up to 32,768 and on to the limit, and
// its lost count across every power of two up to 128 and on to 255, with
// reads of the register in each cycle from two before to three after the
// crossing shows. Each pass reads one side, so passes alternate. The
// model checks every read and every cycle of the interrupt lines.
task automatic test_record_carry_sweep();
  // verilog_format: off
  localparam logic [39:0] STORE_BAD = 40'h00_9900_0000;
  // verilog_format: on
  mln_tb_program program_h;
  int unsigned   pair;
  int unsigned   stores;
  int unsigned   counter_targets[$];
  int unsigned   lost_targets   [$];
  bit [7:0]      counter_seen   [$];
  bit [7:0]      lost_seen      [$];
  int unsigned   passes;

  for (int k = 1; k < 16; k++) counter_targets.push_back(1 << k);
  counter_targets.push_back(UNIT_COUNT_MAX);
  for (int k = 0; k < 8; k++) lost_targets.push_back(1 << k);
  lost_targets.push_back(UNIT_LOST_MAX);
  foreach (counter_targets[i]) counter_seen.push_back('0);
  foreach (lost_targets[i]) lost_seen.push_back('0);

  pair      = rng.below(NUM_PAIRS);
  stores    = SWEEP_PASSES * (UNIT_COUNT_MAX + 64) + SWEEP_LOST_PASSES * (UNIT_LOST_MAX + 64) + 256;
  program_h = unit_store_program("record_carry_sweep", pair, stores, STORE_BAD);
  unit_fail_stores(STORE_BAD);

  quiet_traffic();
  corner_background(pair, program_h, 1'b0);
  clear_fault_plans();
  unit_monitor_start();
  corner_start(1'b0);
  unit_measure_store_lag(pair);
  unit_hold(pair);
  unit_start_model();

  // Counter passes, then lost count passes on a full queue
  passes = 0;
  while (passes < SWEEP_PASSES && !sweep_complete(counter_seen)) begin
    sweep_pass(pair, UNIT_STORE_COUNTER, EVT_STORE_ERROR, counter_targets, passes % 2, 1'b1,
               counter_seen);
    unit_read_pair(pair);
    passes++;
    $display("pair %0d: counter pass %0d done at cycle %0d", pair, passes, cycle);
  end
  sweep_report("store error count", counter_targets, counter_seen);

  passes = 0;
  while (passes < SWEEP_LOST_PASSES && !sweep_complete(lost_seen)) begin
    sweep_pass(pair, RECORD_STATUS, UNIT_QTY_LOST, lost_targets, passes % 2, 1'b0, lost_seen);
    unit_read_pair(pair);
    passes++;
  end
  sweep_report("lost count", lost_targets, lost_seen);

  // The rest of the program, then every register of every pair
  unit_check_others(pair);
  l2_b_hold_until[pair] = 0;
  wait_programs(4_000_000);
  unit_wait_quiet(pair);
  unit_read_pair(pair);
  unit_drain(pair);
  unit_check_others(pair);
  unit_report();
  if (unit_reads_checked < 1000) fail($sformatf("only %0d reads checked", unit_reads_checked));
endtask

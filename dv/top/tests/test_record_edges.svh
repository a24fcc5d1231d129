// ============================================================================
// test_record_edges.svh : pops, clears and events of one pair in one cycle
// ============================================================================

// A fetch mismatch planned ahead cycles from now. Its compare is one cycle
// after the flip and EVT_MISMATCH is raised in the next, which is returned.
function automatic longint unsigned plan_mismatch(int unsigned pair, int unsigned ahead);
  schedule_fetch_mismatch(pair, cycle + ahead);
  return cycle + ahead + 2;
endfunction

task automatic expect_record_status(int unsigned pair, int unsigned count, int unsigned lost,
                                    string what);
  logic [31:0] data;
  reg_read(pair_reg(pair, RECORD_STATUS), data);
  if (32'(data[2:0]) != count || 32'(data[15:8]) != lost) begin
    fail($sformatf("pair %0d %s: %0d records and %0d lost, expected %0d and %0d", pair, what,
                   data[2:0], data[15:8], count, lost));
  end
  #(HALF_PERIOD * 0.2);
endtask

task automatic expect_counter(int unsigned pair, mln_event_e kind, int unsigned expected,
                              string what);
  int unsigned value;
  read_counter(pair, kind, value);
  if (value != expected) begin
    fail($sformatf("pair %0d %s: %0d %s events counted, expected %0d", pair, what, value,
                   kind.name(), expected));
  end
  #(HALF_PERIOD * 0.2);
endtask

// A mismatch on pair with a command planned at its event cycle plus offset
task automatic mismatch_with_command(int unsigned pair, int unsigned target,
                                     logic [APB_ADDR_W-1:0] offset, logic [31:0] data,
                                     int command_offset);
  longint unsigned raised;
  wait_steady(pair, 4);
  raised = plan_mismatch(pair, 6);
  apb_write_at(pair_reg(target, offset), data, longint'(raised) + command_offset - 1);
  wait_fence_cycle(pair);
endtask

task automatic test_record_edges();
  // verilog_format: off
  localparam int unsigned ITERATIONS  = 900;
  localparam logic [31:0] ONE_TOKEN   = 32'hFFFF_0001;
  localparam int          OFFSETS[3]  = '{-1, 0, 1};
  // verilog_format: on
  mln_tb_program                program_h  [2];
  int unsigned                  pair;
  int unsigned                  other;
  logic            [ADDR_W-1:0] code       [2];
  int unsigned                  popped;
  logic            [      31:0] data;
  longint unsigned              raised;
  int unsigned                  queued;
  int unsigned                  counted;

  pair  = rng.below(NUM_PAIRS);
  other = (pair + 1 + rng.below(NUM_PAIRS - 1)) % NUM_PAIRS;
  for (int i = 0; i < 2; i++) begin
    code[i]      = corner_line(8 + i, rng.range(0, 120));
    program_h[i] = corner_program($sformatf("record_edges_%0d", i));
    corner_loop(program_h[i], code[i], ITERATIONS);
  end

  quiet_traffic();
  corner_background(pair, program_h[0], 1'b0);
  pair_program[other] = program_h[1];
  clear_fault_plans();
  fatal_ok[pair] = 1'b1;
  set_idle_noise(1'b1);
  records_monitor_start();

  // One token, so that the second error refetch overdraws; K = 1
  corner_start(1'b0);
  reg_write(REG_BUCKET, ONE_TOKEN);
  reg_write(REG_RETRY_WINDOW, 32'd1);

  // --------------------------------------------------------------------------
  // Full queue: pops one cycle before, in and after the event cycle
  // --------------------------------------------------------------------------
  for (int i = 0; i < RECORD_DEPTH; i++) begin
    wait_steady(pair, 4);
    void'(plan_mismatch(pair, 3));
    wait_fence_cycle(pair);
  end
  expect_record_status(pair, RECORD_DEPTH, 0, "after four mismatches");

  mismatch_with_command(pair, pair, RECORD_POP, '0, 0);
  expect_record_status(pair, RECORD_DEPTH, 0, "after a pop in the event cycle");
  mismatch_with_command(pair, pair, RECORD_POP, '0, 1);
  expect_record_status(pair, RECORD_DEPTH - 1, 1, "after a pop one cycle late");
  mismatch_with_command(pair, pair, RECORD_POP, '0, -1);
  expect_record_status(pair, RECORD_DEPTH - 1, 1, "after a pop one cycle early");
  wait_steady(pair, 4);
  void'(plan_mismatch(pair, 3));
  wait_fence_cycle(pair);
  mismatch_with_command(pair, pair, RECORD_POP, '0, -1);
  expect_record_status(pair, RECORD_DEPTH, 1, "after a pop one cycle early on a full queue");
  expect_counter(pair, EVT_MISMATCH, 9, "before the clears");

  // --------------------------------------------------------------------------
  // Full queue: counter clears around the event cycle
  // --------------------------------------------------------------------------
  mismatch_with_command(pair, pair, PAIR_CTRL, CTRL_CLR_COUNTERS, 0);
  expect_counter(pair, EVT_MISMATCH, 1, "after a clear in the event cycle");
  expect_record_status(pair, RECORD_DEPTH, 1, "after a clear in the event cycle");
  mismatch_with_command(pair, pair, PAIR_CTRL, CTRL_CLR_COUNTERS, 1);
  expect_counter(pair, EVT_MISMATCH, 0, "after a clear one cycle late");
  expect_record_status(pair, RECORD_DEPTH, 0, "after a clear one cycle late");
  mismatch_with_command(pair, pair, PAIR_CTRL, CTRL_CLR_COUNTERS, -1);
  expect_counter(pair, EVT_MISMATCH, 1, "after a clear one cycle early");
  expect_record_status(pair, RECORD_DEPTH, 1, "after a clear one cycle early");

  // The rollback of that mismatch enters RESTORE after the clear
  wait_run_cycle(pair);
  if (ROLLBACK_EN) expect_recovery(pair, 1, 1);

  // A pair reset keeps the records and counts
  wait_steady(pair, 4);
  reg_write(pair_reg(pair, PAIR_CTRL), CTRL_RESET);
  wait_run_cycle(pair);
  expect_record_status(pair, RECORD_DEPTH, 1, "after a pair reset");
  expect_counter(pair, EVT_MISMATCH, 1, "after a pair reset");
  if (ROLLBACK_EN) expect_recovery(pair, 1, 1);

  // --------------------------------------------------------------------------
  // Registers in the event cycle and the one after
  // --------------------------------------------------------------------------
  drain_records(pair, popped);
  if (popped != RECORD_DEPTH) fail($sformatf("pair %0d: %0d records popped", pair, popped));
  queued  = 0;
  counted = 1;
  for (int i = 0; i < 2; i++) begin
    wait_steady(pair, 4);
    raised = plan_mismatch(pair, 6);
    apb_read_at(pair_reg(pair, RECORD_STATUS), raised + i, data);
    if (32'(data[2:0]) != queued + i) begin
      fail($sformatf("pair %0d: RECORD_STATUS %h in cycle %0d, event in %0d, expected %0d records",
                     pair, data, raised + i, raised, queued + i));
    end
    queued++;
    counted++;
    wait_fence_cycle(pair);
    wait_steady(pair, 4);
    raised = plan_mismatch(pair, 6);
    apb_read_at(pair_reg(pair, COUNTER_BASE + 4 * (EVT_MISMATCH / 2)), raised + i, data);
    if (32'(data[15:0]) != counted + i) begin
      fail($sformatf("pair %0d: COUNTER_3 %h in cycle %0d, event in %0d, expected %0d", pair, data,
                     raised + i, raised, counted + i));
    end
    queued++;
    counted++;
    wait_fence_cycle(pair);
  end
  drain_records(pair, popped);

  // --------------------------------------------------------------------------
  // Commands on one pair in the event cycle of another
  // --------------------------------------------------------------------------
  wait_steady(pair, 4);
  void'(plan_mismatch(pair, 3));
  wait_fence_cycle(pair);
  mismatch_with_command(other, other, RECORD_POP, '0, 0);
  expect_record_status(other, 1, 0, "after a pop of its empty queue in its event cycle");
  mismatch_with_command(other, pair, RECORD_POP, '0, 0);
  expect_record_status(other, 2, 0, "after a pop of another pair in its event cycle");
  expect_record_status(pair, 0, 1, "after its pop in another pair's event cycle");
  mismatch_with_command(other, pair, PAIR_CTRL, CTRL_CLR_COUNTERS, 0);
  expect_counter(other, EVT_MISMATCH, 3, "after a clear of another pair in its event cycle");
  expect_counter(pair, EVT_MISMATCH, 0, "after its clear in another pair's event cycle");
  mismatch_with_command(other, other, PAIR_CTRL, CTRL_CLR_COUNTERS, 0);
  expect_counter(other, EVT_MISMATCH, 1, "after its clear in its event cycle");
  drain_records(other, popped);
  drain_records(pair, popped);

  // --------------------------------------------------------------------------
  // Data error, overdraw and mismatch
  // --------------------------------------------------------------------------
  // The first error refetch takes the one token. The second overdraws in
  // t+4 for its fetch accepted in t, which fences in t+5 and raises
  // EVT_TOKEN_FENCE there. A mismatch latched one cycle before, in or after
  // the overdraw cycle goes first, is delayed behind it or is not compared.
  foreach (OFFSETS[i]) begin
    logic            [ADDR_W-1:0] first_word;
    logic            [ADDR_W-1:0] second_word;
    longint unsigned              overdraw;
    logic            [      31:0] status;
    int unsigned                  first_bit;

    wait_steady(pair, 6);
    drain_records(pair, popped);
    first_word  = code[0] + ADDR_W'(8 * rng.below(8));
    second_word = code[0] + ADDR_W'(8 * rng.below(8));
    first_bit   = rng.below(ECC_CODE_W);
    flip_fetch_word(pair, first_word, first_bit);
    wait_flip_event(pair);
    wait_steady(pair, 12);
    reg_read(pair_reg(pair, PAIR_STATUS), status);
    if (status[15:12] != 0 || status[8] != 1'b1 || status[2:0] != 3'(PAIR_RUN)) begin
      fail($sformatf("pair %0d: PAIR_STATUS %h after the first error refetch", pair, status));
    end

    flip_fetch_word(pair, second_word, first_bit, (first_bit + 1 + rng.below(ECC_CODE_W - 1)) %
                    ECC_CODE_W);
    while (fetch_watch[pair].armed && fetch_watch[pair].due == 0) next_cycle();
    overdraw = fetch_watch[pair].due + 1;
    lockstep_expect_fence(pair, overdraw + 1);
    faults_raise_control(pair, overdraw + 1, CONTROL_TOKEN, faults_entry(EVT_TOKEN_FENCE, pair));
    schedule_fetch_mismatch(pair, longint'(overdraw) + OFFSETS[i] - 1);
    wait_fence_cycle(pair);

    wait_pair_state(pair, PAIR_FENCED);
    wait_cycles(2);
    if (irq_fatal[pair] !== 1'b1) fail($sformatf("pair %0d: FENCED without irq_fatal", pair));
    expect_counter(pair, EVT_TOKEN_FENCE, i + 1, "after the overdraw");
    expect_record_status(pair, OFFSETS[i] <= 0 ? 4 : 3, 0, "after the overdraw");
    drain_records(pair, popped);
    reg_write(pair_reg(pair, PAIR_CTRL), CTRL_RESET);
    wait_run_cycle(pair);
  end

  wait_programs();
  for (int p = 0; p < NUM_PAIRS; p++) drain_records(p, popped);
  read_all_counters();
  for (int p = 0; p < NUM_PAIRS; p++) begin
    if (p != pair && p != other) check_untouched(p, 1);
  end
  expect_reference_clean(150);
  set_idle_noise(1'b0);
endtask

// ============================================================================
// test_record_clear_meets.svh : clears and pops in the cycle of an event
// ============================================================================

// verilog_format: off
localparam int unsigned MEET_AHEAD  = 4;
localparam int unsigned MEET_LEAD   = 10;
localparam int          MEET_CLEAR  = 0;
localparam int          MEET_POP    = 1;
// verilog_format: on

int unsigned meet_planned;
int unsigned meet_placed;

// The store error count of the pair reaches target in a cycle c that is
// known ahead, because the held responses leave back to back from the
// release. The command acts in c + offset, with reads of the counter and
// the queue around it.
task automatic meet_event(int unsigned pair, int unsigned target, int command, int offset,
                          string what);
  int unsigned     count;
  int unsigned     needed;
  int unsigned     held;
  longint unsigned release_cycle;
  longint unsigned raised;
  longint unsigned access;
  logic [31:0]     data;
  logic [11:0]     register;

  meet_planned++;
  unit_wait_quiet(pair);
  if (unit_count[pair][EVT_STORE_ERROR] >= target) unit_clear_pair(pair);
  count = unit_count[pair][EVT_STORE_ERROR];
  if (count + MEET_AHEAD < target) begin
    sweep_burst(pair, UNIT_STORE_COUNTER, EVT_STORE_ERROR, unit_store_errors[pair],
                target - MEET_AHEAD - count, -1, 0);
  end
  count = unit_count[pair][EVT_STORE_ERROR];
  if (count >= target) begin
    fail($sformatf("pair %0d %s: count %0d already at %0d", pair, what, count, target));
    return;
  end
  needed = target - count;
  held   = unit_held(pair);
  if (needed > held) begin
    fail($sformatf("pair %0d %s: %0d responses held, %0d needed", pair, what, held, needed));
    return;
  end

  release_cycle = cycle + MEET_LEAD;
  raised        = release_cycle + 64'(needed - 1) + 64'(unit_store_lag);
  access        = 64'(longint'(raised) + offset - 1);
  register      = (command == MEET_CLEAR) ? PAIR_CTRL : RECORD_POP;
  unit_store_raised[pair].delete();
  unit_b_cycles[pair].delete();
  l2_b_hold_until[pair] = release_cycle;

  apb_read_at(pair_reg(pair, UNIT_STORE_COUNTER), access - 4, data);
  apb_read_at(pair_reg(pair, RECORD_STATUS), access - 2, data);
  apb_write_at(pair_reg(pair, register), command == MEET_CLEAR ? CTRL_CLR_COUNTERS : 32'h0,
               access);
  unit_hold(pair);

  // A pop is followed at once by a queue read, because one more event can
  // fill a place wrongly left empty in the pop cycle and hide the loss
  if (command == MEET_POP) begin
    apb_read_at(pair_reg(pair, RECORD_STATUS), access + 2, data);
    apb_read_at(pair_reg(pair, UNIT_STORE_COUNTER), access + 4, data);
  end else begin
    apb_read_at(pair_reg(pair, UNIT_STORE_COUNTER), access + 2, data);
    apb_read_at(pair_reg(pair, RECORD_STATUS), access + 4, data);
  end
  apb_read_at(pair_reg(pair, UNIT_STORE_COUNTER), access + 6, data);
  apb_read_at(pair_reg(pair, RECORD_W0), access + 8, data);
  apb_read_at(pair_reg(pair, RECORD_W1), access + 10, data);
  apb_read_at(pair_reg(pair, UNIT_STORE_COUNTER), access + 12, data);
  unit_wait_quiet(pair);
  unit_read(pair_reg(pair, UNIT_STORE_COUNTER));
  unit_read(pair_reg(pair, RECORD_STATUS));
  #(HALF_PERIOD * 0.2);

  if (unit_store_raised[pair].size() < needed ||
      unit_store_raised[pair][needed-1] != raised) begin
    fail($sformatf("pair %0d %s: store error %0d of the release raised in cycle %0d, planned for %0d (%0d held, first B in %0d, release %0d)",
                   pair, what, needed, unit_store_raised[pair].size() >= needed ?
                   unit_store_raised[pair][needed-1] : 0, raised, held,
                   unit_b_cycles[pair].size() > 0 ? unit_b_cycles[pair][0] : 0, release_cycle));
  end else begin
    meet_placed++;
  end
endtask

// Every pair writes failing stores, held by the L2 until a test step lets
// one pair's responses go. A counter clear acts one cycle before, in, one
// and two cycles after the cycle in which the store error count reaches
// each power of two up to 32,768, which includes the cycle after the lower
// half of the counter wraps wherever the halves are split. Each pair takes
// each offset. Clears and pops also meet the push of a record, a lost
// event and a pop on a full queue.
task automatic test_record_clear_meets();
  // verilog_format: off
  localparam logic [39:0] STORE_BAD = 40'h00_9900_0000;
  // verilog_format: on
  mln_tb_program program_h[NUM_PAIRS];
  int unsigned   stores;

  stores = 2 * 32768 + 4096;
  for (int p = 0; p < NUM_PAIRS; p++) begin
    program_h[p] = unit_store_program($sformatf("record_clear_meets_%0d", p), p, stores,
                                      STORE_BAD + 40'(p) * 40'h10_0000);
    pair_program[p] = program_h[p];
  end
  unit_fail_stores(STORE_BAD);
  meet_planned = 0;
  meet_placed  = 0;

  quiet_traffic();
  clear_fault_plans();
  unit_monitor_start();
  for (int p = 1; p < NUM_PAIRS; p++) unit_hold(p);
  corner_start(1'b0);
  unit_measure_store_lag(0);
  unit_hold(0);
  unit_start_model();

  // --------------------------------------------------------------------------
  // Push, loss and pop in the event cycle, on every pair
  // --------------------------------------------------------------------------
  for (int p = 0; p < NUM_PAIRS; p++) begin
    unit_drain(p);
    meet_event(p, unit_count[p][EVT_STORE_ERROR] + 1, MEET_CLEAR, 0, "clear with a push");
    meet_event(p, unit_count[p][EVT_STORE_ERROR] + 2, MEET_CLEAR, 0, "clear with a push");
    meet_event(p, unit_count[p][EVT_STORE_ERROR] + 4, MEET_CLEAR, 0, "clear with a loss");
    for (int offset = -1; offset <= 1; offset++) begin
      meet_event(p, unit_count[p][EVT_STORE_ERROR] + 1, MEET_POP, offset, "pop on a full queue");
    end
    meet_event(p, unit_count[p][EVT_STORE_ERROR] + 1, MEET_CLEAR, 1, "clear after a push");
    meet_event(p, unit_count[p][EVT_STORE_ERROR] + 2, MEET_POP, 0, "pop with room");
    unit_read_pair(p);
  end

  // --------------------------------------------------------------------------
  // Clears around each power of two
  // --------------------------------------------------------------------------
  for (int k = 1; k < 16; k++) begin
    for (int offset = -1; offset <= 2; offset++) begin
      int unsigned pair;
      pair = (k + offset + 1) % NUM_PAIRS;
      if (offset == 0 && k % 2 == 1) unit_drain(pair);
      meet_event(pair, 1 << k, MEET_CLEAR, offset, $sformatf("clear at %0d%s%0d", 1 << k, (offset < 0) ? "-" : "+", (offset < 0) ? -offset : offset));
    end
    $display("clears around %0d done at cycle %0d", 1 << k, cycle);
  end

  for (int p = 0; p < NUM_PAIRS; p++) unit_read_pair(p);
  for (int p = 0; p < NUM_PAIRS; p++) l2_b_hold_until[p] = 0;
  wait_programs(4_000_000);
  for (int p = 0; p < NUM_PAIRS; p++) begin
    unit_wait_quiet(p);
    unit_read_pair(p);
    unit_drain(p);
  end
  unit_report();
  $display("%0d of %0d meetings placed in their planned cycle", meet_placed, meet_planned);
  if (meet_placed != meet_planned) fail("some meetings missed their cycle");
endtask

// ============================================================================
// test_record_storm.svh : events of several sources while software pops
// ============================================================================

// Raise cycles measured with an empty queue: the cycle before irq_error
// rises, less the cycle of the failing B response or last R beat
bit              storm_measure_on;
int unsigned     storm_measure_pair;
longint unsigned storm_fill_beat;
longint unsigned storm_fill_raise;
longint unsigned storm_store_response;
longint unsigned storm_store_raise;
bit              storm_irq_last;
bit              storm_read_failed [RD_SRC_N];

always @(posedge clk) begin
  if (storm_measure_on && rst_n === 1'b1) begin
    int unsigned p;
    p = storm_measure_pair;
    if (axi_r.valid === 1'b1 && axi_r_ready === 1'b1 && 32'(axi_r.id[AXI_ID_W-1:AXI_KIND_W]) == p &&
        axi_r.id[AXI_KIND_W-1:0] != 2'(RD_KIND_DEV)) begin
      if (axi_r.resp[1] === 1'b1) storm_read_failed[axi_r.id[AXI_KIND_W-1:0]] = 1'b1;
      if (axi_r.last === 1'b1 && storm_read_failed[axi_r.id[AXI_KIND_W-1:0]] &&
          storm_fill_beat == 0) begin
        storm_fill_beat = cycle;
      end
      if (axi_r.last === 1'b1) storm_read_failed[axi_r.id[AXI_KIND_W-1:0]] = 1'b0;
    end
    if (axi_b.valid === 1'b1 && axi_b_ready === 1'b1 && 32'(axi_b.id[AXI_ID_W-1:AXI_KIND_W]) == p &&
        axi_b.resp[1] === 1'b1 && storm_store_response == 0) begin
      storm_store_response = cycle;
    end
    if (irq_error[p] === 1'b1 && !storm_irq_last) begin
      if (storm_fill_beat != 0 && storm_fill_raise == 0) storm_fill_raise = cycle - 1;
      else if (storm_store_response != 0 && storm_store_raise == 0) storm_store_raise = cycle - 1;
    end
    storm_irq_last = irq_error[p] === 1'b1;
  end
end

// Random register traffic on the stormed pair and the others: pops, reads
// of every record and counter word, and counter clears. It stands still
// while a planned meeting of events needs the bus.
bit storm_pause;
bit storm_idle;
bit storm_stop;

task automatic storm_registers(int unsigned pair);
  logic [31:0] data;
  while (!storm_stop) begin
    int unsigned action;
    int unsigned target;
    storm_idle = storm_pause;
    if (storm_pause) begin
      @(posedge clk);
      continue;
    end
    action = rng.below(100);
    target = (action % 10 == 0) ? rng.below(NUM_PAIRS) : pair;
    if (action < 40) begin
      reg_write(pair_reg(target, RECORD_POP), 32'h0);
    end else if (action < 65) begin
      reg_read(pair_reg(target, RECORD_STATUS + APB_ADDR_W'(4 * rng.below(4))), data);
    end else if (action < 78) begin
      reg_read(pair_reg(target, COUNTER_BASE + APB_ADDR_W'(4 * rng.below(EVT_TYPES / 2))), data);
    end else if (action < 88) begin
      reg_write(pair_reg(target, PAIR_CTRL), CTRL_CLR_COUNTERS);
    end else if (action < 94) begin
      wait_cycles(rng.range(1, 8));
    end else begin
      wait_cycles(rng.range(20, 80));
    end
  end
endtask

// Holds every write response, then lets the pair's oldest one through so
// that its store error is raised in cycle raised, beside another source's
// event. With the queue full a pop acts in that cycle, else a clear may.
task automatic storm_hold_responses();
  storm_pause = 1'b1;
  while (!storm_idle) next_cycle();
  for (int p = 0; p < NUM_PAIRS; p++) l2_b_hold_until[p] = NEVER;
endtask

task automatic storm_meet(int unsigned pair, longint unsigned raised);
  for (int p = 0; p < NUM_PAIRS; p++) begin
    l2_b_hold_until[p] = raised - store_error_latency + (p == pair ? 0 : 1);
  end
  if (faults_queue[pair].size() == RECORD_DEPTH) begin
    apb_write_at(pair_reg(pair, RECORD_POP), 32'h0, raised - 1);
  end else if (rng.chance(50)) begin
    apb_write_at(pair_reg(pair, PAIR_CTRL), CTRL_CLR_COUNTERS, raised - 1);
  end
endtask

task automatic storm_release();
  for (int p = 0; p < NUM_PAIRS; p++) l2_b_hold_until[p] = 0;
  storm_pause = 1'b0;
endtask

task automatic test_record_storm();
  // verilog_format: off
  localparam logic [ADDR_W-1:0] SPARSE_BASE    = 40'h00_9600_0100;
  localparam logic [ADDR_W-1:0] STORE_BAD      = 40'h00_9900_0000;
  localparam logic [ADDR_W-1:0] STORE_GOOD     = 40'h00_9A00_0000;
  localparam logic [ADDR_W-1:0] STORE_MEASURE  = 40'h00_9B00_0000;
  localparam logic [31:0]       FAST_REFILL    = 32'h0020_000F;
  localparam int unsigned       MEASURE_LINES  = 4;
  localparam int unsigned       ROUNDS         = 6;
  localparam int unsigned       ROUND_LINES    = 6;
  localparam int unsigned       LOOP_PASSES    = 24;
  localparam int unsigned       QUIET_PASSES   = 60;
  // verilog_format: on
  mln_tb_program                program_h;
  mln_tb_program                background;
  mln_tb_error_rule_t           rule;
  int unsigned                  pair;
  logic            [ADDR_W-1:0] loop_line  [2];
  int unsigned                  line_index;
  int unsigned                  storm_start;
  int unsigned                  loop_first [ROUNDS];
  int unsigned                  loop_last  [ROUNDS];
  int unsigned                  store_count;
  tb_record_t                   records    [$];
  int unsigned                  lost;
  int unsigned                  popped;
  int unsigned                  flips;
  int unsigned                  tag_flips;
  int unsigned                  mismatches;
  int unsigned                  stimulus_base;

  pair         = rng.below(NUM_PAIRS);
  loop_line[0] = corner_line(10, 0);
  loop_line[1] = loop_line[0] + ADDR_W'(CORNER_LINE_BYTES);
  store_count  = 0;

  // Measure: lines that prefetch a missing line, then one failing store in
  // a quiet resident loop
  program_h  = corner_program("record_storm");
  line_index = 0;
  for (int i = 0; i < MEASURE_LINES; i++) begin
    corner_words(program_h, SPARSE_BASE + ADDR_W'(128 * line_index), 0, 8);
    line_index++;
  end
  corner_loop(program_h, loop_line[0], QUIET_PASSES / 2);
  corner_store(program_h, loop_line[0], STORE_MEASURE, 64'h5);
  corner_loop(program_h, loop_line[0], QUIET_PASSES);
  storm_start = program_h.size();

  // Storm: fresh lines with stores, then the resident loop with stores
  for (int round = 0; round < ROUNDS; round++) begin
    for (int i = 0; i < ROUND_LINES; i++) begin
      logic [ADDR_W-1:0] line;
      line = SPARSE_BASE + ADDR_W'(128 * line_index);
      line_index++;
      for (int w = 0; w < 8; w++) begin
        if (w % 2 == 1) begin
          corner_store(program_h, line + ADDR_W'(8 * w), STORE_BAD + ADDR_W'(8 * (store_count % 512)),
                       corner_hash(64'(store_count)));
          store_count++;
        end else begin
          corner_alu(program_h, line + ADDR_W'(8 * w));
        end
      end
    end
    loop_first[round] = program_h.size();
    for (int pass = 0; pass < LOOP_PASSES; pass++) begin
      for (int w = 0; w < 16; w++) begin
        logic [ADDR_W-1:0] pc;
        pc = loop_line[w / 8] + ADDR_W'(8 * (w % 8));
        if (w % 2 == 1) begin
          corner_store(program_h, pc, STORE_BAD + ADDR_W'(8 * (store_count % 512)),
                       corner_hash(64'(store_count)));
          store_count++;
        end else begin
          corner_alu(program_h, pc);
        end
      end
    end
    loop_last[round] = program_h.size();
  end
  corner_loop(program_h, loop_line[0], QUIET_PASSES);

  // The other pairs run a clean loop with stores beside it
  background = corner_program("record_storm_background");
  for (int pass = 0; pass < 400; pass++) begin
    corner_words(background, corner_line(11, 64), 0, 6);
    corner_store(background, corner_line(11, 64) + 48, STORE_GOOD + 40'h10_0000 +
                 ADDR_W'(8 * (pass % 64)), corner_hash(64'(pass)));
    corner_words(background, corner_line(11, 64), 7, 1);
  end
  for (int p = 0; p < NUM_PAIRS; p++) pair_program[p] = (p == pair) ? program_h : background;

  // Missing lines after every storm line, failing stores
  rule.id        = {PAIR_W'(pair), 2'b00};
  rule.id_mask   = 4'b1100;
  rule.addr      = SPARSE_BASE + 64;
  rule.addr_mask = 40'hFF_FF00_0040;
  rule.beat      = FILL_BEATS - 1;
  rule.resp      = AXI_RESP_DECERR;
  rule.count     = 0;
  l2_read_errors.push_back(rule);
  rule.addr      = STORE_BAD;
  rule.addr_mask = 40'hFF_FF00_0000;
  rule.beat      = 0;
  rule.resp      = AXI_RESP_SLVERR;
  l2_write_errors.push_back(rule);
  rule.addr      = STORE_MEASURE;
  rule.resp      = AXI_RESP_DECERR;
  rule.count     = 1;
  l2_write_errors.push_back(rule);

  quiet_traffic();
  clear_fault_plans();
  set_idle_noise(1'b1);
  records_monitor_start();
  faults_on            = 1'b0;
  storm_measure_pair   = pair;
  storm_fill_beat      = 0;
  storm_fill_raise     = 0;
  storm_store_response = 0;
  storm_store_raise    = 0;
  storm_irq_last       = 1'b0;
  storm_read_failed    = '{default: 1'b0};
  storm_measure_on     = 1'b1;
  corner_start(1'b0);
  reg_write(REG_BUCKET, FAST_REFILL);
  reg_write(REG_RETRY_WINDOW, 32'd1);

  // --------------------------------------------------------------------------
  // Raise latencies, then a clean start for the reference
  // --------------------------------------------------------------------------
  while (storm_fill_raise == 0 && cycle < 20_000) next_cycle();
  while (bus_fill_errors[pair] < MEASURE_LINES - 1 && cycle < 20_000) next_cycle();
  wait_cycles(8);
  pop_records(pair, records, lost);
  if (records.size() != MEASURE_LINES - 1 || lost != 0) begin
    fail($sformatf("pair %0d: %0d records and %0d lost for %0d failed prefetches", pair,
                   records.size(), lost, MEASURE_LINES - 1));
  end
  foreach (records[i]) begin
    logic [ADDR_W-1:0] hole;
    hole = SPARSE_BASE + ADDR_W'(128 * (i + 1) + 64);
    corner_check_record(pair, records[i], EVT_FILL_ERROR, 0, records[i].way, int'(set_of(hole)),
                        hole, "failed prefetch");
  end
  while (storm_store_raise == 0 && cycle < 20_000) next_cycle();
  wait_cycles(4);
  pop_records(pair, records, lost);
  if (records.size() != 1 || lost != 0) begin
    fail($sformatf("pair %0d: %0d records and %0d lost for the store error", pair, records.size(),
                   lost));
  end else begin
    corner_check_record(pair, records[0], EVT_STORE_ERROR, 0, 0, 0, STORE_MEASURE, "store error");
  end
  storm_measure_on    = 1'b0;
  fill_error_latency  = 32'(storm_fill_raise - storm_fill_beat);
  store_error_latency = 32'(storm_store_raise - storm_store_response);
  $display("pair %0d: fill error raised %0d cycles after its last beat, store error %0d after its B",
           pair, fill_error_latency, store_error_latency);
  if (storm_fill_raise < storm_fill_beat || storm_store_raise < storm_store_response ||
      fill_error_latency > 8 || store_error_latency > 8) begin
    fail("raise latencies out of range");
  end
  reg_write(pair_reg(pair, PAIR_CTRL), CTRL_CLR_COUNTERS);
  wait_cycles(2);
  next_cycle();
  if (core_retired[pair][ROLE_MAIN] + 100 > storm_start) begin
    fail($sformatf("pair %0d at record %0d, too close to the storm at %0d", pair,
                   core_retired[pair][ROLE_MAIN], storm_start));
  end
  faults_clear();
  faults_reset_cases();
  stimulus_base = bus_store_errors[pair] + bus_fill_errors[pair];
  bus_events_on = 1'b1;
  faults_on     = 1'b1;

  // --------------------------------------------------------------------------
  // Storm
  // --------------------------------------------------------------------------
  storm_stop  = 1'b0;
  storm_pause = 1'b0;
  flips       = 0;
  tag_flips   = 0;
  mismatches  = 0;
  fork
    storm_registers(pair);
    begin
      for (int round = 0; round < ROUNDS; round++) begin
        while (core_retired[pair][ROLE_MAIN] < loop_first[round] + 32) next_cycle();
        while (core_retired[pair][ROLE_MAIN] + 96 < loop_last[round]) begin
          int unsigned choice;
          wait_steady(pair, 2);
          choice = rng.below(10);
          storm_hold_responses();
          if (choice < 7 || !ROLLBACK_EN) begin
            if (choice < 5) begin
              logic [ADDR_W-1:0] word;
              int unsigned       first;
              word  = loop_line[rng.below(2)] + ADDR_W'(8 * rng.below(8));
              first = rng.below(ECC_CODE_W);
              if (choice < 3) flip_fetch_word(pair, word, first);
              else flip_fetch_word(pair, word, first, (first + 1 + rng.below(ECC_CODE_W - 1)) %
                                   ECC_CODE_W);
              flips++;
            end else begin
              flip_fetch_tag(pair, loop_line[rng.below(2)], rng.below(TAG_ENTRY_W));
              tag_flips++;
            end
            while (fetch_watch[pair].armed && fetch_watch[pair].due == 0) next_cycle();
            if (fetch_watch[pair].armed) storm_meet(pair, fetch_watch[pair].due);
            wait_flip_event(pair);
          end else begin
            longint unsigned when;
            when = cycle + 3;
            schedule_fetch_mismatch(pair, when);
            storm_meet(pair, when + 2);
            wait_fence_cycle(pair);
            mismatches++;
          end
          wait_cycles(4);
          storm_release();
          wait_cycles(rng.range(20, 60));
          next_cycle();
        end
      end
      wait_programs();
      storm_stop = 1'b1;
    end
  join

  for (int p = 0; p < NUM_PAIRS; p++) drain_records(p, popped);
  read_all_counters();
  $display("pair %0d storm: %0d events (%0d store errors, %0d fill errors, %0d data flips, %0d tag flips, %0d mismatches)",
           pair, faults_events[pair], bus_store_errors[pair], bus_fill_errors[pair], flips,
           tag_flips, mismatches);
  $display("storm cases: %0d cycles with several sources, %0d with room for only some, %0d pops on a full queue in an event cycle, %0d clears in an event cycle",
           faults_multi_source, faults_partial_room, faults_pop_on_full, faults_clear_meets);
  if (faults_events[pair] + stimulus_base != bus_store_errors[pair] + bus_fill_errors[pair] +
                                             flips + tag_flips + mismatches) begin
    fail($sformatf("pair %0d: %0d events in the reference for the stimulus above", pair,
                   faults_events[pair]));
  end
  if (faults_multi_source == 0 || faults_partial_room == 0 || faults_pop_on_full == 0 ||
      faults_clear_meets == 0 || flips < 4 || tag_flips < 2 || bus_fill_errors[pair] == 0) begin
    fail("the storm did not reach every case it is meant to reach");
  end
  for (int p = 0; p < NUM_PAIRS; p++) if (p != pair) check_untouched(p, 15);
  expect_reference_clean(300);
  set_idle_noise(1'b0);
endtask

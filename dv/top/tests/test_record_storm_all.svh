// ============================================================================
// test_record_storm_all.svh : events of all four pairs with full queues
// ============================================================================

// verilog_format: off
localparam logic [39:0] STORM_ALL_SPARSE  = 40'h00_9600_0100;
localparam logic [39:0] STORM_ALL_BAD     = 40'h00_9900_0000;
localparam int unsigned STORM_ALL_PRELUDE = 4;
localparam int unsigned STORM_ALL_ROUNDS  = 32;
localparam int unsigned STORM_ALL_MEETS   = 40;
// verilog_format: on

bit storm_all_pause;
bit storm_all_idle;
bit storm_all_stop;

// Fresh lines spaced 128 bytes apart, whose next line fails on its last
// beat, and a resident loop of two lines, with a failing store on every
// other word
function automatic mln_tb_program storm_all_program(int unsigned pair, bit prelude);
  mln_tb_program program_h;
  logic [39:0]   loop_line[2];
  logic [39:0]   sparse;
  int unsigned   line_index;
  int unsigned   stores;

  program_h    = corner_program($sformatf("record_storm_all_%0d", pair));
  loop_line[0] = corner_line(28 + pair, 4);
  loop_line[1] = loop_line[0] + 40'(CORNER_LINE_BYTES);
  sparse       = STORM_ALL_SPARSE + 40'(pair) * 40'h4_0000;
  line_index   = 0;
  stores       = 0;

  if (prelude) begin
    for (int i = 0; i < STORM_ALL_PRELUDE; i++) begin
      corner_words(program_h, sparse + 40'(128 * line_index), 0, 8);
      line_index++;
    end
  end
  for (int round = 0; round <= STORM_ALL_ROUNDS; round++) begin
    if (round > 0) begin
      for (int i = 0; i < 3; i++) begin
        logic [39:0] line;
        line = sparse + 40'(128 * line_index);
        line_index++;
        for (int w = 0; w < 8; w++) begin
          if (w % 2 == 1) begin
            corner_store(program_h, line + 40'(8 * w), STORM_ALL_BAD + 40'(pair) * 40'h10_0000 +
                         40'(8 * (stores % 512)), corner_hash(64'(stores)));
            stores++;
          end else begin
            corner_alu(program_h, line + 40'(8 * w));
          end
        end
      end
    end
    for (int pass = 0; pass < 12; pass++) begin
      for (int w = 0; w < 16; w++) begin
        logic [39:0] pc;
        pc = loop_line[w/8] + 40'(8 * (w % 8));
        if (w % 2 == 1) begin
          corner_store(program_h, pc, STORM_ALL_BAD + 40'(pair) * 40'h10_0000 +
                       40'(8 * (stores % 512)), corner_hash(64'(stores)));
          stores++;
        end else begin
          corner_alu(program_h, pc);
        end
      end
    end
  end
  corner_loop(program_h, loop_line[0], 20);
  return program_h;
endfunction

// Random reads of every pair's registers, and a few pops and clears
task automatic storm_all_registers();
  logic [31:0] data;
  while (!storm_all_stop) begin
    int unsigned action;
    int unsigned target;
    storm_all_idle = storm_all_pause;
    if (storm_all_pause) begin
      @(posedge clk);
      continue;
    end
    action = rng.below(100);
    target = rng.below(NUM_PAIRS);
    if (action < 40) begin
      reg_read(pair_reg(target, COUNTER_BASE + 12'(4 * rng.below(UNIT_TYPES / 2))), data);
    end else if (action < 75) begin
      reg_read(pair_reg(target, PAIR_STATUS + 12'(4 * rng.below(5))), data);
    end else if (action < 85) begin
      reg_write(pair_reg(target, RECORD_POP), 32'h0);
    end else if (action < 89) begin
      reg_write(pair_reg(target, PAIR_CTRL), CTRL_CLR_COUNTERS);
    end else begin
      wait_cycles(rng.range(1, 6));
    end
  end
  storm_all_idle = 1'b1;
endtask

function automatic bit storm_all_may_meet(int unsigned pair);
  return dcls_core[pair][ROLE_MAIN].rst_n === 1'b1 &&
         core_retired[pair][ROLE_MAIN] + 300 < pair_program[pair].size();
endfunction

// All four pairs write failing stores and meet failing prefetches, so that
// each pair raises an event every few cycles with a full queue. In each
// meeting a fetch mismatch is placed on every pair that runs, in one
// cycle, with one pair's store error in the same cycle and, on half of
// them, a pop or a clear of that pair acting there. Register traffic reads
// every pair meanwhile. The model checks every read and every cycle of
// both interrupt lines.
task automatic test_record_storm_all();
  int unsigned meetings;
  int unsigned meeting_pairs;

  for (int p = 0; p < NUM_PAIRS; p++) pair_program[p] = storm_all_program(p, p == 0);
  unit_fail_stores(STORM_ALL_BAD);
  begin
    mln_tb_error_rule_t rule;
    rule.id        = '0;
    rule.id_mask   = '0;
    rule.addr      = STORM_ALL_SPARSE + 64;
    rule.addr_mask = 40'hFF_FF00_0040;
    rule.beat      = FILL_BEATS - 1;
    rule.resp      = AXI_RESP_DECERR;
    rule.count     = 0;
    l2_read_errors.push_back(rule);
  end

  quiet_traffic();
  clear_fault_plans();
  unit_monitor_start();
  for (int p = 0; p < NUM_PAIRS; p++) if (p != 1) unit_hold(p);
  corner_start(1'b0);
  reg_write(REG_RETRY_WINDOW, 32'd1);

  // Raise latencies: a failed prefetch of pair 0 and a store error of pair 1
  unit_measure_store_lag(1);
  unit_hold(1);
  unit_measure_fill_lag(0);
  wait_cycles(200);
  unit_start_model();
  for (int p = 0; p < NUM_PAIRS; p++) l2_b_hold_until[p] = 0;

  // --------------------------------------------------------------------------
  // Storm
  // --------------------------------------------------------------------------
  storm_all_stop  = 1'b0;
  storm_all_pause = 1'b0;
  meetings        = 0;
  meeting_pairs   = 0;
  fork
    storm_all_registers();
    begin
      for (int m = 0; m < STORM_ALL_MEETS; m++) begin
        longint unsigned flip;
        int unsigned     chosen[$];
        int unsigned     lead;
        wait_cycles(rng.range(100, 300));
        next_cycle();
        storm_all_pause = 1'b1;
        while (!storm_all_idle) next_cycle();
        unit_hold_all();
        wait_cycles(4);
        next_cycle();
        for (int p = 0; p < NUM_PAIRS; p++) if (storm_all_may_meet(p)) chosen.push_back(p);
        if (chosen.size() > 0) begin
          flip = cycle + 8;
          lead = chosen[rng.below(chosen.size())];
          foreach (chosen[i]) begin
            schedule_fetch_mismatch(chosen[i], flip);
            unit_raise_mismatch(chosen[i], flip);
          end
          for (int p = 0; p < NUM_PAIRS; p++) begin
            l2_b_hold_until[p] = flip + UNIT_MISMATCH_LAG - 64'(unit_store_lag) + (p == lead ? 0 : 1);
          end
          case (rng.below(4))
            0: apb_write_at(pair_reg(lead, RECORD_POP), 32'h0, flip + UNIT_MISMATCH_LAG - 1);
            1: apb_write_at(pair_reg(lead, PAIR_CTRL), CTRL_CLR_COUNTERS, flip + UNIT_MISMATCH_LAG - 1);
            default: ;
          endcase
          meetings++;
          meeting_pairs += chosen.size();
        end
        wait_cycles(12);
        for (int p = 0; p < NUM_PAIRS; p++) l2_b_hold_until[p] = 0;
        storm_all_pause = 1'b0;
      end
      for (int p = 0; p < NUM_PAIRS; p++) l2_b_hold_until[p] = 0;
      wait_programs();
      storm_all_stop = 1'b1;
    end
  join

  for (int p = 0; p < NUM_PAIRS; p++) begin
    unit_wait_quiet(p);
    unit_read_pair(p);
    unit_drain(p);
    unit_read_pair(p);
  end
  unit_report();
  $display("%0d meetings with %0d pair mismatches, %0d store and %0d fill errors in all", meetings,
           meeting_pairs, unit_store_errors[0] + unit_store_errors[1] + unit_store_errors[2] +
           unit_store_errors[3], unit_fill_errors[0] + unit_fill_errors[1] + unit_fill_errors[2] +
           unit_fill_errors[3]);
  if (unit_all_pairs == 0 || unit_multi_source == 0 || unit_lost_events == 0 ||
      unit_pop_meets == 0 || unit_clear_meets == 0 || meeting_pairs < 2 * STORM_ALL_MEETS ||
      unit_reads_checked < 1000) begin
    fail("the storm did not reach every case it is meant to reach");
  end
endtask

// ============================================================================
// test_ar_storm.svh : fill errors and mismatches of pair 0 beside three pairs
// ============================================================================

// verilog_format: off
localparam int unsigned STORM_MIN_MISMATCH = 2;
localparam int unsigned STORM_MIN_FRESH    = 40;
// verilog_format: on

// Shadow faults on pair 0 at random cycles while it runs
task automatic storm_mismatches(ref bit running);
  while (running) begin
    wait_cycles(rng.range(150, 600));
    if (dcls_core[0][ROLE_MAIN].rst_n === 1'b1) begin
      shadow_flips[0].push_back(output_flip(cycle + 2, 3'b001, 3'b000));
    end
  end
endtask

// Every read of pair 0 fails on its first beat, and pair 0 keeps fetching
// into its failing lines. Pairs 1 to 3 run their own programs on the plain
// L2 latency, and every fill they start from a fresh miss must be granted
// within the four-grant bound.
task automatic test_ar_storm();
  mln_tb_program program_h[NUM_PAIRS];
  logic [ADDR_W-1:0] lines[$];
  bit running;

  for (int p = 1; p < NUM_PAIRS; p++) begin
    program_h[p] = offer_program(p, $sformatf("ar_storm_%0d", p), lines);
  end
  program_h[0] = corner_storm_program();
  l2_read_errors.delete();
  corner_storm_errors();
  corner_keep_fetching = 1'b1;
  fetch_error_ok[0]    = 1'b1;
  fatal_ok[0]          = 1'b1;

  quiet_traffic();
  offer_default_windows();
  offer_window[0]  = CORNER_STORM_BASE;
  offer_latency_on = 1'b1;
  offer_start(program_h, CORNER_SLOW_REFILL);

  running = 1'b1;
  fork
    storm_mismatches(running);
    begin
      while (!(core_finished[1][ROLE_MAIN] && core_finished[2][ROLE_MAIN] &&
               core_finished[3][ROLE_MAIN])) begin
        wait_cycles(32);
        offer_reset_fatal();
      end
      running = 1'b0;
    end
  join

  // Pair 0 back to an empty program, so that the run can end
  corner_keep_fetching = 1'b0;
  l2_read_errors.delete();
  pair_program[0] = null;
  offer_reset_fatal();
  corner_pair_reset(0);
  corner_wait_run(0);
  offer_finish();
  offer_on         = 1'b0;
  offer_latency_on = 1'b0;

  offer_report("ar_storm");
  for (int p = 1; p < NUM_PAIRS; p++) begin
    $display("ar_storm: pair %0d %0d fresh fills, granted within %0d cycles, worst fill %0d cycles, %0d over %0d",
             p, offer_latency_count[p], offer_grant_worst[p], offer_latency_worst[p],
             offer_latency_over[p], OFFER_VICTIM_FILL);
    check_no_events(p);
    if (offer_latency_count[p] < STORM_MIN_FRESH) begin
      fail($sformatf("pair %0d: %0d fresh fills measured", p, offer_latency_count[p]));
    end
  end
  if (offer_events[0][EVT_MISMATCH] < STORM_MIN_MISMATCH) fail("too few mismatches of pair 0");
  if (offer_events[0][EVT_FILL_ERROR] == 0 || offer_events[0][EVT_TOKEN_FENCE] == 0) begin
    fail("pair 0 was not fenced by its fill errors");
  end
  offer_check_counters();
endtask

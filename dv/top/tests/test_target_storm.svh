// ============================================================================
// test_target_storm.svh : victim throughput and fill latency in the storm
// ============================================================================

// The same window is run twice from a block reset: first with pair 0's
// fills answered OKAY, then with every one of them answered SLVERR.
task automatic test_target_storm();
  localparam int unsigned WINDOW = 6000;
  int unsigned        quiet      [NUM_PAIRS];
  int unsigned        storm      [NUM_PAIRS];
  longint unsigned    start;
  longint unsigned    demoted;
  longint unsigned    cold_start;
  int unsigned        restarts;
  corner_fill_stats_t stats;

  // Quiet run
  corner_storm_phase(1'b0, WINDOW, quiet, start, restarts);
  void'(corner_report_fills("top_target_storm quiet", start - PAIR_RESET_CYCLES, start + WINDOW));

  // Storm run
  corner_storm_phase(1'b1, WINDOW, storm, start, restarts);
  $display("top_target_storm: window of %0d cycles, pair 0 restarted %0d times after overdraws",
           WINDOW, restarts);
  for (int p = 1; p < NUM_PAIRS; p++) begin
    real share;
    share = quiet[p] == 0 ? 0.0 : 100.0 * real'(storm[p]) / real'(quiet[p]);
    $display("top_target_storm: pair %0d retired %0d quiet, %0d storm, %0.1f%% (target %0d%%)", p,
             quiet[p], storm[p], share, CORNER_VICTIM_SHARE);
    if (quiet[p] == 0 || share < real'(CORNER_VICTIM_SHARE)) begin
      fail($sformatf("pair %0d kept %0.1f%% of its quiet throughput", p, share));
    end
  end
  demoted = corner_first_error[0];
  cold_start = start - PAIR_RESET_CYCLES;
  if (!corner_report_fills("top_target_storm before pair 0 fails", cold_start, demoted)) begin
    fail($sformatf("a victim fill of the cold start took over %0d cycles", CORNER_VICTIM_FILL));
  end
  if (!corner_report_fills("top_target_storm after pair 0 fails", demoted, start + WINDOW)) begin
    fail($sformatf("a victim fill took more than %0d cycles in the storm", CORNER_VICTIM_FILL));
  end
  stats = corner_fill_stats(0, start, start + WINDOW, 1'b0);
  $display("top_target_storm: pair 0 %0d fills in the window", stats.count);
  if (stats.count == 0) fail("pair 0 made no fill in the storm");

  corner_storm_stop();
  wait_programs();
  for (int p = 1; p < NUM_PAIRS; p++) check_no_events(p);
endtask

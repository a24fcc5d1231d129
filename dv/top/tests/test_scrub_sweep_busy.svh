// ============================================================================
// test_scrub_sweep_busy.svh : sweep time with the fetch port busy
// ============================================================================

typedef struct {
  string       label;
  int unsigned interval;
  bit          fills;
  int unsigned first;
  int unsigned last;
} scrub_phase_t;

// A hot line fetched in every cycle, and in the fill phases a fresh line
// every 16 hot records. Each fresh line is a demand miss with a prefetch
// behind it, so row writes land while the hot loop hits.
function automatic scrub_phase_t scrub_busy_phase(mln_tb_program program_h, scrub_phase_t phase,
                                                  logic [ADDR_W-1:0] hot, logic [ADDR_W-1:0] fresh,
                                                  int unsigned cycles);
  phase.first = program_h.size();
  if (!phase.fills) begin
    corner_loop(program_h, hot, cycles / 8);
  end else begin
    for (int unsigned i = 0; i < cycles / 44; i++) begin
      corner_loop(program_h, hot, 2);
      corner_alu(program_h, fresh);
      fresh += ADDR_W'(2 * CORNER_LINE_BYTES);
    end
  end
  phase.last = program_h.size();
  return phase;
endfunction

task automatic scrub_measure_phase(int unsigned pair, tb_scrub_ref model, scrub_phase_t phase);
  longint unsigned    from;
  longint unsigned    to;
  longint unsigned    accepted;
  longint unsigned    presented;
  scrub_sweep_stats_t stats;
  int unsigned        over;
  int unsigned        worst_run;

  // Past the first sweep under the new interval, up to the phase end
  corner_wait_retired(pair, phase.first + 64);
  wait_cycles(model.sweep_bound());
  from                  = cycle;
  accepted              = scrub_accepted[pair];
  presented             = scrub_presented[pair];
  scrub_run_watch[pair] = model.run_limit();
  scrub_long_runs[pair].delete();
  corner_wait_retired(pair, phase.last - 64, 2_000_000);
  to                    = cycle;
  scrub_close_run(pair);
  scrub_run_watch[pair] = '1;
  accepted              = scrub_accepted[pair] - accepted;
  presented             = scrub_presented[pair] - presented;

  stats                 = scrub_sweep_stats(pair, from, to);
  $display(
      "top_scrub_sweep_busy: %s, N = %0d: %0d sweeps, %0d to %0d cycles (mean %0.1f), busy sweep time %0d, bound %0d, fetch port %0d%% presented %0d%% accepted",
      phase.label, model.interval, stats.count, stats.shortest, stats.longest, stats.mean,
      model.sweep_time(), model.sweep_bound(), 100 * presented / (to - from),
      100 * accepted / (to - from));

  if (stats.count < 2) fail($sformatf("%s: only %0d sweeps measured", phase.label, stats.count));
  if (stats.longest > model.sweep_time() + SCRUB_POLL_CYCLES) begin
    fail($sformatf(
         "%s, N = %0d: sweep of %0d cycles, at most %0d (bound %0d)",
         phase.label,
         model.interval,
         stats.longest,
         model.sweep_time(),
         model.sweep_bound()
         ));
  end

  // With every cycle taken by a hit, every row waits for its forced read
  if (!phase.fills) begin
    if (presented + 8 < to - from) begin
      fail($sformatf("%s: fetch presented in %0d of %0d cycles", phase.label, presented, to - from));
    end
    if (stats.count > 0 && stats.shortest + SCRUB_POLL_CYCLES < model.sweep_time()) begin
      fail($sformatf(
           "%s, N = %0d: sweep of %0d cycles with the port busy, expected at least %0d",
           phase.label,
           model.interval,
           stats.shortest,
           model.sweep_time()
           ));
    end
  end

  // Forced reads: at most N hits back to back, but during the golden scan.
  // With a fetch in every cycle that is one run a sweep, and the window can
  // cut a sweep at each end.
  over      = 0;
  worst_run = 0;
  for (int i = 0; i < scrub_long_runs[pair].size(); i++) begin
    scrub_run_t run;
    run = scrub_long_runs[pair][i];
    if (run.length > worst_run) worst_run = run.length;
    if (run.length > model.run_limit_at_wrap()) over++;
  end
  $display("top_scrub_sweep_busy: %s, N = %0d: %0d runs over N, longest %0d fetches back to back",
           phase.label, model.interval, scrub_long_runs[pair].size(), worst_run);
  if (over != 0 || (!phase.fills && scrub_long_runs[pair].size() > stats.count + 2)) begin
    fail($sformatf(
         "%s, N = %0d: %0d runs of more than %0d fetches back to back (%0d over %0d), %0d sweeps",
         phase.label,
         model.interval,
         scrub_long_runs[pair].size(),
         model.run_limit(),
         over,
         model.run_limit_at_wrap(),
         stats.count
         ));
  end
endtask

task automatic test_scrub_sweep_busy();
  mln_tb_program          program_h;
  tb_scrub_ref            model;
  int unsigned            pair;
  logic        [ADDR_W-1:0] hot;
  logic        [ADDR_W-1:0] fresh;
  scrub_phase_t           phases [4];
  int unsigned            expected[EVT_TYPES];

  model  = new(ROLLBACK_EN);
  pair   = rng.below(NUM_PAIRS);
  hot    = corner_line(0, rng.range(0, 127));
  fresh  = CORNER_DATA_BASE;
  phases = '{
      '{label: "hits", interval: 64, fills: 1'b0, first: 0, last: 0},
      '{label: "hits and fills", interval: 64, fills: 1'b1, first: 0, last: 0},
      '{label: "hits", interval: 1, fills: 1'b0, first: 0, last: 0},
      '{label: "hits and fills", interval: 1, fills: 1'b1, first: 0, last: 0}
  };

  program_h = corner_program("scrub_sweep_busy");
  corner_words(program_h, hot, 0, 8);
  foreach (phases[k]) begin
    model.interval = phases[k].interval;
    phases[k] = scrub_busy_phase(program_h, phases[k], hot, fresh, 5 * model.sweep_bound());
    fresh += ADDR_W'(CORNER_SET_SPAN) * ADDR_W'(64);
  end
  corner_words(program_h, hot, 0, 8);

  quiet_traffic();
  corner_background(pair, program_h, 1'b0);
  boot_addr[pair] = program_h.records[0].pc;
  corner_start();
  reg_expect(REG_BUILD, BUILD_VALUE);
  reg_expect(REG_SCRUB_INTERVAL, SCRUB_INTERVAL_RESET);
  scrub_clear_logs();
  scrub_monitor_on = 1'b1;
  scrub_poll_start(pair);

  model.interval = SCRUB_INTERVAL_RESET;
  foreach (phases[k]) begin
    if (phases[k].interval != model.interval) begin
      corner_wait_retired(pair, phases[k].first);
      scrub_set_interval(model, phases[k].interval);
    end
    scrub_measure_phase(pair, model, phases[k]);
  end

  scrub_poll_stop(pair);
  wait_programs();
  scrub_monitor_on = 1'b0;

  expected = '{default: 0};
  corner_expect_counters(pair, expected);
  corner_check_others(pair, 1'b0);
endtask

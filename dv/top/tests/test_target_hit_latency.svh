// ============================================================================
// test_target_hit_latency.svh : hit latency and one fetch per cycle
// ============================================================================

task automatic test_target_hit_latency();
  localparam int unsigned LOOP_PASSES = 64;
  mln_tb_program                program_h;
  int unsigned                  pair;
  logic            [ADDR_W-1:0] hot;
  int unsigned                  loop_start;
  int unsigned                  loop_end;
  longint unsigned              from;
  longint unsigned              to;
  int unsigned                  hits;
  int unsigned                  back_to_back;
  int unsigned                  shortest;
  int unsigned                  longest;
  longint unsigned              previous;

  pair = rng.below(NUM_PAIRS);
  hot = corner_line(0, rng.range(0, 127));

  program_h = corner_program("hot_loop");
  corner_words(program_h, hot, 0, 8);
  loop_start = program_h.size();
  corner_loop(program_h, hot, LOOP_PASSES);
  loop_end = program_h.size();
  corner_words(program_h, hot, 0, 8);

  quiet_traffic();
  corner_background(pair, program_h, 1'b0);
  corner_start();

  // Window well inside the loop, with the line and its prefetch long done
  corner_wait_retired(pair, loop_start + 64);
  from = cycle;
  corner_wait_retired(pair, loop_end - 32);
  to = cycle;
  wait_programs();

  hits         = 0;
  back_to_back = 0;
  shortest     = '1;
  longest      = 0;
  previous     = 0;
  for (int i = 0; i < corner_fetches[pair].size(); i++) begin
    corner_fetch_t fetch;
    int unsigned   latency;
    fetch = corner_fetches[pair][i];
    if (fetch.accept < from || fetch.accept >= to) continue;
    latency = fetch.answer - fetch.accept;
    hits++;
    if (latency < shortest) shortest = latency;
    if (latency > longest) longest = latency;
    if (previous != 0 && fetch.accept == previous + 1) back_to_back++;
    previous = fetch.accept;
  end
  if (corner_count_reads(pair, hot, from, to) != 0) fail("hot line read inside the window");
  $display("top_target_hit_latency: %0d hits, %0d to %0d cycles (target %0d), %0d back to back",
           hits, shortest, longest, CORNER_HIT_LATENCY, back_to_back);
  if (hits < 200) fail($sformatf("only %0d hits measured", hits));
  if (shortest != CORNER_HIT_LATENCY || longest != CORNER_HIT_LATENCY) begin
    fail($sformatf(
         "hit latency %0d to %0d cycles, expected %0d", shortest, longest, CORNER_HIT_LATENCY));
  end
  if (back_to_back + 1 != hits) begin
    fail($sformatf("%0d of %0d hits accepted in consecutive cycles", back_to_back + 1, hits));
  end
  check_no_events(pair);
endtask

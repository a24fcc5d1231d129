// ============================================================================
// test_review_r6_storm.svh : eight fill slots at once in the storm
// ============================================================================

// The four pairs leave the block reset together, so every pair misses at
// once. A pair makes no prefetch until one of its own fills has ended with
// every beat OKAY (rule L1), so the burst holds the four demand fills
// only. Every fill of pair 0 fails, and pair 0 is reset by software
// whenever an overdraw fences it.
task automatic test_review_r6_storm();
  localparam int unsigned WINDOW = 6000;
  int unsigned     retired      [NUM_PAIRS];
  longint unsigned start;
  longint unsigned demoted;
  longint unsigned cold_start;
  int unsigned     restarts;
  int unsigned     pair0_reads;
  int unsigned     pair0_failed;
  int unsigned     fill_errors;
  int unsigned     fences;
  longint unsigned proven      [NUM_PAIRS];
  int unsigned     early_prefetches;

  corner_storm_phase(1'b1, WINDOW, retired, start, restarts);

  // The eight requests of the cold start
  for (int p = 0; p < NUM_PAIRS; p++) begin
    $display("r6 storm: pair %0d first fill requests at +%0d and +%0d", p,
             corner_first_rise[p][0] - start, corner_first_rise[p][1] - start);
  end
  $display("r6 storm: eight fill slots within three cycles %0d times", corner_eight_windows);

  // No prefetch of a pair before its first fill that ended with every beat
  // OKAY; pair 0 never has one
  foreach (proven[p]) proven[p] = 0;
  foreach (corner_reads[i]) begin
    corner_read_t read;
    read = corner_reads[i];
    if (!read.issued || read.kind == RD_KIND_DEV || read.error) continue;
    if (proven[read.pair] == 0 || read.last < proven[read.pair]) proven[read.pair] = read.last;
  end
  early_prefetches = 0;
  foreach (corner_reads[i]) begin
    corner_read_t read;
    read = corner_reads[i];
    if (read.cls != RD_CLASS_PREFETCH || read.request < start - PAIR_RESET_CYCLES) continue;
    if (proven[read.pair] == 0 || read.request <= proven[read.pair]) begin
      early_prefetches++;
      if (early_prefetches <= 4) begin
        $display("  pair %0d prefetch of %h requested at +%0d, %s", read.pair, read.addr,
                 read.request - start, proven[read.pair] == 0 ? "pair never proven" :
                 $sformatf("pair proven at +%0d", proven[read.pair] - start));
      end
    end
  end
  $display("r6 storm: %0d prefetches requested by pairs not yet proven", early_prefetches);
  if (early_prefetches != 0) fail("a pair requested a prefetch before one of its fills ended clean");
  if (proven[0] != 0) fail("a fill of pair 0 ended without an error beat");

  // Every victim fill, before and after pair 0's first error response
  demoted = corner_first_error[0];
  $display("r6 storm: first error response of pair 0 at +%0d", demoted - start);
  cold_start = start - PAIR_RESET_CYCLES;
  if (!corner_report_fills("r6 storm before pair 0 fails", cold_start, demoted)) begin
    fail($sformatf("a victim fill of the cold start took over %0d cycles", CORNER_VICTIM_FILL));
  end
  if (!corner_report_fills("r6 storm after pair 0 fails", demoted, start + WINDOW)) begin
    fail($sformatf("a victim fill took more than %0d cycles", CORNER_VICTIM_FILL));
  end

  // Pair 0 failed every read and was fenced by overdraws
  pair0_reads  = 0;
  pair0_failed = 0;
  foreach (corner_reads[i]) begin
    if (corner_reads[i].pair != 0 || !corner_reads[i].issued) continue;
    pair0_reads++;
    if (corner_reads[i].error) pair0_failed++;
  end
  read_counter(0, EVT_FILL_ERROR, fill_errors);
  read_counter(0, EVT_TOKEN_FENCE, fences);
  $display("r6 storm: pair 0 %0d reads, %0d failed, %0d fill errors, %0d fences, %0d restarts",
           pair0_reads, pair0_failed, fill_errors, fences, restarts);
  if (pair0_reads == 0 || pair0_failed != pair0_reads) fail("pair 0 read without an error");
  if (fences == 0 || fences != restarts && fences != restarts + 1) begin
    fail($sformatf("%0d token fences for %0d restarts", fences, restarts));
  end

  corner_storm_stop();
  wait_programs();
  for (int p = 1; p < NUM_PAIRS; p++) check_no_events(p);
endtask

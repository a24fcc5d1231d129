// ============================================================================
// test_target_corrected_32.svh : corrected instruction after a single-bit error
// ============================================================================

// One pair runs alone. Each trial corrupts one bit of a resident word while
// the core loops elsewhere, then the core fetches that word.
task automatic test_target_corrected_32();
  localparam int unsigned TRIALS = 6;
  mln_tb_program                program_h;
  int unsigned                  pair;
  logic            [ADDR_W-1:0] lines     [   TRIALS];
  logic            [ADDR_W-1:0] targets   [   TRIALS];
  int unsigned                  bits      [   TRIALS];
  int unsigned                  waits     [   TRIALS];
  longint unsigned              flips     [   TRIALS];
  logic            [ADDR_W-1:0] filler;
  int unsigned                  worst;
  int unsigned                  expected  [EVT_TYPES];

  pair   = rng.below(NUM_PAIRS);
  filler = corner_line(3, 127);
  for (int i = 0; i < TRIALS; i++) begin
    lines[i]   = corner_line(i % 3, 8 + 16 * i + rng.below(8));
    targets[i] = lines[i] + ADDR_W'(8 * rng.below(8));
    bits[i]    = rng.below(ECC_CODE_W);
  end

  program_h = corner_program("corrected_word");
  for (int i = 0; i < TRIALS; i++) corner_words(program_h, lines[i], 0, 8);
  for (int i = 0; i < TRIALS; i++) begin
    waits[i] = program_h.size();
    corner_loop(program_h, filler, 30);
    corner_alu(program_h, targets[i]);
  end

  quiet_traffic();
  corner_background(pair, program_h, 1'b0);
  corner_start();

  for (int i = 0; i < TRIALS; i++) begin
    int way;
    corner_wait_retired(pair, waits[i] + 100);
    way = corner_way_of(pair, lines[i]);
    if (way < 0) begin
      fail($sformatf("pair %0d: line %h not resident", pair, lines[i]));
      return;
    end
    corner_flip_word(pair, way, targets[i], bits[i]);
    flips[i] = cycle;
  end
  wait_programs();

  // Acceptance of the fetch of the word to its good response
  worst = 0;
  for (int i = 0; i < TRIALS; i++) begin
    bit found;
    found = 1'b0;
    for (int k = 0; k < corner_fetches[pair].size() && !found; k++) begin
      corner_fetch_t fetch;
      fetch = corner_fetches[pair][k];
      if (fetch.accept < flips[i] || fetch.addr !== targets[i]) continue;
      found = 1'b1;
      $display("top_target_corrected_32: trial %0d, bit %0d at %h: %0d cycles (target %0d)", i,
               bits[i], targets[i], fetch.answer - fetch.accept, CORNER_CORRECTED_MAX);
      if (fetch.error !== 1'b0) fail("corrected fetch answered with the error flag");
      if (fetch.answer - fetch.accept > worst) worst = fetch.answer - fetch.accept;
    end
    if (!found) fail($sformatf("no fetch of %h after its flip", targets[i]));
  end
  $display("top_target_corrected_32: worst %0d cycles over %0d trials", worst, TRIALS);
  if (worst > CORNER_CORRECTED_MAX) begin
    fail($sformatf("corrected word after %0d cycles, target %0d", worst, CORNER_CORRECTED_MAX));
  end

  expected = '{default: 0};
  expected[EVT_DATA_SINGLE] = TRIALS;
  corner_expect_counters(pair, expected);
  corner_expect_bucket(pair, CORNER_FULL_BUCKET - TRIALS, "after the refetches");
endtask

// ============================================================================
// test_scrub_reset.svh : block and pair resets in mid-sweep
// ============================================================================

// The first sweep after a reset, as seen by polling the sweep count
task automatic scrub_first_sweep(int unsigned pair, tb_scrub_ref model, int unsigned previous,
                                 longint unsigned released, string what);
  logic        [31:0] data;
  longint unsigned    limit;
  limit = released + model.sweep_time() + SCRUB_POLL_CYCLES + 2;
  do begin
    reg_read(pair_reg(pair, RECOVERY), data);
  end while (32'(data[31:16]) == previous && cycle <= limit + 64);
  $display("top_scrub_reset: %s: pair %0d sweep %0d done %0d cycles after the release (at most %0d)",
           what, pair, data[31:16], cycle - released, model.sweep_time());
  if (32'(data[31:16]) != previous + 1 || cycle > limit) begin
    fail($sformatf(
         "%s: pair %0d sweep count %0d at %0d cycles after the release, expected %0d within %0d",
         what,
         pair,
         data[31:16],
         cycle - released,
         previous + 1,
         model.sweep_time()
         ));
  end
endtask

task automatic test_scrub_reset();
  localparam int unsigned RESET_PAIR = 2;
  localparam int unsigned PAIR_RESETS = 6;
  tb_scrub_ref              model;
  longint unsigned          released;
  int unsigned              sweeps     [NUM_PAIRS];
  int unsigned              later;
  logic            [31:0]   status;
  logic                     slverr;

  model = new(ROLLBACK_EN);
  randomize_traffic();
  assign_all_programs(rng.below(NUM_PROGRAMS));
  for (int p = 0; p < NUM_PAIRS; p++) boot_addr[p] = pair_program[p].records[0].pc;

  block_reset();
  first_access_after_block_reset(1'b1);
  scrub_set_interval(model, 1);

  // ---------------------------------------------------------------------------
  // Block reset in mid-sweep
  // ---------------------------------------------------------------------------
  wait_cycles(rng.range(3000, 6000));
  for (int p = 0; p < NUM_PAIRS; p++) begin
    scrub_read_sweeps(p, sweeps[p]);
    if (sweeps[p] == 0) fail($sformatf("pair %0d: no sweep before the block reset", p));
  end
  wait_cycles(rng.range(1, 2 * model.sweep_bound()));
  block_reset(rng.range(3, 12));
  released = cycle;
  first_access_after_block_reset(1'b1);
  model.interval = SCRUB_INTERVAL_RESET;
  reg_expect(REG_BUILD, BUILD_VALUE);
  reg_expect(REG_SCRUB_INTERVAL, SCRUB_INTERVAL_RESET);
  for (int p = 0; p < NUM_PAIRS; p++) reg_expect(pair_reg(p, RECOVERY), 32'h0);
  scrub_first_sweep(0, model, 0, released, "block reset");
  scrub_set_interval(model, 1);

  // ---------------------------------------------------------------------------
  // Pair resets of one pair, each at its own phase of the sweep
  // ---------------------------------------------------------------------------
  for (int k = 0; k < PAIR_RESETS; k++) begin
    wait_cycles(rng.range(50, model.sweep_bound()));
    scrub_read_sweeps(RESET_PAIR, sweeps[RESET_PAIR]);
    corner_pair_reset(RESET_PAIR);

    // Access in the first cycle of RUN, in which the core's fetch and data
    // ports must take a request however the sweep stands
    @(posedge dcls_core[RESET_PAIR][ROLE_MAIN].rst_n);
    released = cycle;
    u_apb.read(pair_reg(RESET_PAIR, PAIR_STATUS), status, slverr, 1'b1);
    if (slverr !== 1'b0 || status !== STATUS_RUNNING) begin
      fail($sformatf("PAIR_STATUS in the first cycle of RUN reads %h (PSLVERR %b)", status, slverr));
    end
    scrub_read_sweeps(RESET_PAIR, later);
    if (later < sweeps[RESET_PAIR]) begin
      fail($sformatf("pair reset took the sweep count from %0d to %0d", sweeps[RESET_PAIR], later));
    end
    scrub_first_sweep(RESET_PAIR, model, later, released, $sformatf("pair reset %0d", k));
  end

  wait_programs();

  for (int p = 0; p < NUM_PAIRS; p++) begin
    int unsigned expected;
    expected = (p == RESET_PAIR) ? 2 + PAIR_RESETS : 2;
    check_no_events(p);
    if (pair_ref[p].releases != expected) begin
      fail($sformatf("pair %0d released %0d times, expected %0d", p, pair_ref[p].releases, expected
           ));
    end
  end
endtask

// ============================================================================
// test_reset_pair.svh : software reset of pair 2 while the others run on
// ============================================================================

localparam int unsigned RESET_PAIR = 2;

task automatic test_reset_pair();
  logic        [31:0] status;
  logic               slverr;
  int unsigned        fence_cycles;

  randomize_traffic();
  assign_all_programs(rng.below(NUM_PROGRAMS));

  block_reset();
  first_access_after_block_reset();

  // Pair reset in mid-program
  wait (core_retired[RESET_PAIR][ROLE_MAIN] >= pair_program[RESET_PAIR].size() / 3);
  @(posedge clk);
  reg_write(pair_reg(RESET_PAIR, PAIR_CTRL), CTRL_RESET);

  fence_cycles = 0;
  while (dcls_core[RESET_PAIR][ROLE_MAIN].rst_n !== 1'b0 && fence_cycles < 8) begin
    @(posedge clk);
    fence_cycles++;
  end
  if (dcls_core[RESET_PAIR][ROLE_MAIN].rst_n !== 1'b0) begin
    fail("pair reset did not put the main core in reset");
  end
  reg_expect(pair_reg(RESET_PAIR, PAIR_CTRL), 32'h0);

  // Register access starting in the first cycle of RUN
  @(posedge dcls_core[RESET_PAIR][ROLE_MAIN].rst_n);
  u_apb.read(pair_reg(RESET_PAIR, PAIR_STATUS), status, slverr, 1'b1);
  if (slverr !== 1'b0 || status !== STATUS_RUNNING) begin
    fail($sformatf("PAIR_STATUS after the pair reset reads %h (PSLVERR %b)", status, slverr));
  end

  wait_programs();

  for (int p = 0; p < NUM_PAIRS; p++) begin
    int unsigned expected;
    expected = (p == RESET_PAIR) ? 2 : 1;
    check_no_events(p);
    if (pair_ref[p].releases != expected) begin
      fail($sformatf("pair %0d released %0d times, expected %0d", p, pair_ref[p].releases, expected
           ));
    end
  end
endtask

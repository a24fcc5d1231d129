// ============================================================================
// test_ar_backpressure.svh : every read field under random ARREADY
// ============================================================================

// verilog_format: off
localparam int unsigned BACKPRESSURE_MIN_HELD  = 20;
localparam int unsigned BACKPRESSURE_MIN_BOUND = 1;
// verilog_format: on

// Long holds of ARREADY now and then, so that all four pairs miss at once
task automatic backpressure_stalls(ref bit running);
  while (running) begin
    wait_cycles(rng.range(100, 400));
    @(negedge clk);
    l2_ar_hold = running;
    wait_cycles(rng.range(30, 120));
    @(negedge clk);
    l2_ar_hold = 1'b0;
  end
endtask

task automatic test_ar_backpressure();
  mln_tb_program program_h[NUM_PAIRS];
  logic [ADDR_W-1:0] lines[$];
  bit running;
  logic [31:0] weights;

  l2_read_errors.delete();
  for (int p = 0; p < NUM_PAIRS; p++) begin
    program_h[p] = offer_program(p, $sformatf("ar_backpressure_%0d", p), lines);
  end

  randomize_traffic();
  l2_ar_ready_pct   = rng.range(25, 90);
  l2_ar_refuse_pct  = 30;
  l2_ar_stretch_max = 5;
  l2_read_extra_max = 16;
  $display("ARREADY %0d%%, first cycle refused in %0d%% of the offers, R gaps %0d%%",
           l2_ar_ready_pct, l2_ar_refuse_pct, l2_r_gap_pct);
  offer_default_windows();
  offer_start(program_h, 32'h0100_0008);

  // Random weights, under which the four-grant bound still holds
  weights = '0;
  for (int p = 0; p < NUM_PAIRS; p++) weights[4*p+:3] = 3'(rng.range(1, 4));
  $display("ARB_WEIGHT %h", weights);
  reg_write(REG_ARB_WEIGHT, weights);

  running = 1'b1;
  fork
    backpressure_stalls(running);
    begin
      wait_programs();
      running = 1'b0;
    end
  join
  l2_ar_hold = 1'b0;
  offer_on   = 1'b0;

  offer_report("ar_backpressure");
  for (int p = 0; p < NUM_PAIRS; p++) begin
    check_no_events(p);
    if (offer_count[p][0] == 0 || offer_count[p][1] == 0 || offer_prefetches[p] == 0 ||
        offer_count[p][OFFER_KIND_DEVICE] == 0 ||
        offer_held_cycles[p] < BACKPRESSURE_MIN_HELD) begin
      fail($sformatf("pair %0d: stimulus below its minimum", p));
    end
  end
  if (offer_bound_reached < BACKPRESSURE_MIN_BOUND) fail("too few waits of three grants");
endtask

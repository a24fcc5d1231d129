// ============================================================================
// test_review_r2_fence_fill_waiting.svh : fence with a fill waiting for its grant
// ============================================================================

// The L2 stops taking reads so that fill requests of every pair queue at
// the arbiter. A pair reset then fences one pair whose fill is waiting.
task automatic test_review_r2_fence_fill_waiting();
  mln_tb_program                             program_h;
  int unsigned                               pair;
  mln_rd_req_t [NUM_PAIRS-1:0][RD_SRC_N-1:0] requests;
  longint unsigned                           start;
  longint unsigned                           fence;
  longint unsigned                           rerun;
  bit                                        waiting;
  bit                                        others_waiting;
  bit                                        held_issued;
  logic [ADDR_W-1:0]                         waiting_line;
  int unsigned                               waiting_kind;
  int unsigned                               late_reads;

  pair = rng.below(NUM_PAIRS);

  // One new line per record keeps both fill slots busy
  program_h = corner_program("r2_fill_stride");
  corner_stride(program_h, CORNER_STORM_BASE + 40'h10_0000, 600);

  quiet_traffic();
  corner_background(pair, program_h, 1'b1);
  corner_start();
  wait_cycles(rng.range(1500, 3000));

  // Stall AR until the pair and another pair both wait for a grant
  l2_ar_ready_pct = 0;
  waiting         = 1'b0;
  start           = cycle;
  while (!waiting && cycle < start + 2000) begin
    @(negedge clk);
    requests       = corner_requests();
    others_waiting = 1'b0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      for (int k = 0; k < CORNER_FILL_SLOTS; k++) begin
        if (requests[p][k].valid !== 1'b1 || corner_request_rise[p][k] + 4 > cycle) continue;
        if (p == pair) begin
          waiting      = 1'b1;
          waiting_kind = k;
          waiting_line = requests[p][k].addr & CORNER_LINE_MASK;
        end else begin
          others_waiting = 1'b1;
        end
      end
    end
    waiting = waiting && others_waiting;
  end
  if (!waiting) begin
    fail("no fill of the pair waited behind other pairs");
    return;
  end
  $display("%0t pair %0d: fill of %h waits in slot %0d", $time, pair, waiting_line, waiting_kind);

  // Fence while the AR channel is still stalled
  reg_write(pair_reg(pair, PAIR_CTRL), CTRL_RESET);
  while (dcls_core[pair][ROLE_MAIN].rst_n === 1'b1 && cycle < start + 4000) @(posedge clk);
  fence       = cycle;
  held_issued = axi_ar.valid === 1'b1 && axi_ar.id[AXI_ID_W-1:AXI_KIND_W] == pair;
  wait_cycles(3);
  requests = corner_requests();
  for (int k = 0; k < RD_SRC_N; k++) begin
    if (requests[pair][k].valid === 1'b1) fail($sformatf("read request %0d still up after the fence", k));
  end

  // Without a granted read held on AR, the drain cannot wait for the bus
  if (!held_issued) begin
    start = cycle;
    while (dcls_core[pair][ROLE_MAIN].rst_n !== 1'b1 && cycle < start + 200) @(posedge clk);
    if (dcls_core[pair][ROLE_MAIN].rst_n !== 1'b1) begin
      fail("pair not back in RUN while its waiting fill could not be granted");
    end
  end
  l2_ar_ready_pct = 100;
  corner_wait_run(pair);

  wait_programs();

  // The waiting fill never reached AR before the rerun
  rerun      = corner_runs[pair][1].released;
  late_reads = 0;
  foreach (corner_reads[i]) begin
    corner_read_t read;
    read = corner_reads[i];
    if (read.pair == pair && read.issued && read.issue >= fence && read.issue < rerun &&
        !(held_issued && read.request < fence)) begin
      late_reads++;
    end
  end
  if (late_reads != 0) fail($sformatf("%0d reads of the fenced pair issued during its drain", late_reads));
  if (pair_ref[pair].releases != 2) fail($sformatf("pair released %0d times", pair_ref[pair].releases));
  $display("pair %0d: fenced at %0d with a read %s on AR, rerun at %0d", pair, fence,
           held_issued ? "held" : "not held", rerun);
  check_no_events(pair);
  corner_check_others(pair, 1'b1);
endtask

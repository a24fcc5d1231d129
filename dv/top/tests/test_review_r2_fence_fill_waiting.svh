// ============================================================================
// test_review_r2_fence_fill_waiting.svh : fence with a fill waiting for its grant
// ============================================================================

// The L2 stops taking reads so that the read requests of every pair queue
// behind the one held on AR. A pair reset then fences one pair whose fill
// is waiting for its grant.
task automatic test_review_r2_fence_fill_waiting();
  mln_tb_program                                 program_h;
  int unsigned                                   pair;
  mln_rd_req_t     [NUM_PAIRS-1:0][RD_SRC_N-1:0] requests;
  longint unsigned                               start;
  longint unsigned                               fence;
  longint unsigned                               rerun;
  bit                                            waiting;
  bit                                            others_waiting;
  bit                                            held_issued;
  logic            [   ADDR_W-1:0]               waiting_line;
  int unsigned                                   waiting_kind;
  int unsigned                                   late_reads;
  mln_tb_program                                 thrash;

  pair = rng.below(NUM_PAIRS);

  // One new line per record keeps both fill slots busy
  program_h = corner_program("r2_fill_stride");
  corner_stride(program_h, CORNER_STORM_BASE + 40'h10_0000, 600);

  // The other pairs thrash their caches, so that they request fills all the time
  quiet_traffic();
  thrash = programs["cache_thrash"];
  for (int p = 0; p < NUM_PAIRS; p++) pair_program[p] = thrash;
  pair_program[pair] = program_h;
  corner_start();
  wait_cycles(rng.range(1500, 3000));

  // Stall AR until the pair and another pair both wait for a grant. When
  // the read held on AR is the pair's own, the stall is let go and retried.
  waiting = 1'b0;
  for (int attempt = 0; attempt < 20 && !waiting; attempt++) begin
    l2_ar_ready_pct = 0;
    start           = cycle;
    while (!waiting && cycle < start + 300) begin
      @(negedge clk);
      requests       = corner_requests();
      others_waiting = axi_ar.valid === 1'b1 && axi_ar.id[AXI_ID_W-1:AXI_KIND_W] != pair;
      for (int p = 0; p < NUM_PAIRS; p++) begin
        for (int k = 0; k < RD_SRC_N; k++) begin
          if (requests[p][k].valid !== 1'b1 || corner_request_rise[p][k] + 4 > cycle) continue;
          if (p != pair) begin
            others_waiting = 1'b1;
          end else if (k != RD_KIND_DEV) begin
            waiting      = 1'b1;
            waiting_kind = k;
            waiting_line = requests[p][k].addr & CORNER_LINE_MASK;
          end
        end
      end
      waiting = waiting && others_waiting;
    end
    if (!waiting) begin
      l2_ar_ready_pct = 100;
      wait_cycles(rng.range(20, 200));
    end
  end
  if (!waiting) begin
    fail("no fill of the pair waited behind other pairs");
    l2_ar_ready_pct = 100;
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
    if (requests[pair][k].valid === 1'b1) fail($sformatf("request %0d up after the fence", k));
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
  if (late_reads != 0)
    fail($sformatf("%0d reads of the fenced pair issued during its drain", late_reads));
  if (pair_ref[pair].releases != 2)
    fail($sformatf("pair released %0d times", pair_ref[pair].releases));
  $display("pair %0d: fenced at %0d with a read %s on AR, rerun at %0d", pair, fence,
           held_issued ? "held" : "not held", rerun);
  check_no_events(pair);
  corner_check_others(pair, 1'b1);
endtask

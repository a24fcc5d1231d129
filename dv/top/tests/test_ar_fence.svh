// ============================================================================
// test_ar_fence.svh : pairs fenced around the grant of their own read
// ============================================================================

// verilog_format: off
localparam int unsigned FENCE_EPISODES     = 64;
localparam int unsigned FENCE_MIN_RESET    = 8;
localparam int unsigned FENCE_MIN_MISMATCH = 8;
localparam int unsigned FENCE_MIN_OVERDRAW = 2;
localparam int unsigned FENCE_MIN_AT_FENCE = 2;
localparam int unsigned FENCE_MIN_HELD_AR  = 4;
// verilog_format: on

// A pair in RUN with a fetch of a line not yet brought, or an unread
// device load, most likely has a read waiting at the arbiter
function automatic bit fence_likely_waiting(int unsigned pair);
  if (!offer_run[pair] || offer_latch[pair] != 0 || offer_restricted(pair, cycle)) return 1'b0;
  if (offer_wait_any[pair] || (offer_load_waiting[pair] && !offer_load_read[pair])) return 1'b1;
  foreach (offer_fetches[pair][i]) begin
    if (!offer_clean[pair].exists(offer_fetches[pair][i].addr[ADDR_W-1:6])) return 1'b1;
  end
  return 1'b0;
endfunction

// ARREADY is held until reads queue, and then released in a chosen cycle.
// The victim is the pair that the round-robin order gives the next grant
// among those known to wait, or the pair whose read is held. A software
// reset or a mismatch fences it from one cycle before that grant to three
// after, and ARREADY can be held again at once, so that the victim's new
// read waits on AR across its fence.
task automatic fence_episode();
  int              holder;
  int              victim;
  bit              mismatch;
  int unsigned     offset;
  int unsigned     open_cycles;
  longint unsigned now;
  longint unsigned handshake;
  longint unsigned fence_at;

  // Reads queue behind a held ARREADY
  @(negedge clk);
  l2_ar_hold = 1'b1;
  for (int i = 0; i < 400 && axi_ar.valid !== 1'b1; i++) @(negedge clk);
  if (axi_ar.valid !== 1'b1) begin
    l2_ar_hold = 1'b0;
    return;
  end
  repeat (rng.range(4, 40)) @(negedge clk);

  // Victim
  holder = 32'(axi_ar.id[AXI_ID_W-1:AXI_KIND_W]);
  victim = -1;
  if (!rng.chance(30)) begin
    for (int step = 1; step <= NUM_PAIRS && victim < 0; step++) begin
      int q;
      q = (holder + step) % NUM_PAIRS;
      if (fence_likely_waiting(q)) victim = q;
    end
  end
  if (victim < 0) victim = holder;
  if (dcls_core[victim][ROLE_MAIN].rst_n !== 1'b1) begin
    victim = -1;
    for (int p = 0; p < NUM_PAIRS && victim < 0; p++) begin
      if (dcls_core[p][ROLE_MAIN].rst_n === 1'b1) victim = p;
    end
  end
  if (victim < 0) begin
    l2_ar_hold = 1'b0;
    return;
  end

  // Fence from one cycle before the expected grant to three after it
  mismatch    = rng.chance(50);
  offset      = rng.chance(40) ? 2 : rng.below(5);
  open_cycles = rng.chance(60) ? rng.range(1, 2) : 0;

  // The holder's read is on AR until the handshake, and a later read of the
  // victim waits on AR when ARREADY drops again at once
  if (victim == holder && rng.chance(50)) offset = 0;
  if (offset >= 3) open_cycles = 1;
  now       = cycle;
  handshake = now + 6 + rng.below(3);
  fence_at  = handshake + offset - 1;
  if (mismatch) shadow_flips[victim].push_back(output_flip(fence_at - 2, 3'b001, 3'b000));
  fork
    begin
      if (!mismatch) begin
        offer_wait_mid(fence_at - 4);
        reg_write(pair_reg(victim, PAIR_CTRL), CTRL_RESET);
      end
    end
    begin
      offer_wait_mid(handshake - 1);
      l2_ar_hold = 1'b0;
      if (open_cycles != 0) begin
        offer_wait_mid(handshake - 1 + open_cycles);
        l2_ar_hold = 1'b1;
        repeat (rng.range(3, 30)) @(negedge clk);
        l2_ar_hold = 1'b0;
      end
    end
  join

  // Back in RUN, or fenced or held and reset
  for (int i = 0; i < 4000; i++) begin
    @(negedge clk);
    if (irq_fatal[victim] === 1'b1) break;
    if (cycle > fence_at + 8 && dcls_core[victim][ROLE_MAIN].rst_n === 1'b1) break;
  end
  offer_reset_fatal();
endtask

task automatic test_ar_fence();
  mln_tb_program program_h[NUM_PAIRS];
  logic [ADDR_W-1:0] lines[$];

  // Own programs, each with one line whose fills fail and overdraw
  l2_read_errors.delete();
  for (int p = 0; p < NUM_PAIRS; p++) begin
    program_h[p] = offer_program(p, $sformatf("ar_fence_%0d", p), lines);
    offer_plan_overdraw(p, lines[rng.range(4, OFFER_ROUNDS / 2)]);
    fatal_ok[p] = 1'b1;
  end

  randomize_traffic();
  l2_ar_ready_pct = 100;
  offer_default_windows();
  offer_start(program_h, OFFER_ONE_TOKEN);

  for (int e = 0; e < FENCE_EPISODES; e++) begin
    wait_cycles(rng.range(20, 150));
    offer_reset_fatal();
    fence_episode();
  end
  offer_finish();
  offer_on = 1'b0;

  offer_report("ar_fence");
  offer_check_counters();
  for (int p = 0; p < NUM_PAIRS; p++) begin
    reg_expect(pair_reg(p, PAIR_STATUS), 32'(PAIR_RUN), 32'h7);
  end

  // Stimulus reached
  if (offer_fences[OFFER_CAUSE_RESET] < FENCE_MIN_RESET ||
      offer_fences[OFFER_CAUSE_MISMATCH] < FENCE_MIN_MISMATCH ||
      offer_fences[OFFER_CAUSE_OTHER] < FENCE_MIN_OVERDRAW) begin
    fail("fewer fences than the test needs");
  end
  if (offer_at_fence[OFFER_CAUSE_RESET] < FENCE_MIN_AT_FENCE) begin
    fail("too few reads offered in the fence cycle of a pair reset");
  end
  if (offer_held_fence[OFFER_CAUSE_RESET] + offer_held_fence[OFFER_CAUSE_MISMATCH] <
      FENCE_MIN_HELD_AR) begin
    fail("too few reads held on AR across their pair's fence");
  end
endtask

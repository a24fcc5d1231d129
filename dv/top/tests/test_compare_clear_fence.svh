// ============================================================================
// test_compare_clear_fence.svh : mismatches around releases, resets and fences
// ============================================================================

// Channel masks of the mismatches a test plans, in order
bit [2:0] expected_channels[$];

// The shadow's first output of a release is compared three cycles after
// the main core's first RUN cycle r. A fetch valid inverted there must latch
// in r+3 and fence in r+4, whatever the delay lines held from reset.
task automatic compare_after_release(int unsigned pair, string what);
  longint unsigned release_cycle;
  wait_run_cycle(pair);
  release_cycle = cycle;
  schedule_flip(pair, output_flip(release_cycle + 1, 3'b000, 3'b111));
  schedule_flip(pair, output_flip(release_cycle + 2, 3'b001, 3'b110));
  expected_channels.push_back(3'b001);
  wait_fence_cycle(pair);
  if (cycle != release_cycle + 4) begin
    fail($sformatf("pair %0d %s: released in cycle %0d, fenced in cycle %0d, expected %0d", pair,
                   what, release_cycle, cycle, release_cycle + 4));
  end
endtask

task automatic test_compare_clear_fence();
  // verilog_format: off
  localparam int unsigned ITERATIONS  = 400;
  localparam int unsigned PLAN_AHEAD  = 6;
  localparam int          OFFSETS[5]  = '{-1, 0, 1, 2, 3};
  // verilog_format: on
  mln_tb_program                program_h;
  int unsigned                  pair;
  logic            [ADDR_W-1:0] code;
  int unsigned                  rollbacks;
  int unsigned                  popped;

  pair = rng.below(NUM_PAIRS);
  code = corner_line(7, rng.range(0, 120));
  expected_channels.delete();
  program_h = corner_program("compare_clear_fence");
  for (int k = 0; k < ITERATIONS; k++) begin
    corner_words(program_h, code, 0, 3);
    corner_store(program_h, code + 24, CORNER_DATA_BASE + ADDR_W'(8 * (k % 64)),
                 corner_hash(64'(k)));
    corner_words(program_h, code, 4, 3);
    corner_store(program_h, code + 56, CORNER_DATA_BASE + ADDR_W'(8 * (k % 64) + 512),
                 corner_hash(64'(k + ITERATIONS)));
  end

  randomize_traffic();
  corner_background(pair, program_h, 1'b0);
  clear_fault_plans();
  set_idle_noise(1'b1);
  records_monitor_start();
  corner_start();
  rollbacks = 0;

  // Release after the block reset, after the mismatch's own restart or
  // rollback, and after a software pair reset
  compare_after_release(pair, "after the block reset");
  compare_after_release(pair, ROLLBACK_EN ? "after a rollback" : "after a restart");
  if (ROLLBACK_EN) rollbacks += 2;
  wait_steady(pair, 6);
  drain_records(pair, popped);
  apb_write_at(pair_reg(pair, PAIR_CTRL), CTRL_RESET, cycle + 2);
  wait_fence_cycle(pair);
  compare_after_release(pair, "after a software pair reset");
  if (ROLLBACK_EN) rollbacks++;

  // Mismatch latched in cycle a + offset against a pair reset written in
  // access phase a. The pair is in RUN up to a+1, so only offsets up to 1
  // raise an event, and the reset decides the end either way.
  foreach (OFFSETS[i]) begin
    longint unsigned access;
    longint unsigned fence;
    longint          offset;
    wait_steady(pair, 6);
    drain_records(pair, popped);
    access = cycle + PLAN_AHEAD;
    offset = OFFSETS[i];
    fence  = (offset <= 1) ? longint'(access) + offset + 1 : longint'(access) + 2;
    schedule_fetch_mismatch(pair, longint'(access) + offset - 1);
    if (OFFSETS[i] <= 1) expected_channels.push_back(3'b001);
    apb_write_at(pair_reg(pair, PAIR_CTRL), CTRL_RESET, access);
    wait_fence_cycle(pair);
    next_cycle();
    if (lockstep_fence[pair] != fence) begin
      fail($sformatf("pair %0d: reset written in cycle %0d, mismatch offset %0d, fence in cycle %0d, expected %0d",
                     pair, access, OFFSETS[i], lockstep_fence[pair], fence));
    end
  end

  // Several channels in the latch cycle give one mask, and whatever the
  // shadow does in the next cycles is not compared
  foreach (OFFSETS[i]) begin
    longint unsigned when;
    bit [2:0]        channels;
    if (i >= 2) break;
    channels = (i == 0) ? 3'b101 : 3'b111;
    wait_steady(pair, 6);
    drain_records(pair, popped);
    when = cycle + 3;
    schedule_flip(pair, output_flip(when, channels, 3'b000));
    schedule_flip(pair, output_flip(when + 1, ~channels, 3'b111));
    schedule_flip(pair, output_flip(when + 2, 3'b111, 3'b111));
    expected_channels.push_back(channels);
    wait_fence_cycle(pair);
    if (cycle != when + 2) begin
      fail($sformatf("pair %0d: channels %b changed in cycle %0d, fence in cycle %0d", pair,
                     channels, when, cycle));
    end
    if (ROLLBACK_EN) rollbacks++;
  end

  wait_programs();
  for (int p = 0; p < NUM_PAIRS; p++) drain_records(p, popped);
  read_all_counters();

  // The reference's mismatches are exactly the planned ones
  if (lockstep_mismatches[pair].size() != expected_channels.size()) begin
    fail($sformatf("pair %0d: %0d mismatches latched, %0d planned", pair,
                   lockstep_mismatches[pair].size(), expected_channels.size()));
  end else begin
    foreach (expected_channels[i]) begin
      if (lockstep_mismatches[pair][i].channels != expected_channels[i]) begin
        fail($sformatf("pair %0d: mismatch %0d in cycle %0d on channels %b, planned %b", pair, i,
                       lockstep_mismatches[pair][i].latched, lockstep_mismatches[pair][i].channels,
                       expected_channels[i]));
      end
    end
  end
  if (ROLLBACK_EN) expect_recovery(pair, rollbacks, rollbacks);
  for (int p = 0; p < NUM_PAIRS; p++) begin
    if (p == pair) continue;
    if (lockstep_mismatches[p].size() != 0 || lockstep_fences[p] != 0) begin
      fail($sformatf("pair %0d: %0d mismatches and %0d fences while idle", p,
                     lockstep_mismatches[p].size(), lockstep_fences[p]));
    end
    check_no_events(p);
  end
  expect_reference_clean(60);
  set_idle_noise(1'b0);
endtask

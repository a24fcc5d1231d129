// ============================================================================
// test_scrub_golden.svh : golden file scan of the full build
// ============================================================================

// Targets that the hand-made programs never write: f0 to f31 and the CSR
// slots hold zero from the reset on. A write-back to f0 to f31 is dropped
// when any record writes the register file in the same cycle, so tests that
// count golden events flip CSR slots, which sit outside it.
localparam int unsigned SCRUB_QUIET_FIRST = int'(RESTORE_F_BASE);
localparam int unsigned SCRUB_QUIET_LAST  = int'(RESTORE_COUNT) - 1;
localparam int unsigned SCRUB_SLOT_FIRST  = int'(RESTORE_CSR_BASE);
localparam int unsigned SCRUB_RACED_FIRST = 5;
localparam int unsigned SCRUB_RACED_REGS  = 8;

// ============================================================================
// Restart figure
// ============================================================================

typedef struct {
  longint unsigned output_cycle;
  longint unsigned fence;
  longint unsigned shadow_release;
  int unsigned     figure;
} scrub_restart_t;

bit              scrub_watch_retire [NUM_PAIRS];
longint unsigned scrub_raced_commits[NUM_PAIRS][SCRUB_RACED_REGS][$];
longint unsigned scrub_diverge      [NUM_PAIRS];
mln_retire_t     scrub_main_retire  [NUM_PAIRS][2];

// First main retire output that the shadow does not repeat two cycles later
always @(posedge clk) begin
  for (int p = 0; p < NUM_PAIRS; p++) begin
    mln_retire_t main_retire;
    mln_retire_t shadow_retire;
    main_retire   = dcls_core[p][ROLE_MAIN].rst_n === 1'b1 ? core_dcls[p][ROLE_MAIN].retire : '0;
    shadow_retire = dcls_core[p][ROLE_SHADOW].rst_n === 1'b1 ? core_dcls[p][ROLE_SHADOW].retire :
        '0;
    if (scrub_watch_retire[p] && scrub_diverge[p] == 0 &&
        (shadow_retire.valid !== scrub_main_retire[p][1].valid ||
         (shadow_retire.valid === 1'b1 && shadow_retire !== scrub_main_retire[p][1]))) begin
      scrub_diverge[p] = cycle - 2;
    end
    scrub_main_retire[p][1] = scrub_main_retire[p][0];
    scrub_main_retire[p][0] = main_retire;
    if (dcls_trace[p].valid === 1'b1 && dcls_trace[p].rd_valid === 1'b1 &&
        dcls_trace[p].rd_file == REG_FILE_X && dcls_trace[p].rd_index >= SCRUB_RACED_FIRST &&
        dcls_trace[p].rd_index < SCRUB_RACED_FIRST + SCRUB_RACED_REGS) begin
      scrub_raced_commits[p][dcls_trace[p].rd_index-SCRUB_RACED_FIRST].push_back(cycle);
    end
  end
end

// Forces a retire mismatch the given number of records ahead of the shadow
// core and returns the restart figure. Nothing of the pair may be on the
// bus.
task automatic scrub_rollback(int unsigned pair, output scrub_restart_t restart,
                              input int unsigned lead = 8);
  longint unsigned start;
  scrub_diverge[pair]      = 0;
  scrub_watch_retire[pair] = 1'b1;
  shadow_fault[pair]       = fault_on_record(FAULT_RETIRE_VALUE,
                                             core_retired[pair][ROLE_SHADOW] + lead, 64'h1);
  start = cycle;
  while (scrub_diverge[pair] == 0 && cycle < start + 2000) @(posedge clk);
  restart.output_cycle = scrub_diverge[pair];
  while (dcls_core[pair][ROLE_MAIN].rst_n === 1'b1 && cycle < start + 2000) @(posedge clk);
  restart.fence = cycle;
  while (dcls_core[pair][ROLE_SHADOW].rst_n !== 1'b0 && cycle < start + 2000) @(posedge clk);
  while (dcls_core[pair][ROLE_SHADOW].rst_n !== 1'b1 && cycle < start + 4000) @(posedge clk);
  restart.shadow_release = cycle;
  scrub_watch_retire[pair] = 1'b0;
  restart.figure = 32'(restart.shadow_release - restart.output_cycle);
  if (restart.output_cycle == 0 || dcls_core[pair][ROLE_SHADOW].rst_n !== 1'b1) begin
    fail($sformatf("pair %0d: forced mismatch did not restart the pair", pair));
    restart.figure = '1;
  end
  foreach (corner_reads[i]) begin
    if (corner_reads[i].pair == pair && corner_reads[i].issued &&
        corner_reads[i].last >= restart.output_cycle && corner_reads[i].issue <= restart.fence) begin
      fail($sformatf("pair %0d: read of %h on the bus during the drain", pair,
                     corner_reads[i].addr));
    end
  end
endtask

// One golden word flipped and found by the scrubber, with its record
task automatic scrub_golden_finding(int unsigned pair, tb_scrub_ref model, int unsigned target,
                                    bit double_flip, output longint unsigned raised,
                                    input string what);
  int unsigned     first;
  longint unsigned planted;
  bit              seen;
  tb_record_t      records[$];
  mln_event_e      kind;

  first = rng.below(ECC_CODE_W);
  backdoor_golden_flip(pair, target, first);
  if (double_flip) begin
    backdoor_golden_flip(pair, target, (first + rng.range(1, ECC_CODE_W - 1)) % ECC_CODE_W);
  end
  planted = cycle;
  scrub_wait_event(pair, model.sweep_bound() + 64, raised, seen);
  if (!seen) begin
    fail($sformatf("pair %0d %s: no finding within %0d cycles", pair, what,
                   model.sweep_bound() + 64));
    return;
  end
  $display("top_scrub_golden: %s of target %0d found after %0d cycles (bound %0d)", what, target,
           raised - planted, model.sweep_bound());
  if (raised > model.deadline(planted)) fail($sformatf("%s found after the sweep bound", what));
  kind = double_flip ? EVT_GOLDEN_DOUBLE : EVT_GOLDEN_SINGLE;
  scrub_take_records(pair, 1, records, what);
  if (records.size() > 0) model.check_golden(pair, records[0], kind, target, what);
endtask

function automatic mln_tb_program scrub_golden_program(string name, int unsigned records,
                                                       output logic [ADDR_W-1:0] hot);
  mln_tb_program program_h;
  hot       = corner_line(0, rng.range(0, 127));
  program_h = corner_program(name);
  corner_words(program_h, hot, 0, 8);
  corner_loop(program_h, hot, records / 8);
  return program_h;
endfunction

// ============================================================================
// Single flip corrected by the scrubber
// ============================================================================

// The write-back is checked by the rollback after it: the restore must see
// a clean word, so no second EVT_GOLDEN_SINGLE, and the cores must get the
// logged state, which the core models compare word by word.
task automatic test_scrub_golden_single();
  mln_tb_program                program_h;
  tb_scrub_ref                  model;
  int unsigned                  pair;
  logic            [ADDR_W-1:0] hot;
  int unsigned                  targets [3];
  longint unsigned              raised;
  scrub_restart_t               restart;
  tb_record_t                   records [$];
  int unsigned                  expected[EVT_TYPES];

  model = new(ROLLBACK_EN);
  pair  = rng.below(NUM_PAIRS);
  foreach (targets[k]) targets[k] = SCRUB_SLOT_FIRST + 5 * k + rng.below(5);
  program_h = scrub_golden_program("scrub_golden_single", 12_000, hot);

  quiet_traffic();
  corner_background(pair, program_h, 1'b0);
  corner_start();
  scrub_set_interval(model, 1);
  corner_wait_retired(pair, 200);

  foreach (targets[k]) begin
    scrub_golden_finding(pair, model, targets[k], 1'b0, raised, "golden single flip");
    wait_cycles(rng.range(20, 400));
    scrub_rollback(pair, restart);
    $display("top_scrub_golden_single: rollback %0d restarted after %0d cycles (target %0d)", k,
             restart.figure, SCRUB_RESTART_MAX);
    if (restart.figure > SCRUB_RESTART_MAX) fail("restart after a rollback over 120 cycles");

    // A second EVT_GOLDEN_SINGLE here would come from the restore, so the
    // write-back did not land
    scrub_take_records(pair, 1, records, "rollback after a corrected flip");
    if (records.size() > 0 && records[0].kind != EVT_MISMATCH) begin
      fail($sformatf("record %s after the rollback, expected EVT_MISMATCH", records[0].kind.name()));
    end
    corner_wait_retired(pair, core_retired[pair][ROLE_MAIN] + 200);
  end

  wait_programs();

  expected = '{default: 0};
  expected[EVT_GOLDEN_SINGLE] = 3;
  expected[EVT_MISMATCH] = 3;
  corner_expect_counters(pair, expected);
  reg_expect(pair_reg(pair, PAIR_STATUS), 32'(PAIR_RUN), 32'h0001_0007);
  reg_expect(pair_reg(pair, RECOVERY), 32'h0303, 32'hFFFF);
  corner_check_others(pair, 1'b0);
endtask

// ============================================================================
// Double flip: golden state unusable
// ============================================================================

task automatic test_scrub_golden_double();
  mln_tb_program                program_h;
  tb_scrub_ref                  model;
  int unsigned                  pair;
  logic            [ADDR_W-1:0] hot;
  int unsigned                  target;
  longint unsigned              raised;
  logic            [      31:0] status;
  tb_record_t                   records [$];
  tb_record_t                   others  [$];
  string                        kinds;
  int unsigned                  lost;
  int unsigned                  repeats;
  int unsigned                  expected[EVT_TYPES];

  model   = new(ROLLBACK_EN);
  repeats = 0;
  pair   = rng.below(NUM_PAIRS);
  target = rng.range(SCRUB_QUIET_FIRST, SCRUB_QUIET_LAST);
  program_h = scrub_golden_program("scrub_golden_double", 12_000, hot);

  quiet_traffic();
  corner_background(pair, program_h, 1'b0);
  fatal_ok[pair] = 1'b1;
  corner_start();
  scrub_set_interval(model, 1);
  corner_wait_retired(pair, 200);

  // Found: unusable, fatal interrupt, the pair runs on
  scrub_golden_finding(pair, model, target, 1'b1, raised, "golden double flip");
  if (irq_fatal[pair] !== 1'b1) fail("irq_fatal low with the golden state unusable");
  reg_read(pair_reg(pair, PAIR_STATUS), status);
  if (status[2:0] != PAIR_RUN || !status[STATUS_GOLDEN_UNUSABLE] || !status[STATUS_IRQ_FATAL]) begin
    fail($sformatf("PAIR_STATUS %h after a golden double flip, expected RUN, unusable, irq_fatal",
                   status));
  end
  wait_cycles(rng.range(100, 1000));
  if (irq_fatal[pair] !== 1'b1) fail("irq_fatal dropped while the golden state is unusable");

  // The next mismatch ends in HELD without a restore
  shadow_fault[pair] = fault_on_record(FAULT_RETIRE_VALUE, core_retired[pair][ROLE_SHADOW] + 8,
                                       64'h1);
  corner_wait_until(cycle + 400);
  reg_read(pair_reg(pair, PAIR_STATUS), status);
  if (status[2:0] != PAIR_HELD || !status[STATUS_GOLDEN_UNUSABLE] || !status[STATUS_IRQ_FATAL]) begin
    fail($sformatf("PAIR_STATUS %h after the mismatch, expected HELD, unusable, irq_fatal", status));
  end
  if (dcls_core[pair][ROLE_MAIN].rst_n !== 1'b0 || irq_fatal[pair] !== 1'b1) begin
    fail("held pair with its core out of reset or irq_fatal low");
  end
  reg_expect(pair_reg(pair, RECOVERY), 32'h0, 32'hFFFF);

  // Every sweep reads the bad word again and may report it again
  wait_cycles(16);
  pop_records(pair, records, lost);
  kinds = "";
  foreach (records[i]) begin
    kinds = {kinds, " ", records[i].kind.name()};
    if (records[i].kind == EVT_GOLDEN_DOUBLE) begin
      model.check_golden(pair, records[i], EVT_GOLDEN_DOUBLE, target, "golden double flip again");
      repeats++;
    end else begin
      others.push_back(records[i]);
    end
  end
  $display("top_scrub_golden_double: records after the mismatch:%s", kinds);
  if (lost != 0 || others.size() != 2 || others[0].kind != EVT_MISMATCH || others[1].kind != EVT_HELD) begin
    fail($sformatf("records%s (%0d lost) after the mismatch, expected EVT_MISMATCH and EVT_HELD",
                   kinds, lost));
  end

  // A pair reset makes the golden state usable again and reruns the program
  corner_pair_reset(pair);
  corner_wait_run(pair);
  wait_cycles(2);
  reg_read(pair_reg(pair, PAIR_STATUS), status);
  if (status[2:0] != PAIR_RUN || status[STATUS_GOLDEN_UNUSABLE] || status[STATUS_IRQ_FATAL] ||
      irq_fatal[pair] !== 1'b0) begin
    fail($sformatf("PAIR_STATUS %h and irq_fatal %b after the pair reset", status, irq_fatal[pair]));
  end
  fatal_ok[pair] = 1'b0;

  wait_programs();

  expected = '{default: 0};
  expected[EVT_GOLDEN_DOUBLE] = 1 + repeats;
  expected[EVT_MISMATCH] = 1;
  expected[EVT_HELD] = 1;
  corner_expect_counters(pair, expected);
  if (pair_ref[pair].releases != 2) begin
    fail($sformatf("pair %0d released %0d times, expected 2", pair, pair_ref[pair].releases));
  end
  corner_check_others(pair, 1'b0);
endtask

// ============================================================================
// Restart with the golden scan running
// ============================================================================

// Rollbacks at every phase of the sweep at N = 1. The golden scan pauses in
// RESTORE, so none of them may take longer than 120 cycles.
task automatic test_scrub_restart();
  localparam int unsigned ROLLBACKS = 8;
  mln_tb_program                program_h;
  tb_scrub_ref                  model;
  int unsigned                  pair;
  logic            [ADDR_W-1:0] hot;
  scrub_restart_t               restart;
  int unsigned                  worst;
  int unsigned                  expected[EVT_TYPES];

  model = new(ROLLBACK_EN);
  pair  = rng.below(NUM_PAIRS);
  program_h = scrub_golden_program("scrub_restart", 20_000, hot);

  quiet_traffic();
  corner_background(pair, program_h, 1'b0);
  corner_start();
  scrub_set_interval(model, 1);
  corner_wait_retired(pair, 200);

  worst = 0;
  for (int k = 0; k < ROLLBACKS; k++) begin
    wait_cycles(model.sweep_time() + k * model.sweep_time() / ROLLBACKS);
    scrub_rollback(pair, restart);
    $display("top_scrub_restart: rollback %0d, output %0d, fence %0d, shadow release %0d: %0d cycles",
             k, restart.output_cycle, restart.fence, restart.shadow_release, restart.figure);
    if (restart.figure > worst) worst = restart.figure;
    corner_wait_retired(pair, core_retired[pair][ROLE_MAIN] + 100);
  end
  $display("top_scrub_restart: worst restart %0d cycles at N = 1 (target %0d)", worst,
           SCRUB_RESTART_MAX);
  if (worst > SCRUB_RESTART_MAX) fail($sformatf("restart of %0d cycles", worst));

  wait_programs();

  reg_expect(pair_reg(pair, RECOVERY), {16'h0, 8'(ROLLBACKS), 8'(ROLLBACKS)}, 32'hFFFF);
  expected = '{default: 0};
  expected[EVT_MISMATCH] = ROLLBACKS;
  corner_expect_counters(pair, expected);
  corner_check_others(pair, 1'b0);
endtask

// ============================================================================
// Commit and write-back on one golden word
// ============================================================================

// Register write of a chosen register, for programs that must leave some
// golden words alone
function automatic void scrub_write_reg(mln_tb_program program_h, logic [ADDR_W-1:0] pc,
                                        int unsigned rd, bit [63:0] value);
  mln_tb_commit_t rec;
  rec          = corner_blank(pc);
  rec.rd_file  = RD_X;
  rec.rd_index = rd;
  rec.rd_value = value;
  corner_append(program_h, rec);
endfunction

localparam int unsigned SCRUB_RACE_LOOKAHEAD = 32;
localparam int          SCRUB_RACE_DELTAS[6] = '{0, 1, 2, 3, 4, 5};

task automatic scrub_wait_until(longint unsigned when);
  while (cycle < when) @(posedge clk);
endtask

// The raced registers x5 to x12 are committed in turn at a steady pace,
// and the scrubber reads their words in consecutive cycles. Picks a register
// whose next commit on the verified stream comes delta cycles after its read,
// and a cycle to flip it in well after its commit before that one.
function automatic bit scrub_race_window(int unsigned pair, longint unsigned first_read,
                                         int delta, output longint unsigned flip_at,
                                         output int unsigned target);
  for (int r = 0; r < SCRUB_RACED_REGS; r++) begin
    int              count;
    longint unsigned last;
    longint unsigned pace;
    longint unsigned read;
    count = scrub_raced_commits[pair][r].size();
    if (count < 2) continue;
    last = scrub_raced_commits[pair][r][count-1];
    pace = last - scrub_raced_commits[pair][r][count-2];
    read = first_read + r;
    if (pace < 8) continue;
    for (longint unsigned next = last + pace; next <= read + pace; next += pace) begin
      if (longint'(next) - longint'(read) == delta && next - pace + 4 > cycle &&
          next - pace + 4 < read) begin
        flip_at = next - pace + 4;
        target  = SCRUB_RACED_FIRST + r;
        return 1'b1;
      end
    end
  end
  return 1'b0;
endfunction

// The hot loop writes x5 to x12 in turn. A quiet target read in the same
// golden scan gives the phase of the scan, and a raced word is flipped
// ahead of its read a sweep later, with its next commit a chosen number of
// cycles after the read. The rollback forced at the finding restores the
// golden state, which must hold the committed value. A word flipped too
// close to its commit is overwritten before the read and not found, so the
// smallest delta that is found puts the commit on the first cycle of the
// write-back window.
task automatic test_scrub_golden_race();
  localparam int unsigned TRIALS = 12;
  mln_tb_program                program_h;
  tb_scrub_ref                  model;
  int unsigned                  pair;
  logic            [ADDR_W-1:0] hot;
  int unsigned                  quiet;
  longint unsigned              raised  [2];
  longint unsigned              period;
  longint unsigned              predicted;
  longint unsigned              found_at;
  bit                           seen;
  int unsigned                  found;
  int unsigned                  rollbacks;
  int unsigned                  reported;
  int unsigned                  skipped;
  longint unsigned              flip_at;
  int unsigned                  target;
  int                           delta;
  bit                           tried   [int];
  bit                           hit     [int];
  bit                           threshold;
  bit                           aligned;
  int unsigned                  lost;
  tb_record_t                   records [$];
  scrub_restart_t               restart;
  int unsigned                  expected[EVT_TYPES];

  model = new(ROLLBACK_EN);
  pair  = rng.below(NUM_PAIRS);
  quiet = SCRUB_SLOT_FIRST + rng.below(CSR_SLOTS);
  hot   = corner_line(0, rng.range(0, 127));

  program_h = corner_program("scrub_golden_race");
  for (int i = 0; i < 30_000; i++) begin
    int unsigned rd;
    rd = SCRUB_RACED_FIRST + i % SCRUB_RACED_REGS;
    scrub_write_reg(program_h, hot + ADDR_W'(8 * (i % 8)), rd, corner_hash(64'(i) ^ 64'(rd)));
  end

  quiet_traffic();
  corner_background(pair, program_h, 1'b0);
  corner_start();
  scrub_set_interval(model, 1);
  reg_write(REG_RETRY_WINDOW, 32'd16);
  corner_wait_retired(pair, 200);

  found     = 0;
  rollbacks = 0;
  reported  = 0;
  skipped   = 0;
  for (int r = 0; r < SCRUB_RACED_REGS; r++) scrub_raced_commits[pair][r].delete();
  for (int trial = 0; trial < TRIALS; trial++) begin
    // Phase of the golden scan from two sweeps of the quiet target
    for (int k = 0; k < 2; k++) begin
      backdoor_golden_flip(pair, quiet, rng.below(ECC_CODE_W));
      scrub_wait_event(pair, model.sweep_bound() + 64, raised[k], seen);
      if (!seen) begin
        fail($sformatf("trial %0d: quiet target %0d not found", trial, quiet));
        return;
      end
      scrub_take_records(pair, 1, records, "quiet target");
      if (records.size() == 1) begin
        model.check_golden(pair, records[0], EVT_GOLDEN_SINGLE, quiet, "quiet target");
      end
    end
    period    = raised[1] - raised[0];
    predicted = raised[1] + period - (quiet - SCRUB_RACED_FIRST);
    if (period > model.sweep_time() + SCRUB_FIND_SLACK || predicted < cycle + 16) begin
      fail($sformatf("trial %0d: golden scan period %0d, next read of target %0d at %0d", trial,
                     period, SCRUB_RACED_FIRST, predicted));
      return;
    end

    // The commits drift against the sweep, so within a few sweeps one
    // raced register has its next commit delta cycles after its read
    delta   = SCRUB_RACE_DELTAS[trial % $size(SCRUB_RACE_DELTAS)];
    aligned = 1'b0;
    for (int sweep = 0; sweep < 6 && !aligned; sweep++) begin
      scrub_wait_until(predicted - 2 * SCRUB_RACE_LOOKAHEAD);
      aligned = scrub_race_window(pair, predicted - 2, delta, flip_at, target);
      if (!aligned) predicted += period;
    end
    if (!aligned) begin
      skipped++;
      continue;
    end
    scrub_enter_cycle(flip_at);
    backdoor_golden_flip(pair, target, rng.below(ECC_CODE_W));
    tried[delta] = 1'b1;
    scrub_wait_event(pair, 40, found_at, seen);
    if (!seen) continue;
    hit[delta] = 1'b1;

    // Stop the commits at once and restore what was committed. A dropped
    // write-back leaves the flip for the restore, which reports it again.
    found++;
    scrub_rollback(pair, restart, 1);
    rollbacks++;
    wait_cycles(16);
    pop_records(pair, records, lost);
    if (records.size() < 2 || records.size() > 3 || lost != 0) begin
      fail($sformatf("raced word: %0d records and %0d lost, expected 2 or 3", records.size(), lost));
    end else begin
      model.check_golden(pair, records[0], EVT_GOLDEN_SINGLE, target, "raced word");
      if (records[1].kind != EVT_MISMATCH) fail("second record is not the mismatch");
      if (records.size() == 3) begin
        model.check_golden(pair, records[2], EVT_GOLDEN_SINGLE, target, "raced word in the restore");
        reported++;
      end
    end
    $display("top_scrub_golden_race: trial %0d found target %0d with its next commit %0d cycles after the read",
             trial, target, delta);
    corner_wait_retired(pair, core_retired[pair][ROLE_MAIN] + 100);
  end
  threshold = 1'b0;
  foreach (SCRUB_RACE_DELTAS[k]) begin
    int delta_k;
    delta_k = SCRUB_RACE_DELTAS[k];
    $display("top_scrub_golden_race: next commit %0d cycles after the read: %s", delta_k,
             !tried.exists(delta_k) ? "not aligned" : hit.exists(delta_k) ? "found" : "overwritten");
    if (hit.exists(delta_k) && tried.exists(delta_k - 1) && !hit.exists(delta_k - 1)) begin
      threshold = 1'b1;
    end
  end
  $display("top_scrub_golden_race: %0d of %0d trials aligned and found the raced word, %0d reported again by the restore",
           found, TRIALS - skipped, reported);
  if (!threshold) fail("no found delta next to an overwritten one, so the race was not shown");

  wait_programs();

  expected = '{default: 0};
  expected[EVT_GOLDEN_SINGLE] = 2 * TRIALS + found + reported;
  expected[EVT_MISMATCH] = rollbacks;
  corner_expect_counters(pair, expected);
  corner_check_others(pair, 1'b0);
endtask

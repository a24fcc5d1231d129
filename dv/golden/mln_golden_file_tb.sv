// ============================================================================
// mln_golden_file_tb.sv : golden file commits, restore, scrub and errors
// ============================================================================

module mln_golden_file_tb;
  import mln_pkg::*;
  import mln_ecc_ref_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int unsigned WATCHDOG_CYCLES     = 400000;
  localparam int unsigned INIT_CYCLES         = 64;
  localparam int unsigned RESTORE_LATENCY_MAX = 4;
  localparam int unsigned STREAM_TIMEOUT      = 200;
  localparam int unsigned COUNT_TARGET        = 80;
  localparam int unsigned DELTA_CODE_W        = 8;

  // Delta code of section 6.6: check bit k of a data bit is bit k of its
  // column, check bits have unit columns
  localparam logic [7:0][3:0] DELTA_H = {
    4'b1000, 4'b0100, 4'b0010, 4'b0001, 4'b1110, 4'b1101, 4'b1011, 4'b0111
  };

  // ==========================================================================
  // Clock, reset, watchdog
  // ==========================================================================

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  int unsigned cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG_CYCLES);
  end

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic [XLEN-1:0]       boot_pc;
  logic                  init;
  logic                  init_done;
  logic                  restore_level;
  mln_restore_t          restore;
  mln_golden_error_t     restore_error;
  logic                  unusable;
  mln_retire_t           commit;
  mln_golden_scrub_req_t scrub_req;
  logic                  scrub_ack;
  mln_event_t            scrub_event;

  mln_golden_file_binds u_binds ();

  mln_golden_file u_dut (
    .clk_i                  (clk),
    .rst_ni                 (rst_n),
    .boot_golden_pc_i       (boot_pc),
    .ctrl_golden_init_i     (init),
    .golden_ctrl_init_done_o(init_done),
    .ctrl_golden_restore_i  (restore_level),
    .golden_core_restore_o  (restore),
    .golden_ctrl_error_o    (restore_error),
    .golden_ctrl_unusable_o (unusable),
    .cq_golden_commit_i     (commit),
    .scrub_golden_req_i     (scrub_req),
    .golden_scrub_ack_o     (scrub_ack),
    .golden_scrub_event_o   (scrub_event)
  );

  // ==========================================================================
  // Reference model
  // ==========================================================================

  // Values of the 81 words, and the check bits flipped in each stored word
  logic [XLEN-1:0]        ref_word      [GOLDEN_WORDS];
  logic [ECC_CHECK_W-1:0] ref_syndrome  [GOLDEN_WORDS];
  int unsigned            ref_flips     [GOLDEN_WORDS];
  logic [3:0]             ref_delta_syndrome;
  int unsigned            ref_delta_flips;
  int unsigned            ref_count_since_fold;
  logic [ECC_CHECK_W-1:0] ref_pending_syndrome;
  bit                     ref_base_reported;
  bit                     ref_delta_reported;

  int unsigned errors = 0;

  function automatic void fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  function automatic void ref_reset();
    for (int target = 0; target < int'(GOLDEN_WORDS); target++) begin
      ref_word[target]     = '0;
      ref_syndrome[target] = '0;
      ref_flips[target]    = 0;
    end
    ref_word[0]          = boot_pc;
    ref_delta_syndrome   = '0;
    ref_delta_flips      = 0;
    ref_count_since_fold = 0;
    ref_pending_syndrome = '0;
    ref_base_reported    = 1'b0;
    ref_delta_reported   = 1'b0;
  endfunction

  // A read of target 80 reports a correction made by a count or a fold once,
  // and marks the single errors it reported so that their later correction
  // is not reported again
  function automatic void ref_count_read();
    ref_pending_syndrome = '0;
    if (ref_flips[COUNT_TARGET] == 1) ref_base_reported = 1'b1;
    if (ref_delta_flips == 1) ref_delta_reported = 1'b1;
  endfunction

  function automatic void ref_count_clean();
    ref_clear_flips(COUNT_TARGET);
    ref_delta_syndrome   = '0;
    ref_delta_flips      = 0;
    ref_pending_syndrome = '0;
    ref_base_reported    = 1'b0;
    ref_delta_reported   = 1'b0;
  endfunction

  // A write-back rewrites the base and the delta of the count separately
  function automatic void ref_write_back(input int target);
    if (target != int'(COUNT_TARGET)) begin
      ref_clear_flips(target);
      return;
    end
    if (ref_flips[COUNT_TARGET] == 1) begin
      ref_clear_flips(COUNT_TARGET);
      ref_base_reported = 1'b0;
    end
    if (ref_delta_flips == 1) begin
      ref_delta_syndrome = '0;
      ref_delta_flips    = 0;
      ref_delta_reported = 1'b0;
    end
  endfunction

  function automatic void ref_clear_flips(input int target);
    ref_syndrome[target] = '0;
    ref_flips[target]    = 0;
  endfunction

  // Every count rewrites the delta and every fourth count folds it into the
  // base. A single error in the word rewritten is corrected and held for one
  // report, and a double error is rebuilt with check bits 0 and 1 inverted.
  function automatic void ref_commit(input mln_retire_t record);
    if (record.rd_valid && (record.rd_file == REG_FILE_F || record.rd_index != 0)) begin
      int target;
      target = (record.rd_file == REG_FILE_F ? 32 : 0) + int'(record.rd_index);
      ref_word[target] = record.rd_value;
      ref_clear_flips(target);
    end
    if (record.csr_valid) begin
      int target;
      target = 64 + int'(record.csr_slot);
      ref_word[target] = record.csr_value;
      ref_clear_flips(target);
    end
    if (record.last) begin
      ref_word[0] = record.next_pc;
      ref_clear_flips(0);
      ref_word[COUNT_TARGET]++;
      if (ref_delta_flips == 1) begin
        if (!ref_delta_reported) ref_pending_syndrome = ECC_CHECK_W'(ref_delta_syndrome);
        ref_delta_reported = 1'b0;
        ref_delta_syndrome = '0;
        ref_delta_flips    = 0;
      end else if (ref_delta_flips >= 2) begin
        ref_delta_syndrome = 4'b0011;
      end
      ref_count_since_fold++;
      if (ref_count_since_fold == 4) begin
        ref_count_since_fold = 0;
        if (ref_flips[COUNT_TARGET] == 1) begin
          if (!ref_base_reported) ref_pending_syndrome = ref_syndrome[COUNT_TARGET];
          ref_base_reported = 1'b0;
          ref_clear_flips(COUNT_TARGET);
        end else if (ref_flips[COUNT_TARGET] >= 2 || ref_delta_flips >= 2) begin
          ref_syndrome[COUNT_TARGET] = 8'h03;
          ref_flips[COUNT_TARGET]    = 2;
        end
      end
    end
  endfunction

  function automatic logic [ECC_CHECK_W-1:0] expected_syndrome(input int target);
    if (target == int'(COUNT_TARGET) && ref_syndrome[target] == '0) begin
      return ref_delta_syndrome != '0 ? ECC_CHECK_W'(ref_delta_syndrome) : ref_pending_syndrome;
    end
    return ref_syndrome[target];
  endfunction

  function automatic bit expected_double(input int target);
    if (target == int'(COUNT_TARGET)) return ref_flips[target] >= 2 || ref_delta_flips >= 2;
    return ref_flips[target] >= 2;
  endfunction

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================

  function automatic mln_retire_t random_record(input bit last);
    mln_retire_t record;
    record           = '0;
    record.valid     = 1'b1;
    record.last      = last;
    record.pc        = {$urandom(), $urandom()};
    record.next_pc   = last ? {$urandom(), $urandom()} : {$urandom(), $urandom()};
    record.rd_valid  = $urandom_range(0, 9) < 7;
    record.rd_file   = mln_reg_file_e'($urandom_range(0, 1));
    record.rd_index  = 5'($urandom_range(0, 31));
    record.rd_value  = {$urandom(), $urandom()};
    record.csr_valid = $urandom_range(0, 9) < 3;
    record.csr_slot  = CSR_SLOT_W'($urandom_range(0, 15));
    record.csr_value = {$urandom(), $urandom()};
    return record;
  endfunction

  // A record that writes exactly the given word
  function automatic mln_retire_t record_for(input int target);
    mln_retire_t record;
    record = '0;
    record.valid = 1'b1;
    record.pc    = {$urandom(), $urandom()};
    if (target == 0 || target == int'(COUNT_TARGET)) begin
      record.last    = 1'b1;
      record.next_pc = {$urandom(), $urandom()};
    end else if (target < 64) begin
      record.rd_valid = 1'b1;
      record.rd_file  = target >= 32 ? REG_FILE_F : REG_FILE_X;
      record.rd_index = 5'(target % 32);
      record.rd_value = {$urandom(), $urandom()};
    end else begin
      record.csr_valid = 1'b1;
      record.csr_slot  = CSR_SLOT_W'(target - 64);
      record.csr_value = {$urandom(), $urandom()};
    end
    return record;
  endfunction

  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  // Records on consecutive cycles, with a gap between them now and then
  task automatic commit_burst(input int unsigned records, input int unsigned gap_percent);
    int unsigned sent;
    sent = 0;
    while (sent < records) begin
      @(posedge clk);
      #1;
      if ($urandom_range(1, 100) > gap_percent) begin
        commit = random_record($urandom_range(0, 3) != 0);
        ref_commit(commit);
        sent++;
      end else begin
        commit = '0;
      end
    end
    @(posedge clk);
    #1;
    commit = '0;
  endtask

  task automatic pulse_init();
    @(posedge clk);
    #1;
    init = 1'b1;
    @(posedge clk);
    #1;
    init = 1'b0;
    ref_reset();
  endtask

  task automatic wait_init_done();
    int unsigned waited;
    waited = 0;
    while (!init_done) begin
      @(posedge clk);
      #1;
      waited++;
      if (waited > 2 * INIT_CYCLES) begin
        fail("initialisation does not end");
        return;
      end
    end
  endtask

  function automatic int random_target(input int kind);
    case (kind)
      0:       return $urandom_range(1, 63);
      1:       return $urandom_range(64, 79);
      2:       return 0;
      default: return int'(COUNT_TARGET);
    endcase
  endfunction

  // ==========================================================================
  // Bit flips
  // ==========================================================================

  // A flop word is forced to its flipped value at a falling edge and released
  // at once. It keeps that value until its next write, and a write at the
  // following rising edge is not lost. Register file rows use the backdoor of
  // the array model.
  logic [ECC_CODE_W-1:0]   flip_code;
  logic [DELTA_CODE_W-1:0] flip_delta_code;

  task automatic flip_stored(input int target, input int position);
    if (target < 0 || target >= int'(GOLDEN_WORDS) || position < 0 || position >= int'(ECC_CODE_W)) begin
      $fatal(1, "flip_stored(%0d, %0d) outside %0d words of %0d bits", target, position,
             GOLDEN_WORDS, ECC_CODE_W);
    end
    @(negedge clk);
    if (target == 0) begin
      flip_code           = u_dut.pc_code_q;
      flip_code[position] = ~flip_code[position];
      force u_dut.pc_code_q = flip_code;
      release u_dut.pc_code_q;
    end else if (target < int'(RESTORE_CSR_BASE)) begin
      u_dut.u_rf.backdoor_flip(target, position);
    end else if (target < int'(COUNT_TARGET)) begin
      flip_code           = u_dut.csr_code_q[target-int'(RESTORE_CSR_BASE)];
      flip_code[position] = ~flip_code[position];
      flip_csr(target - int'(RESTORE_CSR_BASE));
    end else begin
      flip_code           = u_dut.u_count.base_code_q;
      flip_code[position] = ~flip_code[position];
      force u_dut.u_count.base_code_q = flip_code;
      release u_dut.u_count.base_code_q;
    end
  endtask

  // Forces take a constant index
  task automatic flip_csr(input int slot);
    case (slot)
      0:  begin force u_dut.csr_code_q[0] = flip_code;  release u_dut.csr_code_q[0];  end
      1:  begin force u_dut.csr_code_q[1] = flip_code;  release u_dut.csr_code_q[1];  end
      2:  begin force u_dut.csr_code_q[2] = flip_code;  release u_dut.csr_code_q[2];  end
      3:  begin force u_dut.csr_code_q[3] = flip_code;  release u_dut.csr_code_q[3];  end
      4:  begin force u_dut.csr_code_q[4] = flip_code;  release u_dut.csr_code_q[4];  end
      5:  begin force u_dut.csr_code_q[5] = flip_code;  release u_dut.csr_code_q[5];  end
      6:  begin force u_dut.csr_code_q[6] = flip_code;  release u_dut.csr_code_q[6];  end
      7:  begin force u_dut.csr_code_q[7] = flip_code;  release u_dut.csr_code_q[7];  end
      8:  begin force u_dut.csr_code_q[8] = flip_code;  release u_dut.csr_code_q[8];  end
      9:  begin force u_dut.csr_code_q[9] = flip_code;  release u_dut.csr_code_q[9];  end
      10: begin force u_dut.csr_code_q[10] = flip_code; release u_dut.csr_code_q[10]; end
      11: begin force u_dut.csr_code_q[11] = flip_code; release u_dut.csr_code_q[11]; end
      12: begin force u_dut.csr_code_q[12] = flip_code; release u_dut.csr_code_q[12]; end
      13: begin force u_dut.csr_code_q[13] = flip_code; release u_dut.csr_code_q[13]; end
      14: begin force u_dut.csr_code_q[14] = flip_code; release u_dut.csr_code_q[14]; end
      default: begin force u_dut.csr_code_q[15] = flip_code; release u_dut.csr_code_q[15]; end
    endcase
  endtask

  task automatic flip_stored_delta(input int position);
    if (position < 0 || position >= int'(DELTA_CODE_W)) begin
      $fatal(1, "flip_stored_delta(%0d) outside %0d bits", position, DELTA_CODE_W);
    end
    @(negedge clk);
    flip_delta_code           = u_dut.u_count.delta_code_q;
    flip_delta_code[position] = ~flip_delta_code[position];
    force u_dut.u_count.delta_code_q = flip_delta_code;
    release u_dut.u_count.delta_code_q;
  endtask

  task automatic flip(input int target, input int position);
    flip_stored(target, position);
    ref_syndrome[target] ^= REF_H[position];
    ref_flips[target]++;
  endtask

  task automatic flip_delta(input int position);
    flip_stored_delta(position);
    ref_delta_syndrome ^= DELTA_H[position];
    ref_delta_flips++;
  endtask

  // ==========================================================================
  // Output monitor
  // ==========================================================================

  typedef struct {
    int unsigned  cycle;
    mln_restore_t word;
  } seen_word_t;

  typedef struct {
    int unsigned       cycle;
    mln_golden_error_t report;
  } seen_error_t;

  typedef struct {
    int unsigned cycle;
    mln_event_t  finding;
  } seen_event_t;

  seen_word_t  seen_words[$];
  seen_error_t seen_errors[$];
  seen_event_t seen_events[$];
  int unsigned seen_acks[$];

  always @(negedge clk) begin
    if (rst_n) begin
      if (restore.valid) seen_words.push_back('{cycle, restore});
      if (restore_error.valid) seen_errors.push_back('{cycle, restore_error});
      if (scrub_event.valid) seen_events.push_back('{cycle, scrub_event});
      if (scrub_ack) seen_acks.push_back(cycle);
      if (!restore_level && (restore.valid || restore_error.valid)) begin
        fail("restore output while the level is low");
      end
      if (scrub_ack && !scrub_req.valid) fail("acknowledge without a request");
    end
  end

  // ==========================================================================
  // Restore check
  // ==========================================================================

  // Raises the level, takes the stream and compares it with the model. With
  // cut_after above zero the level drops after that many words. With
  // immediate set the level rises in the current cycle, else in the next.
  task automatic restore_check(input int cut_after, input bit immediate = 1'b0);
    int unsigned rise;
    int unsigned waited;
    int          stop_target;
    int          expected_words;
    int          first_cycle;

    seen_words.delete();
    seen_errors.delete();

    stop_target = -1;
    for (int target = 0; target < int'(GOLDEN_WORDS); target++) begin
      if (stop_target < 0 && expected_double(target)) stop_target = target;
    end
    expected_words = stop_target < 0 ? int'(GOLDEN_WORDS) : stop_target;
    if (cut_after > 0 && cut_after < expected_words) expected_words = cut_after;

    if (!immediate) begin
      @(posedge clk);
      #1;
    end
    restore_level = 1'b1;
    rise          = cycle;
    waited        = 0;
    forever begin
      @(posedge clk);
      #1;
      waited++;
      if (cut_after > 0 && seen_words.size() >= cut_after) break;
      if (seen_words.size() != 0 && seen_words[$].word.last) break;
      if (seen_errors.size() != 0 && seen_errors[$].report.uncorrectable) break;
      if (stop_target == 0 && waited > RESTORE_LATENCY_MAX + 2) break;
      if (waited > STREAM_TIMEOUT) begin
        fail("restore stream did not end");
        break;
      end
    end
    // After the end of a stream the level stays up for a few cycles, in which
    // nothing more may be sent
    if (cut_after <= 0) idle($urandom_range(0, 4));
    restore_level = 1'b0;
    idle(3);

    if (seen_words.size() != expected_words) begin
      fail($sformatf("restore sent %0d words, expected %0d", seen_words.size(), expected_words));
    end

    first_cycle = seen_words.size() != 0 ? int'(seen_words[0].cycle) : -1;
    if (first_cycle >= 0 && first_cycle - int'(rise) > int'(RESTORE_LATENCY_MAX)) begin
      fail($sformatf("first restore word %0d cycles after the rise", first_cycle - int'(rise)));
    end

    foreach (seen_words[index]) begin
      mln_restore_t word;
      word = seen_words[index].word;
      if (int'(word.target) != index) fail($sformatf("word %0d has target %0d", index, word.target));
      if (seen_words[index].cycle != seen_words[0].cycle + index) begin
        fail($sformatf("word %0d not on consecutive cycles", index));
      end
      if (word.value !== ref_word[index]) begin
        fail($sformatf("target %0d restored %h, expected %h", index, word.value, ref_word[index]));
      end
      if (word.last !== (index == int'(COUNT_TARGET))) fail($sformatf("last flag %0b on target %0d", word.last, index));
    end

    // One report per word with a nonzero syndrome, in the word's cycle
    begin
      int report;
      report = 0;
      for (int target = 0; target < int'(GOLDEN_WORDS); target++) begin
        if (target >= expected_words + (stop_target == expected_words ? 1 : 0)) break;
        if (expected_syndrome(target) != '0) begin
          if (report >= seen_errors.size()) begin
            fail($sformatf("no error report for target %0d", target));
          end else begin
            seen_error_t seen;
            seen = seen_errors[report];
            if (int'(seen.report.target) != target
                || seen.report.syndrome !== expected_syndrome(target)
                || seen.report.uncorrectable !== expected_double(target)) begin
              fail($sformatf("error report target %0d syndrome %h double %0b, expected %0d %h %0b",
                             seen.report.target, seen.report.syndrome, seen.report.uncorrectable,
                             target, expected_syndrome(target), expected_double(target)));
            end
            if (first_cycle >= 0 && int'(seen.cycle) != first_cycle + target) begin
              fail($sformatf("error report for target %0d in cycle %0d", target, seen.cycle));
            end
            if (first_cycle < 0 && int'(seen.cycle) - int'(rise) > int'(RESTORE_LATENCY_MAX)) begin
              fail("error report of target 0 too late");
            end
          end
          report++;
        end
      end
      if (report != seen_errors.size()) begin
        fail($sformatf("%0d error reports, expected %0d", seen_errors.size(), report));
      end
    end
    if (expected_words == int'(GOLDEN_WORDS) || stop_target == int'(COUNT_TARGET)) ref_count_read();

    // Every word reported with a single error was written back
    for (int target = 0; target < expected_words; target++) begin
      if (expected_syndrome(target) != '0 && !expected_double(target)) ref_write_back(target);
    end
  endtask

  // ==========================================================================
  // Scrub helpers
  // ==========================================================================

  // Presents one request and returns its acknowledge cycle
  task automatic scrub(input int target, output int unsigned ack_cycle);
    int unsigned waited;
    @(posedge clk);
    #1;
    scrub_req.valid  = 1'b1;
    scrub_req.target = RESTORE_TARGET_W'(target);
    waited = 0;
    forever begin
      @(negedge clk);
      if (scrub_ack) break;
      waited++;
      if (waited > STREAM_TIMEOUT) begin
        fail("scrub request not acknowledged");
        break;
      end
    end
    ack_cycle = cycle;
    @(posedge clk);
    #1;
    scrub_req = '0;
  endtask

  // Checks the finding of one scrub read, two cycles after its acknowledge
  task automatic expect_finding(input int target, input int unsigned ack_cycle,
                                input logic [ECC_CHECK_W-1:0] syndrome, input bit double);
    int found;
    idle(3);
    found = -1;
    foreach (seen_events[index]) begin
      if (seen_events[index].cycle == ack_cycle + 2) found = index;
    end
    if (syndrome == '0) begin
      if (found >= 0) fail($sformatf("scrub of target %0d raised an event", target));
      return;
    end
    if (found < 0) begin
      fail($sformatf("no scrub event for target %0d", target));
      return;
    end
    begin
      mln_event_t finding;
      finding = seen_events[found].finding;
      if (finding.kind !== (double ? EVT_GOLDEN_DOUBLE : EVT_GOLDEN_SINGLE)
          || finding.syndrome !== syndrome || int'(finding.set) != target
          || finding.way !== '0 || finding.addr !== '0) begin
        fail($sformatf("scrub event kind %0d syndrome %h set %0d, expected %0d %h %0d", finding.kind,
                       finding.syndrome, finding.set, double ? EVT_GOLDEN_DOUBLE : EVT_GOLDEN_SINGLE,
                       syndrome, target));
      end
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic start_block(input bit check_init);
    int unsigned low_cycles;
    boot_pc       = {$urandom(), $urandom()} & ~64'h3;
    init          = 1'b0;
    restore_level = 1'b0;
    commit        = '0;
    scrub_req     = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    ref_reset();
    low_cycles = 0;
    while (!init_done) begin
      @(posedge clk);
      #1;
      low_cycles++;
      if (low_cycles > 2 * INIT_CYCLES) break;
    end
    if (check_init && low_cycles != INIT_CYCLES) begin
      fail($sformatf("initialisation after reset took %0d cycles", low_cycles));
    end
  endtask

  task automatic test_init();
    int unsigned ack_cycle;
    int unsigned low_cycles;

    if (unusable !== 1'b0) fail("unusable after reset");
    restore_check(0);

    // Dirty every word, mark the state unusable, then initialise again
    for (int round = 0; round < 4; round++) begin
      commit_burst(120, 20);
      idle(10);
      flip(70, 3);
      flip(70, 40);
      scrub(70, ack_cycle);
      expect_finding(70, ack_cycle, ref_syndrome[70], 1'b1);
      if (unusable !== 1'b1) fail("double error found by the scrubber left the state usable");

      boot_pc = {$urandom(), $urandom()};
      @(posedge clk);
      #1;
      init = 1'b1;
      if (init_done !== 1'b1) fail("init done low before the initialisation starts");
      @(posedge clk);
      #1;
      init = 1'b0;
      ref_reset();
      if (unusable !== 1'b0) fail("initialisation left the state unusable");

      // Nothing is taken while it runs
      scrub_req.valid  = 1'b1;
      scrub_req.target = 7'd5;
      low_cycles       = 0;
      while (!init_done) begin
        if (scrub_ack) fail("scrub acknowledged during initialisation");
        @(posedge clk);
        #1;
        low_cycles++;
        if (low_cycles > 2 * INIT_CYCLES) break;
      end
      scrub_req = '0;
      if (low_cycles != INIT_CYCLES) fail($sformatf("initialisation took %0d cycles", low_cycles));
      restore_check(0);
    end
  endtask

  task automatic test_burst();
    for (int round = 0; round < 40; round++) begin
      commit_burst($urandom_range(20, 300), round % 3 == 0 ? 0 : 30);
      // The level rises in the cycle after the last record, or a few cycles
      // later, with writes and maybe a fold in flight
      if (round % 2 == 0) idle($urandom_range(0, 3));
      restore_check(0, 1'b1);
    end

    // Level rise in the cycle after a scrub acknowledge, with a write-back in
    // flight to one of the first words of the stream
    for (int round = 0; round < 8; round++) begin
      int unsigned ack_cycle;
      int          target;
      commit_burst($urandom_range(1, 10), 0);
      idle(6);
      target = round % 4;
      flip(target, $urandom_range(0, ECC_CODE_W - 1));
      scrub(target, ack_cycle);
      ref_clear_flips(target);
      restore_check(0, 1'b1);
    end
    if (ref_word[COUNT_TARGET] < 200) fail("weak run: too few instructions");
  endtask

  // Moves a clean base word to a new value through the backdoor, with check
  // bits that stay valid for the new value
  task automatic write_base(input logic [XLEN-1:0] value);
    logic [XLEN-1:0] change;
    change = value ^ (ref_word[COUNT_TARGET] - XLEN'(ref_count_since_fold));
    for (int position = 0; position < int'(XLEN); position++) begin
      if (change[position]) begin
        flip_stored(int'(COUNT_TARGET), position);
        for (int check = 0; check < int'(ECC_CHECK_W); check++) begin
          if (REF_H[position][check]) flip_stored(int'(COUNT_TARGET), int'(ECC_DATA_W) + check);
        end
      end
    end
    ref_word[COUNT_TARGET] ^= change;
  endtask

  // Counts across the carries between the chunks of the sum
  task automatic test_count_carry();
    for (int round = 0; round < 16; round++) begin
      logic [XLEN-1:0] base;
      pulse_init();
      wait_init_done();
      case (round % 4)
        0: base = 64'h0000_0000_0000_FFF0;
        1: base = 64'h0000_0000_FFFF_FFF4;
        2: base = 64'h0000_FFFF_FFFF_FFF8;
        default: base = 64'hFFFF_FFFF_FFFF_FFF0;
      endcase
      base -= XLEN'($urandom_range(0, 8));
      write_base(base);
      for (int step = 0; step < 6; step++) begin
        commit_burst($urandom_range(1, 9), $urandom_range(0, 50));
        idle($urandom_range(0, 6));
        restore_check(0);
      end
    end
  endtask

  // Flips in the count words while records arrive on every cycle, so that
  // some land while a fold is under way
  task automatic test_count_flips();
    for (int round = 0; round < 24; round++) begin
      int unsigned ack_cycle;
      int unsigned delay;
      delay = $urandom_range(5, 40);
      fork
        commit_burst(60, 0);
        begin
          idle(delay);
          if (round % 2 == 0) flip(int'(COUNT_TARGET), $urandom_range(0, ECC_CODE_W - 1));
          else flip_delta($urandom_range(0, DELTA_CODE_W - 1));
        end
      join
      idle(8);
      restore_check(0);

      // The correction was reported once
      scrub(int'(COUNT_TARGET), ack_cycle);
      expect_finding(int'(COUNT_TARGET), ack_cycle, expected_syndrome(int'(COUNT_TARGET)), 1'b0);
      ref_count_clean();
      restore_check(0);
    end
  endtask

  // Two flips in the base while a fold is under way, placed one to eight
  // cycles after the count that starts it. The fold rewrites the base from
  // the value it read, so target 80 is either restored with the true count or
  // stops the stream as uncorrectable, never sent with another value.
  task automatic test_count_fold_double();
    for (int offset = 0; offset < 8; offset++) begin
      int          first;
      int          second;
      bit          sent;
      bit          stopped;
      int unsigned waited;

      pulse_init();
      wait_init_done();
      while (ref_count_since_fold != 3) begin
        commit_burst(1, 0);
        idle(2);
      end
      idle(8);
      first  = $urandom_range(0, ECC_DATA_W - 1);
      second = (first + $urandom_range(1, ECC_DATA_W - 1)) % int'(ECC_DATA_W);

      @(posedge clk);
      #1;
      commit = record_for(int'(COUNT_TARGET));
      ref_commit(commit);
      @(posedge clk);
      #1;
      commit = '0;
      repeat (offset) @(posedge clk);
      flip_stored(int'(COUNT_TARGET), first);
      flip_stored(int'(COUNT_TARGET), second);
      idle(10);

      seen_words.delete();
      seen_errors.delete();
      restore_level = 1'b1;
      sent    = 1'b0;
      stopped = 1'b0;
      waited  = 0;
      while (!sent && !stopped && waited < STREAM_TIMEOUT) begin
        @(posedge clk);
        #1;
        waited++;
        foreach (seen_words[index]) begin
          if (seen_words[index].word.last) sent = 1'b1;
        end
        foreach (seen_errors[index]) begin
          if (seen_errors[index].report.uncorrectable) stopped = 1'b1;
        end
      end
      idle(2);
      restore_level = 1'b0;
      idle(3);

      if (!sent && !stopped) fail($sformatf("offset %0d: restore stream did not end", offset));
      foreach (seen_words[index]) begin
        if (int'(seen_words[index].word.target) == int'(COUNT_TARGET)
            && seen_words[index].word.value !== ref_word[COUNT_TARGET]) begin
          fail($sformatf("offset %0d: count restored as %0d, the true count is %0d", offset,
                         seen_words[index].word.value, ref_word[COUNT_TARGET]));
        end
      end
      $display("count_fold_double: offset %0d, target 80 %s, %0d reports", offset,
               sent ? "sent" : "stopped as uncorrectable", seen_errors.size());
    end
  endtask

  task automatic test_flips();
    for (int kind = 0; kind < 5; kind++) begin
      for (int repeat_index = 0; repeat_index < 3; repeat_index++) begin
        int target;
        int first;
        int second;
        pulse_init();
        wait_init_done();
        commit_burst(60, 10);
        idle(10);

        first  = $urandom_range(0, kind == 4 ? DELTA_CODE_W - 1 : ECC_CODE_W - 1);
        second = (first + $urandom_range(1, kind == 4 ? DELTA_CODE_W - 1 : ECC_CODE_W - 1))
               % (kind == 4 ? DELTA_CODE_W : ECC_CODE_W);
        target = kind == 4 ? int'(COUNT_TARGET) : random_target(kind);

        // The restore reports the single error and writes the word back, so
        // the next restore finds it clean
        if (kind == 4) flip_delta(first);
        else flip(target, first);
        restore_check(0);
        restore_check(0);

        // Records across several folds leave a count error in place
        if (kind == 4) flip_delta(first);
        else flip(target, first);
        if (repeat_index == 2) begin
          commit_burst(40, 20);
          idle(10);
        end

        if (kind == 4) flip_delta(second);
        else flip(target, second);
        restore_check(0);
      end
    end
  endtask

  task automatic test_scrub_single();
    int unsigned ack_cycle;
    int          targets[$];

    commit_burst(100, 10);
    idle(10);

    // One word of each kind, checked one request at a time
    for (int kind = 0; kind < 5; kind++) begin
      int target;
      int position;
      logic [ECC_CHECK_W-1:0] syndrome;
      target = kind == 4 ? int'(COUNT_TARGET) : random_target(kind);
      if (kind == 4) begin
        position = $urandom_range(0, DELTA_CODE_W - 1);
        flip_delta(position);
      end else begin
        position = $urandom_range(0, ECC_CODE_W - 1);
        flip(target, position);
      end
      syndrome = expected_syndrome(target);
      scrub(target, ack_cycle);
      expect_finding(target, ack_cycle, syndrome, 1'b0);
      if (target == int'(COUNT_TARGET)) ref_count_clean();
      else ref_clear_flips(target);
      scrub(target, ack_cycle);
      expect_finding(target, ack_cycle, '0, 1'b0);
    end
    restore_check(0);

    // A walk of all words, one request a cycle
    for (int index = 0; index < 6; index++) begin
      int target;
      target = random_target(index % 4);
      if (ref_flips[target] == 0) begin
        flip(target, $urandom_range(0, ECC_CODE_W - 1));
        targets.push_back(target);
      end
    end
    seen_events.delete();
    seen_acks.delete();
    @(posedge clk);
    #1;
    for (int target = 0; target < int'(GOLDEN_WORDS); target++) begin
      scrub_req.valid  = 1'b1;
      scrub_req.target = RESTORE_TARGET_W'(target);
      @(negedge clk);
      if (!scrub_ack) fail("walk request not acknowledged at once");
      @(posedge clk);
      #1;
    end
    scrub_req = '0;
    idle(4);
    if (seen_acks.size() != GOLDEN_WORDS) fail($sformatf("%0d acknowledges in the walk", seen_acks.size()));
    begin
      int found;
      found = 0;
      for (int target = 0; target < int'(GOLDEN_WORDS); target++) begin
        if (expected_syndrome(target) != '0) begin
          if (found >= seen_events.size()) begin
            fail($sformatf("walk found no error in target %0d", target));
          end else begin
            if (int'(seen_events[found].finding.set) != target
                || seen_events[found].finding.syndrome !== expected_syndrome(target)
                || seen_events[found].finding.kind !== EVT_GOLDEN_SINGLE
                || seen_events[found].cycle != seen_acks[target] + 2) begin
              fail($sformatf("walk event %0d differs for target %0d", found, target));
            end
          end
          found++;
          if (target == int'(COUNT_TARGET)) ref_count_clean();
          else ref_clear_flips(target);
        end
      end
      if (found != seen_events.size()) fail($sformatf("walk raised %0d events, expected %0d", seen_events.size(), found));
    end
    restore_check(0);
  endtask

  // A commit to the scrubbed word around the scrub read keeps its value
  task automatic test_scrub_cancel();
    for (int kind = 0; kind < 4; kind++) begin
      for (int offset = -1; offset <= 2; offset++) begin
        int          target;
        int unsigned ack_cycle;
        mln_retire_t record;
        logic [ECC_CHECK_W-1:0] syndrome;

        commit_burst(30, 10);
        // The count record must not start a fold, which would read the base
        // and correct it
        while (kind == 3 && ref_count_since_fold == 3) commit_burst(1, 0);
        idle(8);
        target = random_target(kind);
        flip(target, $urandom_range(0, ECC_CODE_W - 1));
        syndrome = ref_syndrome[target];
        record   = record_for(target);

        // Request in cycle a, record presented in cycle a + offset
        seen_events.delete();
        @(posedge clk);
        #1;
        if (offset < 0) begin
          commit = record;
          @(posedge clk);
          #1;
          commit = '0;
        end
        scrub_req.valid  = 1'b1;
        scrub_req.target = RESTORE_TARGET_W'(target);
        ack_cycle        = cycle;
        for (int step = 0; step <= 2; step++) begin
          if (step == offset) commit = record;
          @(negedge clk);
          if (step == 0 && !scrub_ack) fail("scrub not acknowledged at once");
          @(posedge clk);
          #1;
          scrub_req = '0;
          commit    = '0;
        end
        if (offset < 0) ref_commit(record);
        expect_finding(target, ack_cycle, syndrome, 1'b0);
        if (target == int'(COUNT_TARGET)) ref_count_read();
        if (offset >= 0) ref_commit(record);

        // A count record presented before the acknowledge or with it counts in
        // the read or check cycle and cancels the write-back, so the base flip
        // stays. A later one counts in the write-back cycle or after it, and
        // only rewrites the delta.
        if (kind != 3 || offset >= 1) ref_clear_flips(target);
        restore_check(0);
        ref_clear_flips(target);
        pulse_init();
        wait_init_done();
      end
    end
  endtask

  // A commit to another register in the write-back cycle keeps the port. The
  // write-back waits for a cycle without a register write, unless a commit to
  // its own register comes first.
  task automatic test_scrub_port();
    for (int round = 0; round < 16; round++) begin
      int          target;
      int          other;
      int unsigned ack_cycle;
      int unsigned busy;
      bit          own;
      logic [ECC_CHECK_W-1:0] syndrome;

      commit_burst(20, 10);
      idle(8);
      target = random_target(0);
      busy   = $urandom_range(1, 6);
      own    = round % 4 == 3;
      flip(target, $urandom_range(0, ECC_CODE_W - 1));
      syndrome = ref_syndrome[target];

      seen_events.delete();
      @(posedge clk);
      #1;
      scrub_req.valid  = 1'b1;
      scrub_req.target = RESTORE_TARGET_W'(target);
      ack_cycle        = cycle;
      @(negedge clk);
      if (!scrub_ack) fail("scrub not acknowledged at once");
      @(posedge clk);
      #1;
      scrub_req = '0;

      // Register records from the write-back cycle on, the last one for the
      // scrubbed register in some rounds
      for (int step = 0; step < int'(busy); step++) begin
        mln_retire_t record;
        other  = 1 + (target + $urandom_range(0, 61)) % 63;
        record = record_for(own && step == int'(busy) - 1 ? target : other);
        commit = record;
        @(posedge clk);
        #1;
        ref_commit(record);
      end
      commit = '0;
      expect_finding(target, ack_cycle, syndrome, 1'b0);
      ref_clear_flips(target);

      // The word is clean for the next scrub, and holds its last commit
      scrub(target, ack_cycle);
      expect_finding(target, ack_cycle, '0, 1'b0);
      restore_check(0);
    end
  endtask

  // A write-back held behind a record for another register, with scrub
  // write-backs in the two cycles after the rise of the level. The stream
  // still starts within its latency.
  task automatic test_restore_held();
    for (int round = 0; round < 4; round++) begin
      int          targets[3];
      int          other;
      int unsigned ack_cycles[3];
      logic [ECC_CHECK_W-1:0] syndromes[3];

      commit_burst(20, 10);
      idle(8);
      targets[0] = random_target(0);
      targets[1] = 1 + targets[0] % 63;
      targets[2] = 1 + targets[1] % 63;
      other      = 1 + targets[2] % 63;
      foreach (targets[index]) begin
        flip(targets[index], $urandom_range(0, ECC_CODE_W - 1));
        syndromes[index] = ref_syndrome[targets[index]];
      end
      seen_events.delete();

      // Requests in cycles a to a+2, and a record for another register on
      // the commit port in a+1, so it writes in the first write-back cycle
      @(posedge clk);
      #1;
      for (int step = 0; step < 3; step++) begin
        scrub_req.valid  = 1'b1;
        scrub_req.target = RESTORE_TARGET_W'(targets[step]);
        commit           = step == 1 ? record_for(other) : '0;
        ack_cycles[step] = cycle;
        @(negedge clk);
        if (!scrub_ack) fail("scrub not acknowledged at once");
        @(posedge clk);
        #1;
        if (step == 1) ref_commit(commit);
      end
      scrub_req = '0;
      commit    = '0;

      // Every found error is written back before the first word is read
      foreach (targets[index]) ref_clear_flips(targets[index]);
      restore_check(0, 1'b1);
      foreach (targets[index]) begin
        bit found;
        found = 1'b0;
        foreach (seen_events[event_index]) begin
          if (seen_events[event_index].cycle == ack_cycles[index] + 2
              && int'(seen_events[event_index].finding.set) == targets[index]
              && seen_events[event_index].finding.syndrome === syndromes[index]) begin
            found = 1'b1;
          end
        end
        if (!found) fail($sformatf("no scrub event for target %0d", targets[index]));
      end
    end
  endtask

  task automatic test_scrub_double();
    for (int kind = 0; kind < 5; kind++) begin
      int          target;
      int          first;
      int unsigned ack_cycle;
      commit_burst(40, 10);
      idle(8);
      target = kind == 4 ? int'(COUNT_TARGET) : random_target(kind);
      first  = $urandom_range(0, 3);
      if (kind == 4) begin
        flip_delta(first);
        flip_delta(first + 4);
      end else begin
        flip(target, first);
        flip(target, 64 + first);
      end
      scrub(target, ack_cycle);
      expect_finding(target, ack_cycle, expected_syndrome(target), 1'b1);
      if (unusable !== 1'b1) fail("double error left the state usable");

      // The word keeps its error, so every scrub read reports it again
      scrub(target, ack_cycle);
      expect_finding(target, ack_cycle, expected_syndrome(target), 1'b1);
      if (unusable !== 1'b1) fail("unusable flag dropped");
      restore_check(0);
      pulse_init();
      if (unusable !== 1'b0) fail("initialisation left the state unusable");
      wait_init_done();
    end
  endtask

  task automatic test_cut();
    for (int round = 0; round < 10; round++) begin
      commit_burst($urandom_range(10, 100), 20);
      idle($urandom_range(0, 5));
      restore_check($urandom_range(1, 80));
      idle($urandom_range(0, 3));
      restore_check(0);
    end

    // Single errors in the last word sent before the cut and in the words in
    // flight behind it. Only the words sent are reported and written back.
    for (int round = 0; round < 16; round++) begin
      int cut;
      commit_burst($urandom_range(10, 100), 20);
      idle($urandom_range(0, 5));
      cut = $urandom_range(1, 78);
      for (int target = cut - 1; target <= cut + 1; target++) begin
        flip(target, $urandom_range(0, ECC_CODE_W - 1));
      end
      restore_check(cut);
      idle($urandom_range(0, 3));
      restore_check(0);
    end

    // Level low for a single cycle between two streams
    @(posedge clk);
    #1;
    restore_level = 1'b1;
    idle(20);
    restore_level = 1'b0;
    @(posedge clk);
    #1;
    restore_check(0);
  endtask

  task automatic reset_block();
    #2;
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    ref_reset();
  endtask

  // Reset in the middle of a restore and of an initialisation, with requests
  // waiting in the first cycle after it
  task automatic test_reset();
    for (int round = 0; round < 9; round++) begin
      int unsigned low_cycles;
      commit_burst(50, 10);
      idle(5);
      if (round % 2 == 0) begin
        @(posedge clk);
        #1;
        restore_level = 1'b1;
        idle($urandom_range(3, 60));
      end else begin
        pulse_init();
        idle($urandom_range(1, 60));
      end
      reset_block();

      restore_level    = round % 3 != 1;
      scrub_req.valid  = 1'b1;
      scrub_req.target = 7'($urandom_range(0, 80));
      init             = round >= 6;
      seen_words.delete();
      rst_n            = 1'b1;
      @(posedge clk);
      #1;
      init       = 1'b0;
      low_cycles = 1;
      while (!init_done) begin
        if (scrub_ack) fail("scrub acknowledged during initialisation");
        if (seen_words.size() != 0) fail("restore word during initialisation");
        @(posedge clk);
        #1;
        low_cycles++;
        if (low_cycles > 3 * INIT_CYCLES) break;
      end
      scrub_req = '0;
      if (low_cycles != INIT_CYCLES + (round >= 6 ? 1 : 0)) begin
        fail($sformatf("initialisation after reset took %0d cycles", low_cycles));
      end
      // A pending restore starts now and streams the reset values
      if (restore_level) begin
        restore_check(0, 1'b1);
      end else begin
        idle(2);
        restore_check(0);
      end
    end
  endtask

  // Mixed traffic from a random start state
  task automatic test_random();
    int unsigned ack_cycle;
    for (int round = 0; round < 40; round++) begin
      int choice;
      choice = $urandom_range(0, 9);
      if (choice < 6) begin
        commit_burst($urandom_range(1, 60), $urandom_range(0, 60));
      end else if (choice < 8) begin
        scrub($urandom_range(0, 80), ack_cycle);
        expect_finding(0, ack_cycle, '0, 1'b0);
      end else if (choice == 8) begin
        pulse_init();
        wait_init_done();
      end else begin
        restore_check($urandom_range(0, 1) == 1 ? $urandom_range(1, 80) : 0);
      end
      if (round % 8 == 7) restore_check(0);
    end
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    string test;
    if (!$value$plusargs("TEST=%s", test)) test = "burst";

    start_block(1'b1);

    case (test)
      "init":         test_init();
      "burst":        test_burst();
      "count_carry":  test_count_carry();
      "count_flips":  test_count_flips();
      "flips":        test_flips();
      "scrub_single": test_scrub_single();
      "scrub_cancel": test_scrub_cancel();
      "scrub_double": test_scrub_double();
      "scrub_port":   test_scrub_port();
      "restore_held": test_restore_held();
      "count_fold_double": test_count_fold_double();
      "cut":          test_cut();
      "reset":        test_reset();
      "random":       test_random();
      default:        fail($sformatf("unknown test %s", test));
    endcase

    idle(5);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS %s", test);
    $finish;
  end

endmodule

// ============================================================================
// mln_commit_queue_tb.sv : commit queue order, cut instructions and drain
// ============================================================================

module mln_commit_queue_tb;
  import mln_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int unsigned CYCLES = 30000;
  localparam int unsigned WATCHDOG_CYCLES = CYCLES + 200;

  // ==========================================================================
  // Clock, reset, watchdog
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG_CYCLES);
  end

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic        drop;
  logic        clear;
  mln_retire_t record;
  mln_retire_t commit;
  logic        empty;

  mln_commit_queue_binds u_binds ();

  mln_commit_queue u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .ctrl_cq_drop_i (drop),
    .ctrl_cq_clear_i(clear),
    .cmp_cq_record_i(record),
    .cq_commit_o    (commit),
    .cq_empty_o     (empty)
  );

  // ==========================================================================
  // Records
  // ==========================================================================

  function automatic mln_retire_t random_record(input bit last);
    mln_retire_t value;
    value           = '0;
    value.valid     = 1'b1;
    value.last      = last;
    value.pc        = {$urandom(), $urandom()};
    value.next_pc   = last ? {$urandom(), $urandom()} : '0;
    value.rd_valid  = $urandom_range(0, 1) == 1;
    value.rd_file   = mln_reg_file_e'($urandom_range(0, 1));
    value.rd_index  = 5'($urandom_range(0, 31));
    value.rd_value  = {$urandom(), $urandom()};
    value.csr_valid = !last;
    value.csr_slot  = 4'($urandom_range(0, 15));
    value.csr_value = {$urandom(), $urandom()};
    return value;
  endfunction

  mln_retire_t pending[$];
  mln_retire_t expected[$];

  int unsigned errors;
  int unsigned released;
  int unsigned cut_instructions;
  int unsigned cut_records;
  int unsigned four_record_runs;

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    int unsigned instruction_left;
    int unsigned instruction_size;
    int unsigned gap_percent;
    int unsigned drain_wait;
    bit          draining;
    bit          presented;

    errors           = 0;
    released         = 0;
    cut_instructions = 0;
    cut_records      = 0;
    four_record_runs = 0;
    instruction_left = 0;
    instruction_size = 0;
    gap_percent      = 30;
    draining         = 1'b0;
    drain_wait       = 0;

    drop             = 1'b0;
    clear            = 1'b0;
    record           = '0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      drop      = 1'b0;
      clear     = 1'b0;
      record    = '0;
      presented = 1'b0;

      // Outputs of this cycle, from the state left by earlier cycles
      #1;
      if (empty !== ((expected.size() == 0) && (pending.size() == 0))) begin
        errors++;
        $error("empty flag %0b with %0d committed and %0d pending records", empty, expected.size(),
               pending.size());
      end
      if (expected.size() != 0) begin
        mln_retire_t front;
        front = expected.pop_front();
        if (commit !== front) begin
          errors++;
          if (errors < 10) $error("committed record differs at %0t", $time);
        end
        released++;
      end else if (commit.valid !== 1'b0) begin
        errors++;
        $error("record released with nothing committed at %0t", $time);
      end

      // Phases with back-to-back records and phases with gaps
      if ((cycle % 2000) == 0) gap_percent = ($urandom_range(0, 1) == 1) ? 0 : 40;

      if (draining) begin
        // Fence: cut the instruction, then clear once the queue is empty
        if (drain_wait == 0) begin
          drop = 1'b1;
          if (pending.size() != 0) cut_instructions++;
          cut_records += pending.size();
          pending.delete();
          instruction_left = 0;
          drain_wait       = 1;
        end else if ((expected.size() == 0) && empty) begin
          clear    = 1'b1;
          draining = 1'b0;
        end
      end else if ($urandom_range(0, 299) == 0) begin
        draining   = 1'b1;
        drain_wait = 0;
      end else if ($urandom_range(1, 100) > gap_percent) begin
        if (instruction_left == 0) begin
          instruction_size = $urandom_range(1, 4);
          instruction_left = instruction_size;
          if ((instruction_size == 4) && (gap_percent == 0)) four_record_runs++;
        end
        record = random_record(instruction_left == 1);
        instruction_left--;
        presented = 1'b1;
      end

      // Commit in the model at the end of the cycle
      if (presented) begin
        pending.push_back(record);
        if (record.last) begin
          while (pending.size() != 0) expected.push_back(pending.pop_front());
        end
      end
    end

    if (cut_instructions < 10 || four_record_runs < 50 || released < 10000) begin
      errors++;
      $error("weak run: %0d cut instructions, %0d four-record runs, %0d records", cut_instructions,
             four_record_runs, released);
    end
    $display("released %0d records, cut %0d instructions (%0d records)", released,
             cut_instructions, cut_records);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule

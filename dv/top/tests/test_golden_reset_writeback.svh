// ============================================================================
// test_golden_reset_writeback.svh : pair resets while golden write-backs wait
// ============================================================================

// Commits keep the golden register file's write port busy, so a scrub
// write-back of a flipped x register word waits for the port. A software
// pair reset then starts the initialisation, and no write-back may land over
// the reset state: the restore that follows each reset must hold it exactly.
task automatic test_golden_reset_writeback();
  // verilog_format: off
  localparam int unsigned RESETS         = 30;
  localparam int unsigned X_REGISTERS    = 31;
  localparam int unsigned LOOP_REGISTERS = 4;
  // verilog_format: on
  mln_tb_program              program_h;
  int unsigned                pair;
  logic          [ADDR_W-1:0] code;
  int unsigned                delay;
  int unsigned                found;

  pair = rng.below(NUM_PAIRS);
  code = corner_line(11, rng.range(0, 100));
  // Every record writes one of x1 to x4, so the flipped words above them
  // stay bad until the scrubber finds them
  program_h = corner_program("golden_reset_writeback");
  for (int i = 0; i < 3200; i++) begin
    mln_tb_commit_t rec;
    rec          = corner_blank(code + ADDR_W'(8 * (i % 8)));
    rec.rd_file  = RD_X;
    rec.rd_index = 1 + i % LOOP_REGISTERS;
    rec.rd_value = corner_hash(64'(i));
    corner_append(program_h, rec);
  end

  quiet_traffic();
  clear_fault_plans();
  rbreview_start(pair, program_h, 1'b0);
  if (SCRUBBER_EN) reg_write(REG_SCRUB_INTERVAL, 32'd1);

  for (int k = 0; k < RESETS; k++) begin
    corner_wait_run(pair, 2000);
    wait_cycles(rng.range(100, 300));
    rbreview_flip(pair, rng.range(LOOP_REGISTERS + 1, X_REGISTERS), rng.below(ECC_CODE_W));
    delay = rng.range(0, 700);
    wait_cycles(delay);
    rbreview_pair_reset(pair);
    corner_wait_run(pair, 2000);
    wait_cycles(4);
    rbreview_check_reset_restore(pair, boot_addr[pair], $sformatf("reset %0d", k));
  end
  wait_programs();
  read_counter(pair, EVT_GOLDEN_SINGLE, found);
  $display("pair %0d: %0d of %0d flips reported before their pair reset", pair, found, RESETS);
  if (SCRUBBER_EN && found == 0) fail("the scrubber found no flip before its pair reset");
  rbreview_expect_status(pair, PAIR_RUN, 0, "at the end");
endtask

// ============================================================================
// mln_lockstep_cmp_tb.sv : comparator delay, mask and latch test
// ============================================================================

module mln_lockstep_cmp_tb;
  import mln_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned WATCHDOG_CYCLES = CYCLES + 100;
  localparam int unsigned HISTORY = 4;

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

  logic                run;
  logic                fence;
  logic                clear;
  mln_core_out_t       main_out;
  mln_core_out_t       shadow_out;
  logic                fetch_accept;
  logic                data_accept;
  logic                mismatch;
  logic          [2:0] mask;
  logic                block;
  logic                read_block;
  logic                fetch_verified;
  logic                data_verified;
  mln_retire_t         retire;

  mln_lockstep_cmp_binds u_binds ();

  mln_lockstep_cmp u_dut (
    .clk_i                  (clk),
    .rst_ni                 (rst_n),
    .ctrl_cmp_run_i         (run),
    .ctrl_cmp_fence_i       (fence),
    .ctrl_cmp_clear_i       (clear),
    .core_cmp_main_i        (main_out),
    .core_cmp_shadow_i      (shadow_out),
    .pair_cmp_fetch_accept_i(fetch_accept),
    .pair_cmp_data_accept_i (data_accept),
    .cmp_mismatch_o         (mismatch),
    .cmp_mask_o             (mask),
    .cmp_block_o            (block),
    .cmp_read_block_o       (read_block),
    .cmp_fetch_verified_o   (fetch_verified),
    .cmp_data_verified_o    (data_verified),
    .cmp_retire_o           (retire)
  );

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================

  function automatic logic [63:0] random64();
    return {$urandom(), $urandom()};
  endfunction

  function automatic mln_core_out_t random_outputs();
    mln_core_out_t value;
    value.fetch_req.valid  = 1'($urandom_range(0, 1));
    value.fetch_req.addr   = ADDR_W'(random64());
    value.data_req.valid   = $urandom_range(0, 3) == 0;
    value.data_req.load    = 1'($urandom_range(0, 1));
    value.data_req.size    = mln_size_e'($urandom_range(0, 3));
    value.data_req.addr    = ADDR_W'(random64());
    value.data_req.wdata   = random64();
    value.retire.valid     = 1'($urandom_range(0, 1));
    value.retire.last      = 1'($urandom_range(0, 1));
    value.retire.pc        = random64();
    value.retire.next_pc   = random64();
    value.retire.rd_valid  = 1'($urandom_range(0, 1));
    value.retire.rd_file   = mln_reg_file_e'($urandom_range(0, 1));
    value.retire.rd_index  = 5'($urandom());
    value.retire.rd_value  = random64();
    value.retire.csr_valid = 1'($urandom_range(0, 1));
    value.retire.csr_slot  = 4'($urandom());
    value.retire.csr_value = random64();
    return value;
  endfunction

  // Flip one bit of one channel; payload flips may land on an invalid channel
  function automatic mln_core_out_t inject(input mln_core_out_t value, input int unsigned channel,
                                           input bit on_valid);
    mln_core_out_t result;
    int unsigned   bit_index;
    result = value;
    unique case (channel)
      0: begin
        if (on_valid) begin
          result.fetch_req.valid = ~result.fetch_req.valid;
        end else begin
          bit_index = $urandom_range(0, ADDR_W - 1);
          result.fetch_req.addr[bit_index] = ~result.fetch_req.addr[bit_index];
        end
      end
      1: begin
        if (on_valid) begin
          result.data_req.valid = ~result.data_req.valid;
        end else begin
          bit_index = $urandom_range(0, $bits(mln_data_req_t) - 2);
          result.data_req[bit_index] = ~result.data_req[bit_index];
        end
      end
      default: begin
        if (on_valid) begin
          result.retire.valid = ~result.retire.valid;
        end else begin
          bit_index = $urandom_range(0, $bits(mln_retire_t) - 2);
          result.retire[bit_index] = ~result.retire[bit_index];
        end
      end
    endcase
    return result;
  endfunction

  function automatic logic [2:0] reference_mask(input mln_core_out_t main_value,
                                                input mln_core_out_t shadow_value);
    logic [2:0] result;
    result = '0;
    result[0] = (main_value.fetch_req.valid != shadow_value.fetch_req.valid)
        || (main_value.fetch_req.valid && (main_value.fetch_req.addr != shadow_value.fetch_req.addr));
    result[1] = (main_value.data_req.valid != shadow_value.data_req.valid)
        || (main_value.data_req.valid && (main_value.data_req != shadow_value.data_req));
    result[2] = (main_value.retire.valid != shadow_value.retire.valid)
        || (main_value.retire.valid && (main_value.retire != shadow_value.retire));
    return result;
  endfunction

  // ==========================================================================
  // History of driven cycles, index 0 is the current cycle
  // ==========================================================================

  mln_core_out_t main_history     [HISTORY];
  mln_core_out_t shadow_history   [HISTORY];
  logic          run_history      [HISTORY];
  logic          flush_history    [HISTORY];
  logic          fetch_history    [HISTORY];
  logic          data_history     [HISTORY];

  int unsigned   errors;
  int unsigned   mismatches       [      3];
  int unsigned   hidden_flips;
  int unsigned   verified_stores;
  int unsigned   verified_records;
  int unsigned   blocked_cycles;

  task automatic check(input logic expected, input logic actual, input string what);
    if (expected !== actual) begin
      errors++;
      if (errors < 10) $error("%s: expected %0b, got %0b at %0t", what, expected, actual, $time);
    end
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    bit                  latched_model;
    bit                  active;
    logic          [2:0] expected_mask;
    bit                  clean;
    int unsigned         recovery;
    int unsigned         linger;
    mln_core_out_t       next_shadow;
    mln_retire_t         expected_retire;
    bit                  hidden;

    errors           = 0;
    hidden_flips     = 0;
    verified_stores  = 0;
    verified_records = 0;
    blocked_cycles   = 0;
    mismatches       = '{default: 0};
    latched_model    = 1'b0;
    recovery         = 0;
    linger           = 0;

    for (int unsigned index = 0; index < HISTORY; index++) begin
      main_history[index]   = '0;
      shadow_history[index] = '0;
      run_history[index]    = 1'b0;
      flush_history[index]  = 1'b1;
      fetch_history[index]  = 1'b0;
      data_history[index]   = 1'b0;
    end

    run          = 1'b0;
    fence        = 1'b0;
    clear        = 1'b0;
    main_out     = '0;
    shadow_out   = '0;
    fetch_accept = 1'b0;
    data_accept  = 1'b0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Shift history
      for (int unsigned index = HISTORY - 1; index > 0; index--) begin
        main_history[index]   = main_history[index-1];
        shadow_history[index] = shadow_history[index-1];
        run_history[index]    = run_history[index-1];
        flush_history[index]  = flush_history[index-1];
        fetch_history[index]  = fetch_history[index-1];
        data_history[index]   = data_history[index-1];
      end

      // Pair control: after a mismatch stay in RUN a few cycles, then fence,
      // wait, clear and run again. The cycles in RUN exercise the latch.
      fence = 1'b0;
      clear = 1'b0;
      if (recovery != 0) begin
        recovery--;
        run = 1'b0;
        if (recovery == 7) fence = 1'b1;
        if (recovery == 2) clear = 1'b1;
      end else if (latched_model && (linger == 0)) begin
        recovery = 8;
        run      = 1'b0;
      end else if (latched_model) begin
        linger--;
        run = 1'b1;
      end else begin
        run = $urandom_range(0, 49) != 0;
        if (!run && ($urandom_range(0, 3) == 0)) fence = 1'b1;
      end

      // Main outputs and the shadow two cycles later, sometimes disturbed
      main_out     = random_outputs();
      fetch_accept = main_out.fetch_req.valid && ($urandom_range(0, 1) == 1);
      data_accept  = main_out.data_req.valid && ($urandom_range(0, 1) == 1);
      next_shadow  = main_history[2];
      hidden       = 1'b0;
      if ($urandom_range(0, 59) == 0) begin
        int unsigned channel;
        bit          on_valid;
        channel     = $urandom_range(0, 2);
        on_valid    = 1'($urandom_range(0, 1));
        next_shadow = inject(next_shadow, channel, on_valid);
      end
      shadow_out = next_shadow;

      main_history[0]   = main_out;
      shadow_history[0] = shadow_out;
      run_history[0]    = run;
      flush_history[0]  = fence || clear;
      fetch_history[0]  = fetch_accept;
      data_history[0]   = data_accept;

      #1;

      // Reference: main of t against shadow of t+2, visible in t+3
      active = run && run_history[3] && !flush_history[3] && !flush_history[2] && !flush_history[1];
      expected_mask = active ? reference_mask(main_history[3], shadow_history[1]) : 3'b000;
      clean = active && (expected_mask == '0) && !latched_model;

      if (active && (expected_mask == '0) && (main_history[3] != shadow_history[1])) begin
        hidden_flips++;
      end

      for (int unsigned channel = 0; channel < 3; channel++) begin
        if (expected_mask[channel] && !latched_model) mismatches[channel]++;
      end

      check(expected_mask != '0, mismatch, "mismatch");
      for (int unsigned channel = 0; channel < 3; channel++) begin
        check(expected_mask[channel], mask[channel], $sformatf("mask[%0d]", channel));
      end
      check((expected_mask != '0) || latched_model, block, "block");
      if (run) check((expected_mask != '0) || latched_model, read_block, "read block");
      check(clean && fetch_history[3], fetch_verified, "fetch verified");
      check(clean && data_history[3], data_verified, "data verified");
      check(clean && shadow_history[1].retire.valid, retire.valid, "retire valid");

      if (retire.valid) begin
        expected_retire       = main_history[3].retire;
        expected_retire.valid = 1'b1;
        if (retire !== expected_retire) begin
          errors++;
          $error("retire record differs from the main record at %0t", $time);
        end
        verified_records++;
      end
      if (data_verified) verified_stores++;
      if (block) blocked_cycles++;

      // Latch model for the next cycle
      if (clear) begin
        latched_model = 1'b0;
      end else if ((expected_mask != '0) && !latched_model) begin
        latched_model = 1'b1;
        linger        = $urandom_range(0, 3);
      end
    end

    // The run must have exercised every channel and the silent payload case
    for (int unsigned channel = 0; channel < 3; channel++) begin
      if (mismatches[channel] < 5) begin
        errors++;
        $error("only %0d mismatches on channel %0d", mismatches[channel], channel);
      end
    end
    if (hidden_flips < 5 || verified_stores < 100 || verified_records < 100 || blocked_cycles < 10) begin
      errors++;
      $error("weak run: %0d hidden flips, %0d stores, %0d records, %0d blocked cycles",
             hidden_flips, verified_stores, verified_records, blocked_cycles);
    end

    $display("mismatches fetch %0d data %0d retire %0d, hidden flips %0d, stores %0d, records %0d",
             mismatches[0], mismatches[1], mismatches[2], hidden_flips, verified_stores,
             verified_records);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule

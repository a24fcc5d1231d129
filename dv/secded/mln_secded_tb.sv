// ============================================================================
// mln_secded_tb.sv : random and sweep test of SECDED and parity
// ============================================================================

module mln_secded_tb;

  import mln_pkg::*;
  import mln_ecc_ref_pkg::*;

  localparam int unsigned DOUBLE_PAIRS = ECC_CODE_W * (ECC_CODE_W - 1) / 2;
  localparam int unsigned SWEEP_WORDS = 4;

  // ==========================================================================
  // Clock, watchdog and harness
  // ==========================================================================

  logic                          clk;
  logic        [ ECC_DATA_W-1:0] data;
  logic        [            1:0] flip_count;
  logic        [            6:0] flip_first;
  logic        [            6:0] flip_second;
  logic        [ ECC_CODE_W-1:0] raw_code;
  logic        [      TAG_W-1:0] tag;
  logic        [TAG_ENTRY_W-1:0] entry;
  logic        [ ECC_DATA_W-1:0] dec_data;
  logic                          single_error;
  logic                          double_error;
  logic                          raw_single_error;
  logic                          raw_double_error;
  logic                          parity;
  logic                          entry_error;

  int unsigned                   random_cycles;
  int unsigned                   watchdog_cycles;
  int unsigned                   cycle;
  int unsigned                   errors;
  int unsigned                   seen_clean;
  int unsigned                   seen_single;
  int unsigned                   seen_double;
  int unsigned                   raw_seen_single;
  int unsigned                   raw_seen_double;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    if (!$value$plusargs("cycles=%d", random_cycles)) random_cycles = 50000;
    watchdog_cycles = random_cycles + SWEEP_WORDS * (1 + ECC_CODE_W + DOUBLE_PAIRS) + 1000;
    repeat (watchdog_cycles) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", watchdog_cycles);
  end

  mln_secded_harness u_harness (
      .clk_i             (clk),
      .data_i            (data),
      .flip_count_i      (flip_count),
      .flip_first_i      (flip_first),
      .flip_second_i     (flip_second),
      .raw_code_i        (raw_code),
      .tag_i             (tag),
      .entry_i           (entry),
      .data_o            (dec_data),
      .single_error_o    (single_error),
      .double_error_o    (double_error),
      .raw_single_error_o(raw_single_error),
      .raw_double_error_o(raw_double_error),
      .parity_o          (parity),
      .entry_error_o     (entry_error)
  );

  // ==========================================================================
  // Scoreboard
  // ==========================================================================

  // Outcome checks beside the bound properties, so that a missing bind
  // still fails the test.
  always @(posedge clk) begin
    case (flip_count)
      2'd0: begin
        seen_clean++;
        if (dec_data !== data || single_error !== 1'b0 || double_error !== 1'b0) begin
          errors++;
          $error("clean word %h: data %h single %b double %b", data, dec_data, single_error,
                 double_error);
        end
      end
      2'd1: begin
        if (single_error === 1'b1) seen_single++;
        if (dec_data !== data || single_error !== 1'b1 || double_error !== 1'b0) begin
          errors++;
          $error("flip %0d of %h: data %h single %b double %b", flip_first, data, dec_data,
                 single_error, double_error);
        end
      end
      default: begin
        if (double_error === 1'b1) seen_double++;
        if (single_error !== 1'b0 || double_error !== 1'b1) begin
          errors++;
          $error("flips %0d %0d of %h: single %b double %b", flip_first, flip_second, data,
                 single_error, double_error);
        end
      end
    endcase

    if (raw_single_error === 1'b1) raw_seen_single++;
    if (raw_double_error === 1'b1) raw_seen_double++;
    if (raw_single_error !== (ref_error_position(raw_code) >= 0)) begin
      errors++;
      $error("word %h: single %b", raw_code, raw_single_error);
    end
    if (parity !== ref_tag_parity(tag) || entry_error !== ref_entry_error(entry)) begin
      errors++;
      $error("tag %h parity %b, entry %h error %b", tag, parity, entry, entry_error);
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  function automatic logic [ECC_DATA_W-1:0] random_data();
    return {$urandom(), $urandom()};
  endfunction

  function automatic logic [ECC_CODE_W-1:0] random_word();
    return {8'($urandom()), $urandom(), $urandom()};
  endfunction

  task automatic drive(input logic [ECC_DATA_W-1:0] value, input int count, input int first,
                       input int second);
    @(negedge clk);
    data        = value;
    flip_count  = 2'(count);
    flip_first  = 7'(first);
    flip_second = 7'(second);
    raw_code    = random_word();
    tag         = TAG_W'(random_word());
    entry       = TAG_ENTRY_W'(random_word());
  endtask

  // Received words near a codeword as often as random ones
  task automatic drive_random();
    logic [ECC_CODE_W-1:0] near;
    int                    count;
    int                    first;
    int                    second;

    count  = $urandom_range(2);
    first  = $urandom_range(ECC_CODE_W - 1);
    second = $urandom_range(ECC_CODE_W - 2);
    if (second >= first) second++;
    drive(random_data(), count, first, second);

    if ($urandom_range(1) == 0) begin
      near = ref_encode(random_data());
      repeat ($urandom_range(2)) near[$urandom_range(ECC_CODE_W-1)] ^= 1'b1;
      raw_code = near;
    end
  endtask

  task automatic sweep(input logic [ECC_DATA_W-1:0] value);
    drive(value, 0, 0, 0);
    for (int first = 0; first < ECC_CODE_W; first++) begin
      drive(value, 1, first, 0);
    end
    for (int first = 0; first < ECC_CODE_W; first++) begin
      for (int second = first + 1; second < ECC_CODE_W; second++) begin
        drive(value, 2, first, second);
      end
    end
  endtask

  logic        [ECC_DATA_W-1:0] sweep_data   [SWEEP_WORDS];
  int unsigned                  sweep_single;
  int unsigned                  sweep_double;

  initial begin
    cycle           = 0;
    errors          = 0;
    seen_clean      = 0;
    seen_single     = 0;
    seen_double     = 0;
    raw_seen_single = 0;
    raw_seen_double = 0;
    data            = '0;
    flip_count      = '0;
    flip_first      = '0;
    flip_second     = '0;
    raw_code        = '0;
    tag             = '0;
    entry           = '0;

    // Directed sweep of every single and double position
    sweep_data[0]   = 64'h0000_0000_0000_0000;
    sweep_data[1]   = 64'hFFFF_FFFF_FFFF_FFFF;
    sweep_data[2]   = 64'hA5A5_5A5A_0F0F_F0F0;
    sweep_data[3]   = random_data();
    foreach (sweep_data[k]) sweep(sweep_data[k]);
    @(negedge clk);
    sweep_single = seen_single;
    sweep_double = seen_double;
    if (sweep_single != SWEEP_WORDS * ECC_CODE_W || sweep_double != SWEEP_WORDS * DOUBLE_PAIRS) begin
      $error("sweep flagged %0d single and %0d double, expected %0d and %0d", sweep_single,
             sweep_double, SWEEP_WORDS * ECC_CODE_W, SWEEP_WORDS * DOUBLE_PAIRS);
      errors++;
    end

    // Random words and flips
    repeat (random_cycles) drive_random();
    @(negedge clk);

    $display("cycles %0d, clean %0d, single %0d, double %0d, any word: single %0d double %0d",
             cycle, seen_clean, seen_single, seen_double, raw_seen_single, raw_seen_double);
    if (raw_seen_single == 0 || raw_seen_double == 0) begin
      $error("random words never reached both error classes");
      errors++;
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule

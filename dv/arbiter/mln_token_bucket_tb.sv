// ============================================================================
// mln_token_bucket_tb.sv : token bucket against a spent-count model
// ============================================================================

module mln_token_bucket_tb;

  localparam int PERIOD = 10;
  localparam int MAX_CYCLES = 400000;

  logic        clk;
  logic        rst_n;
  logic        clear;
  logic [ 3:0] depth;
  logic [15:0] period;
  logic [ 1:0] take;
  logic [ 3:0] tokens;
  logic        below;
  logic        overdraw;
  int          cycle;
  int          errors;

  mln_token_bucket u_dut (
    .clk_i     (clk),
    .rst_ni    (rst_n),
    .clear_i   (clear),
    .depth_i   (depth),
    .period_i  (period),
    .take_i    (take),
    .tokens_o  (tokens),
    .below_o   (below),
    .overdraw_o(overdraw)
  );

  initial begin
    clk = 0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > MAX_CYCLES) $fatal(1, "watchdog");
  end

  // ==========================================================================
  // Model of section 7.2 and 11.1: spent count, refill every P cycles
  // ==========================================================================

  int m_spent;
  int m_timer;
  bit m_overdraw;
  bit m_frozen;  // no refill from an overdraw to the next clear
  int m_period_seen;  // period one cycle late

  function automatic int m_tokens(int d);
    return (d > m_spent) ? d - m_spent : 0;
  endfunction

  task automatic check(string what, bit ok);
    if (!ok) begin
      errors++;
      if (errors < 10) $error("cycle %0d: %s", cycle, what);
    end
  endtask

  // Compare, then advance the model by one edge
  task automatic step();
    int refill;
    int n;
    #6;
    check($sformatf("tokens %0d, expected %0d (depth %0d spent %0d)", tokens, m_tokens(depth),
                    depth, m_spent), tokens == 4'(m_tokens(depth)));
    check($sformatf("below %0b, expected %0b", below, m_spent != 0), below == (m_spent != 0));
    check($sformatf("overdraw %0b, expected %0b", overdraw, m_overdraw), overdraw == m_overdraw);
    if ($test$plusargs("trace"))
      $display("cycle %0d depth %0d take %b tokens %0d below %0b od %0b | model spent %0d timer %0d",
               cycle, depth, take, tokens, below, overdraw, m_spent, m_timer);
    n      = int'(take[0]) + int'(take[1]);
    refill = (m_spent != 0) && (m_timer + 1 >= m_period_seen) && !m_frozen;
    if (m_spent != 0 && !refill && !m_frozen) m_timer++;
    else m_timer = 0;
    m_overdraw = n > ((depth > m_spent - refill) ? depth - (m_spent - refill) : 0);
    m_spent    = m_overdraw ? ((m_spent - refill > depth) ? m_spent - refill : depth)
                            : m_spent - refill + n;
    m_frozen   = m_frozen || m_overdraw;
    if (clear) begin
      m_spent    = 0;
      m_timer    = 0;
      m_overdraw = 0;
      m_frozen   = 0;
    end
    m_period_seen = period;
    @(posedge clk);
    #2;
    take  = '0;
    clear = 1'b0;
  endtask

  // ==========================================================================
  // Depth lowered and raised while the bucket is partly empty
  // ==========================================================================

  initial begin
    errors = 0;
    cycle  = 0;
    rst_n  = 0;
    clear  = 0;
    take   = 0;
    depth  = 8;
    period = 16;
    m_spent = 0;
    m_timer = 0;
    m_overdraw = 0;
    m_frozen = 0;
    m_period_seen = 16;
    repeat (3) @(posedge clk);
    #2 rst_n = 1;

    // Three tokens spent: tokens 5
    take = 2'b11;
    step();
    take = 2'b01;
    step();
    step();
    $display("after three takes: tokens %0d below %0b", tokens, below);

    // Lower the depth to 2 and raise it back two cycles later
    depth = 2;
    step();
    step();
    $display("depth 2: tokens %0d (spent 3 exceeds the depth, expected 0)", tokens);
    depth = 8;
    $display("depth back to 8 (checked in the next step, expected 8 - 3 = 5)");
    step();

    // Lower again and wait for one refill: three spent less one refilled is
    // two, so depth 2 still has no token and the next take overdraws
    depth = 2;
    repeat (20) step();
    $display("depth 2 after a refill: tokens %0d, model spent %0d tokens %0d", tokens, m_spent,
             m_tokens(depth));
    take = 2'b01;
    step();
    $display("take with model tokens 0: overdraw %0b, model %0b", overdraw, m_overdraw);
    step();

    // No refill after the overdraw for three periods, then the clear fills
    repeat (48) step();
    $display("three periods after the overdraw: tokens %0d below %0b", tokens, below);
    if (tokens != 0 || !below) begin
      errors++;
      $error("bucket refilled after an overdraw");
    end
    clear = 1'b1;
    step();
    step();
    $display("after the clear: tokens %0d below %0b", tokens, below);

    // Random takes, clears and period changes; the depth changes only to a
    // value not below the tokens spent, where no clipping question arises
    if (!$test$plusargs("directed_only")) begin
      int directed_errors;
      int refills;
      directed_errors = errors;
      errors = 0;
      refills = 0;
      for (int n = 0; n < 200000; n++) begin
        if ($urandom_range(0, 5) == 0) take = 2'($urandom_range(1, 3));
        if ($urandom_range(0, 299) == 0 || (overdraw && $urandom_range(0, 3) == 0)) clear = 1'b1;
        if ($urandom_range(0, 199) == 0) period = 16'($urandom_range(1, 40));
        if ($urandom_range(0, 199) == 0) begin
          int d;
          d = $urandom_range(1, 15);
          if (d >= m_spent) depth = 4'(d);
        end
        if (m_spent != 0 && m_timer + 1 >= m_period_seen) refills++;
        step();
      end
      $display("random: %0d errors, %0d refills", errors, refills);
      errors += directed_errors;
    end

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule

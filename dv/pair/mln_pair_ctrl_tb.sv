// ============================================================================
// mln_pair_ctrl_tb.sv : pair state sequence and timing test
// ============================================================================

module mln_pair_ctrl_tb;
  import mln_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int unsigned RANDOM_CYCLES = 30000;
  localparam int unsigned WATCHDOG_CYCLES = RANDOM_CYCLES + 5000;

  // ==========================================================================
  // Clock, reset, watchdog
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  int unsigned cycle;

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG_CYCLES);
  end

  // ==========================================================================
  // Device under test
  // ==========================================================================

  mln_pair_ctrl_t         regs_ctrl;
  mln_pair_status_t       status;
  logic                   mismatch;
  logic             [2:0] mask;
  logic                   overdraw;
  logic                   token_take;
  logic                   icache_busy;
  logic                   sb_busy;
  logic                   cq_empty;
  logic                   run;
  logic                   fence;
  logic                   clear;
  mln_event_t             event_out;

  mln_pair_ctrl_binds u_binds ();

  mln_pair_ctrl u_dut (
    .clk_i                   (clk),
    .rst_ni                  (rst_n),
    .regs_ctrl_i             (regs_ctrl),
    .ctrl_regs_status_o      (status),
    .cmp_ctrl_mismatch_i     (mismatch),
    .cmp_ctrl_mask_i         (mask),
    .arb_ctrl_overdraw_i     (overdraw),
    .icache_ctrl_token_take_i(token_take),
    .icache_ctrl_busy_i      (icache_busy),
    .sb_ctrl_busy_i          (sb_busy),
    .cq_ctrl_empty_i         (cq_empty),
    .ctrl_run_o              (run),
    .ctrl_fence_o            (fence),
    .ctrl_clear_o            (clear),
    .ctrl_fcu_event_o        (event_out)
  );

  // ==========================================================================
  // Reference model
  // ==========================================================================

  // Outputs of the current cycle follow from the model state; the model then
  // steps on this cycle's inputs.
  mln_pair_state_e model_state;
  int unsigned     model_reset_cycles;
  bit              model_first_drain;
  bit              model_cleared;
  bit              model_fence_after;
  bit              model_software;
  bit              model_token_raised;
  bit              model_token_waiting;
  mln_event_t      model_event;

  int unsigned     errors;
  int unsigned     visits              [6];
  int unsigned     mismatch_events;
  int unsigned     fence_events;
  int unsigned     take_holds;
  int unsigned     software_overdraws;

  task automatic fail(input string message);
    errors++;
    if (errors < 20) $error("cycle %0d: %s", cycle, message);
  endtask

  task automatic model_reset();
    model_state         = PAIR_RESET;
    model_reset_cycles  = 0;
    model_first_drain   = 1'b0;
    model_cleared       = 1'b0;
    model_fence_after   = 1'b0;
    model_software      = 1'b0;
    model_token_raised  = 1'b0;
    model_token_waiting = 1'b0;
    model_event         = '0;
  endtask

  task automatic model_check();
    if (status.state !== model_state)
      fail($sformatf("state %s, expected %s", status.state.name(), model_state.name()));
    if (run !== (model_state == PAIR_RUN)) fail("run flag");
    if (fence !== model_first_drain)
      fail($sformatf("fence %0b, expected %0b", fence, model_first_drain));
    if (clear !== model_cleared) fail($sformatf("clear %0b, expected %0b", clear, model_cleared));
    if ((status.retry_count !== 2'd0) || (status.golden_unusable !== 1'b0))
      fail("rollback status bits set");
    if ((event_out.valid !== model_event.valid)
        || (model_event.valid && ((event_out.kind !== model_event.kind)
                                  || (event_out.syndrome !== model_event.syndrome)))) begin
      fail($sformatf("event %p, expected %p", event_out, model_event));
    end
  endtask

  // A software reset that starts or joins a drain ends it in RESET. Otherwise
  // an overdraw in RUN or DRAIN ends it in FENCED, without a pair clear. A
  // token take holds the drain, since its overdraw comes a cycle later. The
  // first overdraw of each fence raises EVT_TOKEN_FENCE in the next cycle, or
  // a cycle later still when EVT_MISMATCH is raised in that cycle.
  task automatic model_step();
    bit busy;
    bit drained;
    bit fence_now;
    bit token_now;
    mln_pair_state_e next;

    busy = token_take || icache_busy || sb_busy || !cq_empty;
    drained = !model_first_drain && !busy;
    fence_now = 1'b0;
    next = model_state;
    model_event = '0;
    model_cleared = 1'b0;

    // Events of this cycle, visible in the next
    token_now = overdraw && !model_token_raised
        && ((model_state == PAIR_RUN) || (model_state == PAIR_DRAIN));
    if (token_now) begin
      model_token_raised = 1'b1;
      fence_events++;
    end
    if ((model_state == PAIR_RUN) && mismatch) begin
      model_event.valid    = 1'b1;
      model_event.kind     = EVT_MISMATCH;
      model_event.syndrome = {5'b0, mask};
      mismatch_events++;
      model_token_waiting = token_now;
    end else if (token_now || model_token_waiting) begin
      model_event.valid   = 1'b1;
      model_event.kind    = EVT_TOKEN_FENCE;
      model_token_waiting = 1'b0;
    end

    // State
    if (model_state == PAIR_DRAIN) begin
      if (!model_first_drain && token_take && !icache_busy && !sb_busy && cq_empty) take_holds++;
      if (overdraw && (model_software || regs_ctrl.reset_req)) software_overdraws++;
      if (regs_ctrl.reset_req) model_software = 1'b1;
      if (overdraw) model_fence_after = 1'b1;
      if (model_software) model_fence_after = 1'b0;
      if (drained) begin
        next          = model_fence_after ? PAIR_FENCED : PAIR_RESET;
        model_cleared = !model_fence_after;
      end
    end else if (regs_ctrl.reset_req) begin
      next              = PAIR_DRAIN;
      fence_now         = 1'b1;
      model_fence_after = 1'b0;
      model_software    = 1'b1;
    end else if ((model_state == PAIR_RUN) && (overdraw || mismatch)) begin
      next              = PAIR_DRAIN;
      fence_now         = 1'b1;
      model_fence_after = overdraw;
      model_software    = 1'b0;
    end else if ((model_state == PAIR_RESET) && (model_reset_cycles >= PAIR_RESET_CYCLES - 1)
                 && !regs_ctrl.hold) begin
      next = PAIR_RUN;
    end

    if (next != PAIR_DRAIN) model_token_raised = 1'b0;
    if ((next == PAIR_RESET) && (model_state == PAIR_RESET)) model_reset_cycles++;
    else model_reset_cycles = 0;
    model_first_drain = fence_now;
    model_state       = next;
    visits[next]++;
  endtask

  // ==========================================================================
  // Driving
  // ==========================================================================

  task automatic idle_inputs();
    regs_ctrl   = '0;
    mismatch    = 1'b0;
    mask        = '0;
    overdraw    = 1'b0;
    token_take  = 1'b0;
    icache_busy = 1'b0;
    sb_busy     = 1'b0;
    cq_empty    = 1'b1;
  endtask

  // One cycle with the inputs already set: check, then step the model
  task automatic tick();
    #1;
    model_check();
    model_step();
    @(negedge clk);
  endtask

  task automatic wait_state(input mln_pair_state_e state, input int unsigned limit);
    int unsigned count;
    count = 0;
    idle_inputs();
    while (status.state != state) begin
      tick();
      count++;
      if (count > limit) begin
        fail($sformatf("state %s not reached in %0d cycles", state.name(), limit));
        return;
      end
    end
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    int unsigned start;
    int unsigned fenced_cycle;
    int unsigned run_cycle;

    errors             = 0;
    mismatch_events    = 0;
    fence_events       = 0;
    take_holds         = 0;
    software_overdraws = 0;
    visits             = '{default: 0};
    cycle              = 0;
    idle_inputs();
    model_reset();

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Block reset: 16 cycles in reset, then RUN
    start = cycle;
    wait_state(PAIR_RUN, 40);
    if (cycle - start != PAIR_RESET_CYCLES)
      fail($sformatf("block reset lasted %0d cycles", cycle - start));

    // Mismatch in cycle m: fence in m+1, clear in m+3, RUN again in m+19
    repeat (5) tick();
    start    = cycle;
    mismatch = 1'b1;
    mask     = 3'b101;
    tick();
    idle_inputs();
    if (!(fence && (status.state == PAIR_DRAIN)) || (cycle != start + 1))
      fail("fence not in the cycle after the mismatch");
    if (!(event_out.valid && (event_out.kind == EVT_MISMATCH) && (event_out.syndrome == 8'h05)))
      fail("mismatch event");
    tick();
    tick();
    if (!clear || (status.state != PAIR_RESET) || (cycle != start + 3))
      fail("clear not three cycles after the mismatch");
    wait_state(PAIR_RUN, 40);
    if (cycle != start + 19)
      fail($sformatf("cores released %0d cycles after the mismatch", cycle - start));

    // Drain waits for every busy source
    repeat (3) tick();
    start    = cycle;
    mismatch = 1'b1;
    mask     = 3'b010;
    tick();
    idle_inputs();
    for (int unsigned index = 0; index < 12; index++) begin
      cq_empty    = index >= 6;
      icache_busy = (index >= 4) && (index < 9);
      sb_busy     = index >= 7;
      tick();
    end
    idle_inputs();
    if (status.state != PAIR_DRAIN) fail("drain ended while a source was busy");
    tick();
    if (!clear || (status.state != PAIR_RESET) || (cycle != start + 14))
      fail("clear after the drain");

    // Overdraw: its event at once, drain, FENCED without a pair clear, held
    // until a software reset
    wait_state(PAIR_RUN, 40);
    repeat (2) tick();
    overdraw = 1'b1;
    tick();
    idle_inputs();
    if (!(event_out.valid && (event_out.kind == EVT_TOKEN_FENCE)))
      fail("token fence event not in the cycle after the overdraw");
    tick();
    fenced_cycle = cycle + 1;
    tick();
    if ((status.state != PAIR_FENCED) || (cycle != fenced_cycle))
      fail("FENCED not entered after the drain");
    if (clear) fail("pair clear on the way into FENCED");
    for (int unsigned index = 0; index < 50; index++) begin
      mismatch = index[0];
      overdraw = index[1];
      regs_ctrl.hold = index[2];
      tick();
    end
    idle_inputs();
    if (status.state != PAIR_FENCED) fail("FENCED left without a software reset");
    regs_ctrl.reset_req = 1'b1;
    start = cycle;
    tick();
    idle_inputs();
    wait_state(PAIR_RUN, 40);
    if (cycle != start + 19)
      fail($sformatf("software reset from FENCED took %0d cycles", cycle - start));

    // Software reset from RESET restarts the count
    regs_ctrl.reset_req = 1'b1;
    tick();
    idle_inputs();
    wait_state(PAIR_RESET, 10);
    repeat (7) tick();
    regs_ctrl.reset_req = 1'b1;
    start = cycle;
    tick();
    idle_inputs();
    wait_state(PAIR_RUN, 40);
    if (cycle != start + 19)
      fail($sformatf("software reset from RESET took %0d cycles", cycle - start));

    // HOLD keeps the cores in reset and releases them the cycle it drops
    regs_ctrl.reset_req = 1'b1;
    regs_ctrl.hold      = 1'b1;
    tick();
    regs_ctrl.reset_req = 1'b0;
    repeat (60) tick();
    if (status.state != PAIR_RESET) fail("HOLD did not keep the pair in reset");
    start = cycle;
    regs_ctrl.hold = 1'b0;
    tick();
    run_cycle = cycle;
    if ((status.state != PAIR_RUN) || (run_cycle != start + 1)) fail("release after HOLD");

    // A software reset wins over an overdraw in the same cycle
    repeat (3) tick();
    regs_ctrl.reset_req = 1'b1;
    overdraw            = 1'b1;
    tick();
    idle_inputs();
    repeat (2) tick();
    if (status.state != PAIR_RESET) fail("overdraw with a software reset did not end in reset");

    // A token take in the last drain cycle holds the drain, and its overdraw
    // ends it in FENCED
    wait_state(PAIR_RUN, 40);
    repeat (2) tick();
    start    = cycle;
    mismatch = 1'b1;
    mask     = 3'b001;
    tick();
    idle_inputs();
    tick();
    token_take = 1'b1;
    tick();
    token_take = 1'b0;
    if (status.state != PAIR_DRAIN) fail("drain ended with a token take in flight");
    overdraw = 1'b1;
    tick();
    overdraw = 1'b0;
    if (!(event_out.valid && (event_out.kind == EVT_TOKEN_FENCE)))
      fail("token fence event of the late overdraw");
    if ((status.state != PAIR_FENCED) || (cycle != start + 4) || clear)
      fail("late overdraw did not end the drain in FENCED without a clear");
    regs_ctrl.reset_req = 1'b1;
    tick();
    idle_inputs();
    wait_state(PAIR_RUN, 40);

    // A software reset joins a mismatch drain: a later overdraw raises its
    // event but the drain ends in RESET with a clear
    repeat (2) tick();
    mismatch = 1'b1;
    mask     = 3'b100;
    tick();
    idle_inputs();
    sb_busy             = 1'b1;
    regs_ctrl.reset_req = 1'b1;
    tick();
    regs_ctrl.reset_req = 1'b0;
    tick();
    overdraw = 1'b1;
    tick();
    overdraw = 1'b0;
    if (!(event_out.valid && (event_out.kind == EVT_TOKEN_FENCE)))
      fail("token fence event in a software reset drain");
    repeat (3) tick();
    sb_busy = 1'b0;
    tick();
    if ((status.state != PAIR_RESET) || !clear)
      fail("drain joined by a software reset did not end in RESET with a clear");

    // Software reset, mismatch and overdraw in one cycle: both events, one
    // cycle apart, and the pair ends in RESET
    wait_state(PAIR_RUN, 40);
    repeat (2) tick();
    start               = cycle;
    regs_ctrl.reset_req = 1'b1;
    mismatch            = 1'b1;
    mask                = 3'b010;
    overdraw            = 1'b1;
    tick();
    idle_inputs();
    if (!(event_out.valid && (event_out.kind == EVT_MISMATCH))) fail("mismatch event first");
    tick();
    if (!(event_out.valid && (event_out.kind == EVT_TOKEN_FENCE)))
      fail("token fence event held behind the mismatch event");
    tick();
    if ((status.state != PAIR_RESET) || !clear || (cycle != start + 3))
      fail("software reset with a mismatch and an overdraw did not end in RESET");

    // Mismatch and overdraw in one cycle: the overdraw wins
    wait_state(PAIR_RUN, 40);
    repeat (2) tick();
    mismatch = 1'b1;
    mask     = 3'b011;
    overdraw = 1'b1;
    tick();
    idle_inputs();
    tick();
    if (!(event_out.valid && (event_out.kind == EVT_TOKEN_FENCE)))
      fail("token fence event after a mismatch in the same cycle");
    tick();
    if ((status.state != PAIR_FENCED) || clear) fail("mismatch with an overdraw not FENCED");
    regs_ctrl.reset_req = 1'b1;
    tick();
    idle_inputs();

    // Random traffic against the model
    for (int unsigned index = 0; index < RANDOM_CYCLES; index++) begin
      regs_ctrl.reset_req = $urandom_range(0, 299) == 0;
      regs_ctrl.hold      = (index % 3000) < 200;
      mismatch            = $urandom_range(0, 99) == 0;
      mask                = mismatch ? 3'($urandom_range(1, 7)) : 3'b000;
      overdraw            = $urandom_range(0, (status.state == PAIR_DRAIN) ? 19 : 149) == 0;
      token_take          = $urandom_range(0, 19) == 0;
      icache_busy         = $urandom_range(0, 3) == 0;
      sb_busy             = $urandom_range(0, 3) == 0;
      cq_empty            = $urandom_range(0, 3) != 0;
      tick();
    end

    if (visits[PAIR_FENCED] < 100 || visits[PAIR_DRAIN] < 100 || mismatch_events < 50
        || fence_events < 10 || take_holds < 5 || software_overdraws < 2) begin
      fail($sformatf(
           "weak run: %0d FENCED, %0d DRAIN cycles, %0d mismatches, %0d token fences, %0d take holds, %0d overdraws after a software reset",
           visits[PAIR_FENCED],
           visits[PAIR_DRAIN],
           mismatch_events,
           fence_events,
           take_holds,
           software_overdraws
           ));
    end
    $display("%0d token fences, %0d drains held by a take, %0d overdraws after a software reset",
             fence_events, take_holds, software_overdraws);
    $display("cycles per state: RESET %0d RUN %0d DRAIN %0d FENCED %0d", visits[PAIR_RESET],
             visits[PAIR_RUN], visits[PAIR_DRAIN], visits[PAIR_FENCED]);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule

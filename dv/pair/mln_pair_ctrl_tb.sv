// ============================================================================
// mln_pair_ctrl_tb.sv : pair state sequence and timing test
// ============================================================================

module mln_pair_ctrl_tb
  import mln_pkg::*;
#(
  parameter bit ROLLBACK_EN = 1'b0,
  parameter bit SCRUBBER_EN = 1'b0
);

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int unsigned RANDOM_CYCLES   = 30000;
  localparam int unsigned WATCHDOG_CYCLES = RANDOM_CYCLES + 12000;
  localparam int unsigned INIT_CYCLES     = 70;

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

  logic              [15:0] retry_window;
  logic                     replay_fault;
  logic                     commit;
  logic                     sweep_done;
  logic                     golden_init_done;
  logic                     golden_restore_last;
  mln_golden_error_t        golden_error;
  logic                     golden_unusable;
  logic                     golden_init;
  logic                     golden_restore;

  mln_pair_ctrl_binds u_binds ();

  mln_pair_ctrl #(
    .ROLLBACK_EN(ROLLBACK_EN)
  ) u_dut (
    .clk_i                     (clk),
    .rst_ni                    (rst_n),
    .regs_ctrl_i               (regs_ctrl),
    .regs_ctrl_retry_window_i  (retry_window),
    .ctrl_regs_status_o        (status),
    .cmp_ctrl_mismatch_i       (mismatch),
    .cmp_ctrl_mask_i           (mask),
    .arb_ctrl_overdraw_i       (overdraw),
    .sb_ctrl_replay_fault_i    (replay_fault),
    .icache_ctrl_token_take_i  (token_take),
    .icache_ctrl_busy_i        (icache_busy),
    .sb_ctrl_busy_i            (sb_busy),
    .cq_ctrl_empty_i           (cq_empty),
    .cmp_ctrl_commit_i         (commit),
    .golden_ctrl_init_done_i   (golden_init_done),
    .golden_ctrl_restore_last_i(golden_restore_last),
    .golden_ctrl_error_i       (golden_error),
    .golden_ctrl_unusable_i    (golden_unusable),
    .ctrl_golden_init_o        (golden_init),
    .ctrl_golden_restore_o     (golden_restore),
    .scrub_ctrl_sweep_done_i   (sweep_done),
    .ctrl_run_o                (run),
    .ctrl_fence_o              (fence),
    .ctrl_clear_o              (clear),
    .ctrl_fcu_event_o          (event_out)
  );

  // ==========================================================================
  // Golden file stub
  // ==========================================================================

  // Initialisation runs for INIT_CYCLES after the block reset and after each
  // pair clear. The first restore word comes stub_delay_min to stub_delay_max
  // cycles after the level rises, and targets 0 to 80 follow on consecutive
  // cycles. A word can carry a single or double error, and a double error
  // stops the stream.
  int unsigned stub_init_left;
  bit          stub_active;
  bit          stub_stopped;
  int unsigned stub_wait;
  int unsigned stub_word;
  int unsigned stub_delay_min;
  int unsigned stub_delay_max;
  int unsigned stub_single_permille;
  int unsigned stub_double_permille;
  int          stub_single_word;
  int          stub_double_word;
  int unsigned golden_singles;
  int unsigned golden_doubles;

  task automatic stub_reset();
    stub_init_left   = INIT_CYCLES;
    stub_active      = 1'b0;
    stub_stopped     = 1'b0;
    stub_word        = 0;
    stub_wait        = 0;
    stub_single_word = -1;
    stub_double_word = -1;
  endtask

  // Outputs of this cycle from the stub state and the controller's outputs
  task automatic stub_drive();
    golden_init_done    = ROLLBACK_EN ? (stub_init_left == 0) : 1'bx;
    golden_restore_last = 1'b0;
    golden_error        = '0;
    if (!ROLLBACK_EN) begin
      golden_restore_last = 1'bx;
      return;
    end
    if (!golden_restore) begin
      stub_active  = 1'b0;
      stub_stopped = 1'b0;
      return;
    end
    if (!stub_active) begin
      stub_active = 1'b1;
      stub_word   = 0;
      stub_wait   = $urandom_range(stub_delay_min, stub_delay_max);
    end else if (stub_wait != 0) begin
      stub_wait--;
    end
    if ((stub_wait == 0) && !stub_stopped && (stub_word <= 80)) begin
      golden_restore_last = stub_word == 80;
      if ((int'(stub_word) == stub_double_word)
          || ($urandom_range(0, 999) < stub_double_permille)) begin
        golden_error.valid         = 1'b1;
        golden_error.uncorrectable = 1'b1;
        golden_restore_last        = 1'b0;
        stub_stopped               = 1'b1;
        golden_doubles++;
      end else if ((int'(stub_word) == stub_single_word)
                   || ($urandom_range(0, 999) < stub_single_permille)) begin
        golden_error.valid = 1'b1;
        golden_singles++;
      end
      golden_error.target   = RESTORE_TARGET_W'(stub_word);
      golden_error.syndrome = golden_error.valid ? 8'($urandom_range(1, 255)) : 8'h00;
      if (!golden_error.valid) golden_error.target = '0;
      stub_word++;
    end
  endtask

  // Initialisation count, stepped after the edge
  task automatic stub_step();
    if (stub_init_left != 0) stub_init_left--;
    if (golden_init) stub_init_left = INIT_CYCLES;
  endtask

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
  mln_event_t      model_event;
  mln_event_t      model_queue         [$];
  bit              model_to_held;
  bit              model_drain_mismatch;
  bit              model_rollback;
  int unsigned     model_retry;
  int unsigned     model_window;
  bit              model_started;
  bit              model_restored;

  int unsigned     errors;
  int unsigned     visits              [6];
  int unsigned     mismatch_events;
  int unsigned     fence_events;
  int unsigned     take_holds;
  int unsigned     software_overdraws;
  int unsigned     rollbacks;
  int unsigned     helds;
  int unsigned     window_clears;
  int unsigned     restore_resets;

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
    model_event         = '0;
    model_queue.delete();
    model_to_held        = 1'b0;
    model_drain_mismatch = 1'b0;
    model_rollback       = 1'b0;
    model_retry          = 0;
    model_window         = 0;
    model_started        = 1'b0;
    model_restored       = 1'b0;
  endtask

  task automatic model_check();
    if (status.state !== model_state)
      fail($sformatf("state %s, expected %s", status.state.name(), model_state.name()));
    if (run !== (model_state == PAIR_RUN)) fail("run flag");
    if (fence !== model_first_drain)
      fail($sformatf("fence %0b, expected %0b", fence, model_first_drain));
    if (clear !== model_cleared) fail($sformatf("clear %0b, expected %0b", clear, model_cleared));
    if (status.retry_count !== RETRY_COUNT_W'(model_retry))
      fail($sformatf("retry count %0d, expected %0d", status.retry_count, model_retry));
    if (status.golden_unusable !== (ROLLBACK_EN && golden_unusable)) fail("golden unusable status");
    if (status.rollback_started !== model_started)
      fail($sformatf("rollback_started %0b, expected %0b", status.rollback_started, model_started));
    if (status.restore_done !== model_restored)
      fail($sformatf("restore_done %0b, expected %0b", status.restore_done, model_restored));
    if (status.sweep_done !== sweep_done) fail("sweep_done does not follow the scrubber");
    if (golden_init !== (ROLLBACK_EN && model_cleared)) fail("golden initialisation pulse");
    if (golden_restore !== (ROLLBACK_EN && (model_state == PAIR_RESTORE))) fail("golden restore level");
    if ((event_out.valid !== model_event.valid)
        || (model_event.valid && ((event_out.kind !== model_event.kind)
                                  || (event_out.syndrome !== model_event.syndrome)
                                  || (event_out.set !== model_event.set)))) begin
      fail($sformatf("event %p, expected %p", event_out, model_event));
    end
  endtask

  task automatic model_push(input mln_event_e kind, input logic [7:0] syndrome,
                            input logic [SET_W-1:0] set);
    mln_event_t raised;
    raised          = '0;
    raised.valid    = 1'b1;
    raised.kind     = kind;
    raised.syndrome = syndrome;
    raised.set      = set;
    model_queue.push_back(raised);
  endtask

  // A software reset that starts or joins a drain ends it in RESET. Otherwise
  // an overdraw in RUN or DRAIN ends it in FENCED, without a pair clear. A
  // token take holds the drain, since its overdraw comes a cycle later. The
  // first overdraw of each fence raises EVT_TOKEN_FENCE. With rollback a
  // mismatch drain ends in RESTORE, or in HELD at the retry limit, with the
  // golden state unusable or after a replay slot fault. Source 3 events of
  // one cycle queue in the order mismatch, token fence, golden error, held,
  // and one leaves per cycle.
  task automatic model_step();
    bit busy;
    bit drained;
    bit fence_now;
    bit token_now;
    bit fault_now;
    mln_pair_state_e next;

    busy = token_take || icache_busy || sb_busy || !cq_empty;
    drained = !model_first_drain && !busy;
    fence_now = 1'b0;
    fault_now = ROLLBACK_EN && replay_fault;
    next = model_state;
    model_cleared = 1'b0;
    model_started = 1'b0;
    model_restored = 1'b0;

    // Events of this cycle, visible from the next
    token_now = overdraw && !model_token_raised
        && ((model_state == PAIR_RUN) || (model_state == PAIR_DRAIN));
    if (token_now) begin
      model_token_raised = 1'b1;
      fence_events++;
    end
    if ((model_state == PAIR_RUN) && mismatch) begin
      model_push(EVT_MISMATCH, {5'b0, mask}, '0);
      mismatch_events++;
    end
    if (token_now) model_push(EVT_TOKEN_FENCE, '0, '0);
    if (ROLLBACK_EN && (model_state == PAIR_RESTORE) && golden_error.valid) begin
      model_push(golden_error.uncorrectable ? EVT_GOLDEN_DOUBLE : EVT_GOLDEN_SINGLE,
                 golden_error.syndrome, SET_W'(golden_error.target));
    end

    // State
    case (model_state)
      PAIR_DRAIN: begin
        if (!model_first_drain && token_take && !icache_busy && !sb_busy && cq_empty) take_holds++;
        if (overdraw && (model_software || regs_ctrl.reset_req)) software_overdraws++;
        if (regs_ctrl.reset_req) model_software = 1'b1;
        if (overdraw) model_fence_after = 1'b1;
        if (model_software) model_fence_after = 1'b0;
        if (drained) begin
          if (model_fence_after) begin
            next = PAIR_FENCED;
          end else if (model_software || !ROLLBACK_EN) begin
            next          = PAIR_RESET;
            model_cleared = 1'b1;
          end else if (model_to_held || (model_retry == RETRY_LIMIT) || golden_unusable) begin
            next = PAIR_HELD;
          end else begin
            next           = PAIR_RESTORE;
            model_rollback = 1'b1;
          end
          model_started = ROLLBACK_EN && model_drain_mismatch && (next == PAIR_RESTORE);
        end
      end

      PAIR_RESET: begin
        if (regs_ctrl.reset_req) begin
          next = PAIR_DRAIN;
        end else if ((model_reset_cycles >= PAIR_RESET_CYCLES - 1) && !regs_ctrl.hold
                     && (!ROLLBACK_EN || golden_init_done)) begin
          next           = ROLLBACK_EN ? PAIR_RESTORE : PAIR_RUN;
          model_rollback = 1'b0;
        end
      end

      PAIR_RUN: begin
        if (regs_ctrl.reset_req || overdraw || mismatch || fault_now) begin
          next                 = PAIR_DRAIN;
          model_fence_after    = overdraw && !regs_ctrl.reset_req;
          model_software       = regs_ctrl.reset_req;
          model_to_held        = fault_now;
          model_drain_mismatch = mismatch;
          fence_now            = 1'b1;
        end
      end

      PAIR_RESTORE: begin
        if (regs_ctrl.reset_req) begin
          next = PAIR_DRAIN;
          restore_resets++;
        end else if (golden_error.valid && golden_error.uncorrectable) begin
          next = PAIR_HELD;
        end else if (golden_restore_last) begin
          next = PAIR_RUN;
          if (model_rollback) begin
            model_retry++;
            model_restored = 1'b1;
            rollbacks++;
          end
        end
      end

      default: begin
        if (regs_ctrl.reset_req) next = PAIR_DRAIN;
      end
    endcase

    // A software reset from any state other than RUN and DRAIN
    if ((next == PAIR_DRAIN) && (model_state != PAIR_RUN) && (model_state != PAIR_DRAIN)) begin
      fence_now            = 1'b1;
      model_fence_after    = 1'b0;
      model_software       = 1'b1;
      model_to_held        = 1'b0;
      model_drain_mismatch = 1'b0;
    end

    if (ROLLBACK_EN && (next == PAIR_HELD) && (model_state != PAIR_HELD)) begin
      model_push(EVT_HELD, '0, '0);
      helds++;
    end

    // Retry window: K compared final records since the last entry into RUN
    if (model_cleared) begin
      model_retry = 0;
    end else if (ROLLBACK_EN && (model_state == PAIR_RUN) && (retry_window != 0)
                 && (model_window >= retry_window)) begin
      if (model_retry != 0) window_clears++;
      model_retry = 0;
    end
    if ((next == PAIR_RUN) && (model_state != PAIR_RUN)) begin
      model_window = 0;
    end else if (commit && (model_window < 65535)) begin
      model_window++;
    end

    model_event = (model_queue.size() != 0) ? model_queue.pop_front() : '0;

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
    regs_ctrl    = '0;
    mismatch     = 1'b0;
    mask         = '0;
    overdraw     = 1'b0;
    token_take   = 1'b0;
    icache_busy  = 1'b0;
    sb_busy      = 1'b0;
    cq_empty     = 1'b1;
    replay_fault = 1'b0;
    commit       = 1'b0;
    sweep_done   = 1'b0;
  endtask

  // One cycle with the inputs already set: drive the stub, check, then step
  // the model
  task automatic tick();
    #1;
    stub_drive();
    #1;
    model_check();
    model_step();
    @(negedge clk);
    stub_step();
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

  // Sequences of the base build
  task automatic base_directed();
    int unsigned start;
    int unsigned fenced_cycle;
    int unsigned run_cycle;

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
  endtask

  // Restore of a mismatch in cycle m: fence in m+1, RESTORE from m+3, the
  // final word d+80 cycles later with the stub's first word delay d, and RUN
  // in the next cycle.
  task automatic rollback_once(input int unsigned delay, output int unsigned run_delay);
    int unsigned start;
    stub_delay_min = delay;
    stub_delay_max = delay;
    start          = cycle;
    mismatch       = 1'b1;
    mask           = 3'b100;
    tick();
    idle_inputs();
    if (!(fence && (status.state == PAIR_DRAIN))) fail("fence not in the cycle after the mismatch");
    wait_state(PAIR_RESTORE, 10);
    if (cycle != start + 3) fail($sformatf("RESTORE %0d cycles after the mismatch", cycle - start));
    if (!status.rollback_started) fail("rollback_started not in the first RESTORE cycle");
    wait_state(PAIR_RUN, 100);
    run_delay = cycle - start;
    if (!status.restore_done) fail("restore_done not in the first RUN cycle");
  endtask

  task automatic rollback_directed();
    int unsigned start;
    int unsigned run_delay;
    int unsigned retry_before;

    // Block reset: RESET until the golden file is initialised, then an
    // initial restore that counts no retry
    stub_delay_min = 1;
    stub_delay_max = 1;
    start = cycle;
    wait_state(PAIR_RESTORE, 200);
    if (cycle - start != INIT_CYCLES + 1)
      fail($sformatf("initial restore began %0d cycles after the reset", cycle - start));
    wait_state(PAIR_RUN, 100);
    if ((status.retry_count != 0) || status.restore_done) fail("initial restore counted as a retry");

    // Three rollbacks, each RUN again 85 cycles after the mismatch with a
    // first word one cycle after the level
    retry_window = 16'd0;
    for (int unsigned attempt = 1; attempt <= RETRY_LIMIT; attempt++) begin
      repeat (5) tick();
      rollback_once(1, run_delay);
      if (run_delay != 85) fail($sformatf("rollback took %0d cycles to RUN", run_delay));
      if (status.retry_count != attempt) fail($sformatf("retry count %0d after rollback %0d",
                                                        status.retry_count, attempt));
    end

    // A fourth mismatch ends in HELD, which only a software reset leaves
    repeat (5) tick();
    mismatch = 1'b1;
    mask     = 3'b001;
    tick();
    idle_inputs();
    wait_state(PAIR_HELD, 10);
    if (status.rollback_started) fail("rollback_started on the way into HELD");
    if (!(event_out.valid && (event_out.kind == EVT_HELD))) fail("EVT_HELD not raised");
    for (int unsigned index = 0; index < 60; index++) begin
      mismatch     = index[0];
      overdraw     = index[1];
      replay_fault = index[2];
      tick();
    end
    idle_inputs();
    if (status.state != PAIR_HELD) fail("HELD left without a software reset");
    regs_ctrl.reset_req = 1'b1;
    tick();
    idle_inputs();
    wait_state(PAIR_RESET, 10);
    if (!clear || !golden_init) fail("software reset from HELD without a pair clear");
    wait_state(PAIR_RUN, 200);
    if (status.retry_count != 0) fail("retry count kept over a pair reset");

    // The slowest golden file: first word four cycles after the level
    repeat (5) tick();
    rollback_once(4, run_delay);
    if (run_delay != 88) fail($sformatf("slow rollback took %0d cycles to RUN", run_delay));

    // Retry window of 4: the count clears two cycles after the fourth commit
    retry_window = 16'd4;
    for (int unsigned index = 0; index < 4; index++) begin
      if (index != 0) tick();
      commit = 1'b1;
      tick();
      commit = 1'b0;
    end
    if (status.retry_count != 1) fail("retry count cleared before the window ended");
    tick();
    if (status.retry_count != 0) fail("retry count not cleared by the window");

    // With K = 0 the window is off
    retry_window = 16'd0;
    rollback_once(1, run_delay);
    retry_before = status.retry_count;
    for (int unsigned index = 0; index < 200; index++) begin
      commit = 1'b1;
      tick();
    end
    idle_inputs();
    if (status.retry_count != retry_before) fail("retry count cleared with K = 0");

    // Single-bit golden errors are reported and the restore goes on
    stub_single_word = 5;
    rollback_once(1, run_delay);
    stub_single_word = -1;

    // A double-bit golden error ends in HELD: EVT_GOLDEN_DOUBLE, then EVT_HELD
    retry_window     = 16'd1;
    stub_double_word = 40;
    repeat (5) tick();
    mismatch = 1'b1;
    tick();
    idle_inputs();
    wait_state(PAIR_HELD, 100);
    stub_double_word = -1;
    if (!(event_out.valid && (event_out.kind == EVT_GOLDEN_DOUBLE) && (event_out.set == 7'd40)))
      fail("EVT_GOLDEN_DOUBLE not in the first HELD cycle");
    tick();
    if (!(event_out.valid && (event_out.kind == EVT_HELD))) fail("EVT_HELD not after the golden error");
    regs_ctrl.reset_req = 1'b1;
    tick();
    idle_inputs();
    wait_state(PAIR_RUN, 200);

    // Golden state unusable: the next mismatch ends in HELD
    golden_unusable = 1'b1;
    repeat (5) tick();
    mismatch = 1'b1;
    tick();
    idle_inputs();
    wait_state(PAIR_HELD, 10);
    golden_unusable = 1'b0;
    regs_ctrl.reset_req = 1'b1;
    tick();
    idle_inputs();
    wait_state(PAIR_RESTORE, 200);

    // Software reset in the initial restore, and later in a rollback restore
    repeat (20) tick();
    regs_ctrl.reset_req = 1'b1;
    tick();
    idle_inputs();
    if (status.state != PAIR_DRAIN) fail("software reset in RESTORE did not fence");
    wait_state(PAIR_RUN, 200);
    repeat (5) tick();
    mismatch = 1'b1;
    tick();
    idle_inputs();
    wait_state(PAIR_RESTORE, 10);
    repeat (30) tick();
    regs_ctrl.reset_req = 1'b1;
    tick();
    idle_inputs();
    wait_state(PAIR_RUN, 200);
    if (status.retry_count != 0) fail("retry count kept over a reset in RESTORE");

    // A commit at the replay slot's PC ends in HELD, not as a rollback
    repeat (5) tick();
    replay_fault = 1'b1;
    tick();
    idle_inputs();
    wait_state(PAIR_HELD, 10);
    if (status.rollback_started) fail("replay slot fault counted as a rollback");
    regs_ctrl.reset_req = 1'b1;
    tick();
    idle_inputs();
    wait_state(PAIR_RUN, 200);
  endtask

  task automatic random_run();
    stub_delay_min       = 1;
    stub_delay_max       = 4;
    stub_single_permille = ROLLBACK_EN ? 5 : 0;
    stub_double_permille = ROLLBACK_EN ? 1 : 0;
    for (int unsigned index = 0; index < RANDOM_CYCLES; index++) begin
      if (ROLLBACK_EN) begin
        regs_ctrl.reset_req = $urandom_range(0, (status.state inside {PAIR_HELD, PAIR_FENCED}) ? 39 : 999) == 0;
        overdraw = $urandom_range(0, (status.state == PAIR_DRAIN) ? 39 : 599) == 0;
      end else begin
        regs_ctrl.reset_req = $urandom_range(0, 299) == 0;
        overdraw = $urandom_range(0, (status.state == PAIR_DRAIN) ? 19 : 149) == 0;
      end
      regs_ctrl.hold      = (index % 3000) < 200;
      mismatch            = $urandom_range(0, 99) == 0;
      mask                = mismatch ? 3'($urandom_range(1, 7)) : 3'b000;
      token_take          = $urandom_range(0, 19) == 0;
      icache_busy         = $urandom_range(0, 3) == 0;
      sb_busy             = $urandom_range(0, 3) == 0;
      cq_empty            = $urandom_range(0, 3) != 0;
      replay_fault        = $urandom_range(0, 999) == 0;
      commit              = (status.state == PAIR_RUN) && ($urandom_range(0, 3) == 0);
      sweep_done          = $urandom_range(0, 49) == 0;
      retry_window        = 16'((index / 5000) % 3 * 12);
      golden_unusable     = ROLLBACK_EN && ((index % 7000) > 6500);
      tick();
    end
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    errors             = 0;
    mismatch_events    = 0;
    fence_events       = 0;
    take_holds         = 0;
    software_overdraws = 0;
    rollbacks          = 0;
    helds              = 0;
    window_clears      = 0;
    restore_resets     = 0;
    golden_singles     = 0;
    golden_doubles     = 0;
    visits             = '{default: 0};
    cycle              = 0;
    retry_window       = RETRY_WINDOW_RESET;
    golden_unusable    = 1'b0;
    stub_delay_min       = 1;
    stub_delay_max       = 1;
    stub_single_permille = 0;
    stub_double_permille = 0;
    idle_inputs();
    model_reset();
    stub_reset();

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    if (ROLLBACK_EN) rollback_directed();
    else base_directed();

    random_run();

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
    if (ROLLBACK_EN && (rollbacks < 20 || helds < 10 || window_clears < 3 || restore_resets < 2
                        || golden_singles < 20 || golden_doubles < 2)) begin
      fail($sformatf(
           "weak rollback run: %0d rollbacks, %0d HELD, %0d window clears, %0d resets in RESTORE, %0d single and %0d double golden errors",
           rollbacks, helds, window_clears, restore_resets, golden_singles, golden_doubles));
    end
    $display("%0d token fences, %0d drains held by a take, %0d overdraws after a software reset",
             fence_events, take_holds, software_overdraws);
    $display("%0d rollbacks, %0d HELD, %0d window clears, %0d resets in RESTORE, %0d/%0d golden errors",
             rollbacks, helds, window_clears, restore_resets, golden_singles, golden_doubles);
    $display("cycles per state: RESET %0d RUN %0d DRAIN %0d RESTORE %0d HELD %0d FENCED %0d",
             visits[PAIR_RESET], visits[PAIR_RUN], visits[PAIR_DRAIN], visits[PAIR_RESTORE],
             visits[PAIR_HELD], visits[PAIR_FENCED]);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule

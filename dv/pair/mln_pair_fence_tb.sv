// ============================================================================
// mln_pair_fence_tb.sv : fence, drain, token and read gating tests
// ============================================================================

module mln_pair_fence_tb;
  import mln_pkg::*;
  import mln_pair_tb_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int unsigned WATCHDOG_CYCLES = 30000;
  localparam int unsigned READ_LATENCY = 20;
  localparam int unsigned WRITE_LATENCY = 5;
  localparam int unsigned MAX_PASSES = 16;
  localparam longint NEVER = 64'h7FFF_FFFF_FFFF_FFFF;

  // ==========================================================================
  // Clock, reset, watchdog
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  longint cycle = 0;

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG_CYCLES);
  end

  // ==========================================================================
  // Device under test
  // ==========================================================================

  mln_core_out_t    [NUM_ROLES-1:0] core_pair;
  mln_core_in_t     [NUM_ROLES-1:0] pair_core;
  mln_retire_t                      trace;
  mln_cfg_t                         cfg;
  mln_pair_ctrl_t                   regs_ctrl;
  mln_pair_status_t                 status;
  logic                             arb_run;
  logic                             arb_clear;
  mln_rd_req_t      [ RD_SRC_N-1:0] rd_req;
  logic             [ RD_SRC_N-1:0] grant;
  mln_rd_rsp_t                      rd_rsp;
  logic             [          1:0] token_take;
  logic                             overdraw;
  mln_wr_req_t                      wr_req;
  logic                             wr_ready;
  mln_wr_rsp_t                      wr_rsp;
  mln_event_t       [EVT_SRC_N-1:0] events;

  mln_pair_binds u_binds ();

  mln_pair #(
    .PAIR_ID(0)
  ) u_dut (
    .clk_i                (clk),
    .rst_ni               (rst_n),
    .boot_addr_i          ('0),
    .core_pair_i          (core_pair),
    .pair_core_o          (pair_core),
    .pair_trace_o         (trace),
    .cfg_i                (cfg),
    .regs_pair_ctrl_i     (regs_ctrl),
    .pair_regs_status_o   (status),
    .pair_arb_run_o       (arb_run),
    .pair_arb_clear_o     (arb_clear),
    .pair_arb_rd_req_o    (rd_req),
    .arb_pair_grant_i     (grant),
    .arb_pair_proven_i    (1'b1),
    .reset_pair_ready_i   (rst_n),
    .axi_pair_rd_rsp_i    (rd_rsp),
    .pair_arb_token_take_o(token_take),
    .arb_pair_overdraw_i  (overdraw),
    .pair_axi_wr_req_o    (wr_req),
    .axi_pair_wr_ready_i  (wr_ready),
    .axi_pair_wr_rsp_i    (wr_rsp),
    .pair_fcu_event_o     (events)
  );

  // ==========================================================================
  // Core models, with one flipped shadow fetch valid
  // ==========================================================================

  mln_core_out_t main_out;
  mln_core_out_t shadow_model_out;
  int unsigned   main_index;
  int unsigned   main_record;
  int unsigned   main_local;
  int unsigned   shadow_index;
  int unsigned   shadow_record;
  int unsigned   shadow_local;
  longint        flip_cycle = NEVER;

  mln_pair_core_model u_main (
    .clk_i         (clk),
    .core_i        (pair_core[ROLE_MAIN]),
    .core_o        (main_out),
    .instr_index_o (main_index),
    .record_index_o(main_record),
    .local_cycle_o (main_local)
  );

  mln_pair_core_model u_shadow (
    .clk_i         (clk),
    .core_i        (pair_core[ROLE_SHADOW]),
    .core_o        (shadow_model_out),
    .instr_index_o (shadow_index),
    .record_index_o(shadow_record),
    .local_cycle_o (shadow_local)
  );

  always_comb begin
    core_pair[ROLE_MAIN]   = main_out;
    core_pair[ROLE_SHADOW] = shadow_model_out;
    if ((cycle == flip_cycle) && pair_core[ROLE_SHADOW].rst_n) begin
      core_pair[ROLE_SHADOW].fetch_req.valid = ~shadow_model_out.fetch_req.valid;
    end
  end

  // ==========================================================================
  // Token bucket model
  // ==========================================================================

  // Depth from the configuration, no refill within a test. A take with no
  // token left is reported as an overdraw in the next cycle, and the pair
  // clear fills the bucket.
  int unsigned bucket_tokens;
  logic        overdraw_next;

  // ==========================================================================
  // Bus model
  // ==========================================================================

  typedef struct {
    longint      due;
    mln_rd_rsp_t beat;
  } timed_beat_t;

  typedef struct {
    int error_beat;
    int latency;
  } fill_plan_t;

  typedef struct {
    logic [ADDR_W-1:0] addr;
    mln_size_e         size;
    logic [1:0]        resp;
  } device_read_t;

  timed_beat_t        read_beats                [         $];
  longint             write_due                 [         $];
  fill_plan_t         demand_plan               [         $];
  logic         [1:0] device_resp_plan          [         $];
  device_read_t       device_reads              [         $];
  longint             last_demand_grant = NEVER;
  longint             last_error_beat = NEVER;
  int unsigned        demand_grants = 0;
  int unsigned        device_grants_in_pass     [MAX_PASSES];
  longint             reset_req_cycle = NEVER;
  bit                 grant_hold = 1'b0;

  function automatic void schedule_read(input int unsigned source, input mln_rd_req_t request);
    timed_beat_t       entry;
    int                position;
    int unsigned       beats;
    fill_plan_t        plan;
    logic        [1:0] device_resp;
    plan        = '{-1, READ_LATENCY};
    device_resp = AXI_RESP_OKAY;
    beats       = (source == RD_KIND_DEV) ? 1 : FILL_BEATS;
    if (source == RD_KIND_DEV) begin
      if (device_resp_plan.size() != 0) device_resp = device_resp_plan.pop_front();
      device_reads.push_back('{request.addr, request.size, device_resp});
    end else if (request.cls == RD_CLASS_DEMAND) begin
      demand_grants++;
      last_demand_grant = cycle;
      if (demand_plan.size() != 0) plan = demand_plan.pop_front();
    end
    for (int beat = 0; beat < int'(beats); beat++) begin
      logic [ADDR_W-1:0] addr;
      entry.due        = cycle + 64'(plan.latency) + 64'(beat);
      entry.beat       = '0;
      entry.beat.valid = 1'b1;
      entry.beat.kind  = AXI_KIND_W'(source);
      entry.beat.last  = beat == int'(beats) - 1;
      entry.beat.resp  = (beat == plan.error_beat) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      if (beat == plan.error_beat) last_error_beat = entry.due;
      if (source == RD_KIND_DEV) begin
        entry.beat.resp = device_resp;
        entry.beat.data = device_beat(request.addr);
      end else begin
        addr            = {request.addr[ADDR_W-1:6], 6'(request.addr[5:0] + 16 * beat)};
        entry.beat.data = {memory_word(addr + 8), memory_word(addr)};
      end
      position = read_beats.size();
      while ((position > 0) && (read_beats[position-1].due > entry.due)) position--;
      read_beats.insert(position, entry);
    end
  endfunction

  // Inputs of a cycle are driven at the falling edge. Once the requests have
  // settled, the first one offered is granted, device load first.
  task automatic drive_bus();
    rd_rsp = '0;
    if ((read_beats.size() != 0) && (read_beats[0].due <= cycle)) begin
      timed_beat_t entry;
      entry  = read_beats.pop_front();
      rd_rsp = entry.beat;
    end
    wr_rsp = '0;
    if ((write_due.size() != 0) && (write_due[0] <= cycle)) begin
      void'(write_due.pop_front());
      wr_rsp.valid = 1'b1;
      wr_rsp.resp  = AXI_RESP_OKAY;
    end
    wr_ready            = 1'b1;
    overdraw            = overdraw_next;
    regs_ctrl           = '0;
    regs_ctrl.reset_req = cycle == reset_req_cycle;
    grant               = '0;
    #1;
    if (!grant_hold) begin
      if (rd_req[RD_KIND_DEV].valid) grant[RD_KIND_DEV] = 1'b1;
      else if (rd_req[RD_KIND_FILL0].valid) grant[RD_KIND_FILL0] = 1'b1;
      else if (rd_req[RD_KIND_FILL1].valid) grant[RD_KIND_FILL1] = 1'b1;
    end
  endtask

  task automatic wait_cycles(input int unsigned count);
    repeat (count) begin
      @(negedge clk);
      drive_bus();
    end
  endtask

  // ==========================================================================
  // Monitors
  // ==========================================================================

  int unsigned     errors = 0;
  int              pass = -1;
  logic            main_rst_q = 1'b0;
  longint          latch_cycle = NEVER;
  int              latch_pass = -1;
  int unsigned     late_grants = 0;
  int unsigned     mismatch_events = 0;
  int unsigned     token_events = 0;
  longint          mismatch_event_cycle = NEVER;
  longint          token_event_cycle = NEVER;
  longint          overdraw_cycle = NEVER;
  int unsigned     clears = 0;
  longint          clear_cycle = NEVER;
  int unsigned     fenced_entries = 0;
  longint          fenced_cycle = NEVER;
  longint          reset_entry_cycle = NEVER;
  mln_pair_state_e previous_state = PAIR_RESET;
  int unsigned     load_responses = 0;
  int unsigned     load_error_responses = 0;
  int unsigned     load_error_events = 0;
  int unsigned     other_store_events = 0;
  longint          first_load_accept = NEVER;

  task automatic fail(input string message);
    errors++;
    if (errors < 20) $error("cycle %0d: %s", cycle, message);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      bucket_tokens = int'(cfg.bucket_depth);
      overdraw_next = 1'b0;
    end else begin
      // Passes begin when the main core leaves reset
      if (pair_core[ROLE_MAIN].rst_n && !main_rst_q) pass++;
      main_rst_q = pair_core[ROLE_MAIN].rst_n;

      // A shadow output flipped in cycle f is compared and latched in f+1
      if ((cycle == flip_cycle) && pair_core[ROLE_SHADOW].rst_n) begin
        latch_cycle = cycle + 1;
        latch_pass  = pass;
      end

      // Bucket
      begin
        int unsigned takes;
        takes         = int'(token_take[0]) + int'(token_take[1]);
        overdraw_next = 1'b0;
        if (arb_clear) begin
          if (takes != 0) fail("token take in the cycle of the pair clear");
          bucket_tokens = int'(cfg.bucket_depth);
        end else if (takes > bucket_tokens) begin
          overdraw_next = 1'b1;
          bucket_tokens = 0;
        end else begin
          bucket_tokens -= takes;
        end
      end
      if (overdraw) overdraw_cycle = cycle;
      if (arb_clear) begin
        clears++;
        clear_cycle = cycle;
      end

      // Reads and writes
      for (int unsigned source = 0; source < RD_SRC_N; source++) begin
        if (rd_req[source].valid && grant[source]) begin
          schedule_read(source, rd_req[source]);
          if (source == RD_KIND_DEV) device_grants_in_pass[pass]++;
          if ((pass == latch_pass) && (cycle >= latch_cycle)) begin
            late_grants++;
            fail(
              $sformatf(
              "read %0d granted %0d cycles after the mismatch latched", source, cycle - latch_cycle
              ));
          end
        end
      end
      if (wr_req.valid && wr_ready) write_due.push_back(cycle + 64'(WRITE_LATENCY));

      // Device loads of the main core and their answers, in order
      if (pair_core[ROLE_MAIN].rst_n && main_out.data_req.valid && main_out.data_req.load
          && pair_core[ROLE_MAIN].data_ready && (first_load_accept == NEVER)) begin
        first_load_accept = cycle;
      end
      if (pair_core[ROLE_MAIN].load_rsp.valid) begin
        device_read_t read;
        load_responses++;
        if (device_reads.size() == 0) begin
          fail("load response without a device read");
        end else begin
          read = device_reads.pop_front();
          if (pair_core[ROLE_MAIN].load_rsp.error !== read.resp[1]) begin
            fail($sformatf(
                 "load answered with RRESP %0d has error %0b",
                 read.resp,
                 pair_core[ROLE_MAIN].load_rsp.error
                 ));
          end
          if (pair_core[ROLE_MAIN].load_rsp.error) load_error_responses++;
        end
      end
      if (!pair_core[ROLE_MAIN].rst_n) device_reads.delete();

      // Events
      if (events[EVT_SRC_CTRL].valid) begin
        if (events[EVT_SRC_CTRL].kind == EVT_MISMATCH) begin
          mismatch_events++;
          mismatch_event_cycle = cycle;
        end else if (events[EVT_SRC_CTRL].kind == EVT_TOKEN_FENCE) begin
          token_events++;
          token_event_cycle = cycle;
        end else begin
          fail($sformatf("control event %s", events[EVT_SRC_CTRL].kind.name()));
        end
      end
      if (events[EVT_SRC_STORE].valid) begin
        if (events[EVT_SRC_STORE].kind == EVT_LOAD_ERROR) load_error_events++;
        else other_store_events++;
      end

      // States
      if (status.state != previous_state) begin
        $display("cycle %0d: %s -> %s, %0d tokens", cycle, previous_state.name(),
                 status.state.name(), bucket_tokens);
        if (status.state == PAIR_FENCED) begin
          fenced_entries++;
          fenced_cycle = cycle;
        end
        if (status.state == PAIR_RESET) reset_entry_cycle = cycle;
      end
      previous_state = status.state;
    end
    cycle <= cycle + 1;
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================

  int unsigned next_pc_slot = 0;

  function automatic mln_instr_t make_instr(input mln_instr_kind_e kind);
    mln_instr_t instr;
    instr.kind    = kind;
    instr.records = 1;
    instr.delay   = 0;
    instr.pc      = RESET_PC + 64'(4 * next_pc_slot);
    instr.size    = SIZE_8;
    instr.addr    = 40'h00_4000_0100 + 40'(16 * next_pc_slot);
    instr.wdata   = 64'h1122_3344_5566_7788;
    foreach (instr.value[index]) instr.value[index] = 64'(next_pc_slot * 17 + index);
    next_pc_slot++;
    return instr;
  endfunction

  task automatic add_instrs(input mln_instr_kind_e kind, input int unsigned count);
    for (int unsigned index = 0; index < count; index++) instructions.push_back(make_instr(kind));
  endtask

  task automatic wait_state(input mln_pair_state_e state, input int unsigned limit);
    int unsigned count = 0;
    while (status.state != state) begin
      wait_cycles(1);
      if (++count > limit) begin
        fail($sformatf("state %s not reached in %0d cycles", state.name(), limit));
        return;
      end
    end
  endtask

  // Waits for the demand grant that takes the plan pushed last
  task automatic wait_demand_grant(input int unsigned limit);
    int unsigned count = 0;
    int unsigned target;
    target = demand_grants + 1;
    while (demand_grants < target) begin
      wait_cycles(1);
      if (++count > limit) begin
        fail("demand fill not granted");
        return;
      end
    end
  endtask

  task automatic wait_pass(input int target, input int unsigned limit);
    int unsigned count = 0;
    while (pass < target) begin
      wait_cycles(1);
      if (++count > limit) begin
        fail($sformatf("pass %0d did not start", target));
        return;
      end
    end
  endtask

  task automatic wait_load_accept(input int unsigned limit);
    int unsigned count = 0;
    first_load_accept = NEVER;
    while (first_load_accept == NEVER) begin
      wait_cycles(1);
      if (++count > limit) begin
        fail("device load not accepted");
        return;
      end
    end
  endtask

  // A first demand fill fails on its first beat and leaves a bucket of depth
  // one empty, with the pair still in RUN
  task automatic empty_bucket();
    demand_plan.push_back('{0, READ_LATENCY});
    wait_demand_grant(200);
    wait_cycles(READ_LATENCY + 10);
    if ((bucket_tokens != 0) || (status.state != PAIR_RUN) || (token_events != 0)) begin
      fail($sformatf(
           "setup: %0d tokens, state %s, %0d token events",
           bucket_tokens,
           status.state.name(),
           token_events
           ));
    end
  endtask

  task automatic check_held(input int unsigned count);
    repeat (count) begin
      wait_cycles(1);
      if (status.state != PAIR_FENCED) fail("pair left FENCED without a software reset");
      if (pair_core[ROLE_MAIN].rst_n || pair_core[ROLE_SHADOW].rst_n)
        fail("core out of reset while fenced");
      if (arb_clear) fail("pair clear while fenced");
      if (bucket_tokens != 0) fail("bucket refilled while fenced");
    end
  endtask

  // A software reset leaves FENCED and returns to RUN with a full bucket
  task automatic release_fenced();
    reset_req_cycle = cycle + 1;
    wait_state(PAIR_RESET, 100);
    wait_state(PAIR_RUN, 100);
    if (bucket_tokens != int'(cfg.bucket_depth)) fail("bucket not full after the software reset");
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  string test_name;

  initial begin
    cfg                = '0;
    cfg.device_base    = DEVICE_BASE_RESET;
    cfg.device_mask    = DEVICE_MASK_RESET;
    cfg.weight         = {NUM_PAIRS{WEIGHT_RESET}};
    cfg.bucket_depth   = 4'd1;
    cfg.refill_period  = 16'hFFFF;
    cfg.retry_window   = RETRY_WINDOW_RESET;
    cfg.scrub_interval = SCRUB_INTERVAL_RESET;
    regs_ctrl          = '0;
    grant              = '0;
    rd_rsp             = '0;
    overdraw           = 1'b0;
    wr_ready           = 1'b0;
    wr_rsp             = '0;
    fetch_enabled      = 1'b1;
    foreach (device_grants_in_pass[index]) device_grants_in_pass[index] = 0;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "drain_last_beat";

    if (test_name == "load_in_mismatch_cycle") begin
      add_instrs(INSTR_ALU, 20);
      add_instrs(INSTR_LOAD, 1);
      add_instrs(INSTR_ALU, 20);
    end else if (test_name == "load_resp") begin
      for (int unsigned index = 0; index < 8; index++) begin
        add_instrs(INSTR_ALU, 3);
        add_instrs(INSTR_LOAD, 1);
      end
      add_instrs(INSTR_ALU, 3);
    end else begin
      add_instrs(INSTR_ALU, 3000);
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    case (test_name)
      // ----------------------------------------------------------------------
      // Mismatch while a demand fill is out; the fill fails on its last beat
      // during the drain, and its overdraw must end the drain in FENCED
      "drain_last_beat": begin
        empty_bucket();
        demand_plan.push_back('{FILL_BEATS - 1, 40});
        wait_demand_grant(400);
        flip_cycle = last_demand_grant + 2;
        wait_state(PAIR_DRAIN, 20);
        wait_state(PAIR_FENCED, 100);
        wait_cycles(1);
        $display("error beat %0d, overdraw %0d, token event %0d, FENCED %0d", last_error_beat,
                 overdraw_cycle, token_event_cycle, fenced_cycle);
        if (overdraw_cycle != last_error_beat + 2)
          fail("overdraw not two cycles after the error beat");
        if (token_event_cycle != overdraw_cycle + 1)
          fail("token event not in the cycle after the overdraw");
        if (clears != 0) fail("pair clear on the way into FENCED");
        check_held(50);
        if ((mismatch_events != 1) || (token_events != 1))
          fail($sformatf("%0d mismatch and %0d token events", mismatch_events, token_events));
        release_fenced();
      end

      // ----------------------------------------------------------------------
      // Software reset while a demand fill is out; the fill fails during the
      // drain, and the software reset still ends it in RUN
      "sw_reset_drain": begin
        empty_bucket();
        demand_plan.push_back('{0, READ_LATENCY});
        wait_demand_grant(400);
        reset_req_cycle = last_demand_grant + 2;
        wait_state(PAIR_DRAIN, 20);
        wait_state(PAIR_RESET, 100);
        wait_cycles(1);
        $display("error beat %0d, overdraw %0d, token event %0d, RESET %0d", last_error_beat,
                 overdraw_cycle, token_event_cycle, reset_entry_cycle);
        if (overdraw_cycle > reset_entry_cycle) fail("overdraw not inside the drain");
        if (token_event_cycle != overdraw_cycle + 1)
          fail("token event not in the cycle after the overdraw");
        if ((clears != 1) || (clear_cycle != reset_entry_cycle))
          fail("pair clear not at RESET entry");
        wait_state(PAIR_RUN, 100);
        wait_cycles(40);
        if (status.state != PAIR_RUN)
          fail($sformatf("ended in %s, expected RUN", status.state.name()));
        if (fenced_entries != 0) fail("FENCED entered after a software reset");
        if ((token_events != 1) || (mismatch_events != 0))
          fail($sformatf("%0d token and %0d mismatch events", token_events, mismatch_events));
        if (bucket_tokens != int'(cfg.bucket_depth)) fail("bucket not full after the pair clear");
      end

      // ----------------------------------------------------------------------
      // Software reset, mismatch and overdraw in one cycle: both events, the
      // token event one cycle behind the mismatch event, and RUN at the end
      "sw_reset_same_cycle": begin
        empty_bucket();
        demand_plan.push_back('{0, READ_LATENCY});
        wait_demand_grant(400);
        reset_req_cycle = last_error_beat + 2;
        flip_cycle      = last_error_beat + 1;
        wait_state(PAIR_DRAIN, 40);
        wait_state(PAIR_RESET, 100);
        wait_state(PAIR_RUN, 100);
        $display("overdraw %0d, reset request %0d, mismatch event %0d, token event %0d",
                 overdraw_cycle, reset_req_cycle, mismatch_event_cycle, token_event_cycle);
        if (overdraw_cycle != reset_req_cycle)
          fail("overdraw not in the cycle of the reset request");
        if (latch_cycle != reset_req_cycle) fail("mismatch not in the cycle of the reset request");
        if ((mismatch_events != 1) || (mismatch_event_cycle != reset_req_cycle + 1))
          fail("mismatch event not in the cycle after the mismatch");
        if ((token_events != 1) || (token_event_cycle != reset_req_cycle + 2))
          fail("token event not held one cycle behind the mismatch event");
        if (fenced_entries != 0) fail("FENCED entered after a software reset");
        if (bucket_tokens != int'(cfg.bucket_depth)) fail("bucket not full after the pair clear");
      end

      // ----------------------------------------------------------------------
      // Overdraw in RUN: FENCED without a pair clear, the bucket stays empty
      "fenced_clear": begin
        empty_bucket();
        demand_plan.push_back('{0, READ_LATENCY});
        wait_demand_grant(400);
        wait_state(PAIR_FENCED, 200);
        wait_cycles(1);
        $display("overdraw %0d, token event %0d, FENCED %0d", overdraw_cycle, token_event_cycle,
                 fenced_cycle);
        if (token_event_cycle != overdraw_cycle + 1)
          fail("token event not in the cycle after the overdraw");
        if (clears != 0) fail("pair clear on the way into FENCED");
        check_held(100);
        if ((token_events != 1) || (mismatch_events != 0))
          fail($sformatf("%0d token and %0d mismatch events", token_events, mismatch_events));
        release_fenced();
        if (clears != 1) fail("no pair clear after the software reset");
      end

      // ----------------------------------------------------------------------
      // Mismatch latched in each of the cycles around the verified device
      // load's request: no read may be granted from the latch cycle on
      "load_in_mismatch_cycle": begin
        for (int round = 0; round < 8; round++) begin
          wait_pass(round, 2000);
          wait_load_accept(2000);
          flip_cycle = first_load_accept + 64'(round + 1);
          wait_pass(round + 1, 2000);
          if (device_grants_in_pass[round] > 1)
            fail($sformatf(
                 "device load read %0d times in pass %0d", device_grants_in_pass[round], round));
        end
        wait_cycles(400);
        $display("%0d passes, device reads per pass %p", pass + 1, device_grants_in_pass);
        if (mismatch_events != 8)
          fail($sformatf("%0d mismatch events, expected 8", mismatch_events));
        if (device_grants_in_pass[8] != 1) fail("device load not read once in the last pass");
        if (load_responses == 0) fail("device load never answered");
      end

      // ----------------------------------------------------------------------
      // A fill waits for its grant while the mismatch latches; grants open in
      // the latch cycle and none may go to the pair
      "fill_in_mismatch_cycle": begin
        for (int round = 0; round < 4; round++) begin
          automatic int unsigned count = 0;
          wait_pass(round, 2000);
          wait_cycles(20 + 7 * round);
          grant_hold = 1'b1;
          while (!rd_req[RD_KIND_FILL0].valid && !rd_req[RD_KIND_FILL1].valid) begin
            wait_cycles(1);
            if (++count > 2000) begin
              fail("no fill requested");
              break;
            end
          end
          flip_cycle = cycle + 1;
          wait_cycles(1);
          grant_hold = 1'b0;
          wait_pass(round + 1, 2000);
        end
        if (mismatch_events != 4)
          fail($sformatf("%0d mismatch events, expected 4", mismatch_events));
      end

      // ----------------------------------------------------------------------
      // Device loads answered OKAY, EXOKAY, SLVERR and DECERR: only the last
      // two are errors
      "load_resp": begin
        automatic int unsigned count = 0;
        for (int unsigned index = 0; index < 8; index++) begin
          device_resp_plan.push_back(2'(index));
        end
        while (main_index < instructions.size()) begin
          wait_cycles(1);
          if (++count > 5000) begin
            fail("program did not finish");
            break;
          end
        end
        wait_cycles(50);
        $display("%0d load responses, %0d with error, %0d EVT_LOAD_ERROR", load_responses,
                 load_error_responses, load_error_events);
        if ((load_responses != 8) || (load_error_responses != 4) || (load_error_events != 4))
          fail("expected 8 load responses, 4 of them errors with an event each");
        if ((mismatch_events != 0) || (pass != 0)) fail("pair restarted");
      end

      default: $fatal(1, "unknown test %s", test_name);
    endcase

    if (other_store_events != 0) fail("store error event without a write error");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule

// ============================================================================
// mln_store_buffer_tb.sv : store buffer order, errors, loads and fences
// ============================================================================

module mln_store_buffer_tb
  import mln_pkg::*;
#(
  parameter bit ROLLBACK_EN = 1'b0,
  parameter bit SCRUBBER_EN = 1'b0
);

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int unsigned CYCLES = 40000;
  localparam int unsigned WATCHDOG_CYCLES = CYCLES + 6000;
  localparam int unsigned COMPARE_DELAY = 3;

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

  mln_cfg_t      cfg;
  logic          run;
  logic          fence;
  logic          clear;
  logic          block;
  logic          busy;
  mln_data_req_t request;
  logic          ready;
  mln_load_rsp_t load_rsp;
  logic          verify;
  mln_retire_t   retire;
  mln_wr_req_t   wr_req;
  logic          wr_ready;
  mln_wr_rsp_t   wr_rsp;
  mln_rd_req_t   rd_req;
  logic          grant;
  mln_rd_rsp_t   rd_rsp;
  mln_event_t    event_out;
  logic          restore;
  logic          replay_fault;
  logic          irq_defer;

  mln_store_buffer_binds u_binds ();

  mln_store_buffer #(
    .ROLLBACK_EN(ROLLBACK_EN)
  ) u_dut (
    .clk_i                 (clk),
    .rst_ni                (rst_n),
    .cfg_i                 (cfg),
    .ctrl_sb_run_i         (run),
    .ctrl_sb_fence_i       (fence),
    .ctrl_sb_clear_i       (clear),
    .ctrl_sb_restore_i     (restore),
    .cmp_sb_block_i        (block),
    .sb_ctrl_busy_o        (busy),
    .sb_ctrl_replay_fault_o(replay_fault),
    .core_sb_req_i         (request),
    .sb_core_ready_o       (ready),
    .sb_core_load_rsp_o    (load_rsp),
    .sb_core_irq_defer_o   (irq_defer),
    .cmp_sb_verify_i       (verify),
    .cmp_sb_retire_i       (retire),
    .sb_axi_wr_req_o       (wr_req),
    .axi_sb_wr_ready_i     (wr_ready),
    .axi_sb_wr_rsp_i       (wr_rsp),
    .sb_arb_rd_req_o       (rd_req),
    .arb_sb_grant_i        (grant),
    .axi_sb_rd_rsp_i       (rd_rsp),
    .sb_fcu_event_o        (event_out)
  );

  // ==========================================================================
  // Reference model
  // ==========================================================================

  typedef struct {
    bit                load;
    mln_size_e         size;
    logic [ADDR_W-1:0] addr;
    logic [XLEN-1:0]   data;
    bit                verified;
    bit                issued;
    int unsigned       number;
  } model_entry_t;

  typedef struct {
    int unsigned           due;
    logic [1:0]            resp;
    logic [AXI_DATA_W-1:0] data;
  } bus_reply_t;

  model_entry_t model[$];
  int unsigned compare_due[$];  // cycle in which each uncompared entry is compared
  bus_reply_t write_replies[$];
  bus_reply_t read_replies[$];

  bit load_out;  // device load granted, beat not back
  bit load_in_buffer;
  bit latched;
  int unsigned next_number;

  mln_load_rsp_t expected_load_rsp;
  mln_event_t expected_event;

  // Replay slot reference
  typedef struct {
    bit                valid;
    bit                pc_known;
    logic [XLEN-1:0]   pc;
    mln_size_e         size;
    logic [ADDR_W-1:0] addr;
    bit                answered;
    bit                error;
    logic [XLEN-1:0]   data;
    bit                restart;
    bit                replayed;
    bit                diverged;
  } replay_model_t;

  replay_model_t            slot;
  bit                       pc_known;
  logic          [XLEN-1:0] next_pc;
  longint                   load_retire_cycle;
  int unsigned              slots_freed;
  int unsigned              restores;
  int unsigned              replay_answers;
  int unsigned              replay_error_answers;
  int unsigned              replay_diverges;
  int unsigned              replay_faults;

  int unsigned              errors;
  int unsigned              stores_done;
  int unsigned              store_errors;
  int unsigned              loads_done;
  int unsigned              load_errors;
  int unsigned              full_cycles;
  int unsigned              fences;
  int unsigned              dropped_entries;
  int unsigned              dropped_loads;
  int unsigned              stores_behind_drops;
  int unsigned              load_exokay;

  function automatic logic [XLEN-1:0] reference_load_data(
    input logic [AXI_DATA_W-1:0] beat, input logic [ADDR_W-1:0] addr, input mln_size_e size);
    logic        [XLEN-1:0] word;
    int unsigned            bytes;
    logic        [XLEN-1:0] result;
    word   = beat[64*addr[3]+:64];
    bytes  = 1 << size;
    result = '0;
    for (int unsigned index = 0; index < bytes; index++) begin
      if (32'(addr[2:0]) + index < 8) result[8*index+:8] = word[8*(32'(addr[2:0])+index)+:8];
    end
    return result;
  endfunction

  function automatic bit in_device(input logic [ADDR_W-1:0] addr);
    return ((addr ^ cfg.device_base) & cfg.device_mask) == '0;
  endfunction

  // Index of the oldest entry not yet issued, or -1
  function automatic int oldest_unissued();
    for (int index = 0; index < model.size(); index++) begin
      if (!model[index].issued) return index;
    end
    return -1;
  endfunction

  function automatic int oldest_unverified();
    for (int index = 0; index < model.size(); index++) begin
      if (!model[index].verified) return index;
    end
    return 0;
  endfunction

  // A verified store behind a verified load that has not left
  function automatic bit store_behind_load();
    bit load_waiting;
    load_waiting = 1'b0;
    foreach (model[index]) begin
      if (model[index].load && model[index].verified && !model[index].issued) begin
        load_waiting = 1'b1;
      end else if (load_waiting && model[index].verified && !model[index].load) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic mln_retire_t final_record();
    mln_retire_t record;
    record         = '0;
    record.valid   = 1'b1;
    record.last    = 1'b1;
    record.pc      = pc_known ? next_pc : 64'h8000_0000;
    record.next_pc = record.pc + 4;
    return record;
  endfunction

  task automatic fail(input string message);
    errors++;
    if (errors < 20) $error("cycle %0d: %s", cycle, message);
  endtask

  // ==========================================================================
  // Stimulus knobs
  // ==========================================================================

  int unsigned alloc_percent;
  int unsigned write_ready_percent;
  int unsigned write_latency_max;
  int unsigned load_percent;
  int unsigned mismatch_permille;

  task automatic new_phase();
    alloc_percent       = $urandom_range(20, 90);
    write_ready_percent = ($urandom_range(0, 1) == 1) ? 100 : $urandom_range(10, 60);
    write_latency_max   = $urandom_range(1, 25);
    load_percent        = $urandom_range(0, 30);
    mismatch_permille   = $urandom_range(0, 8);
  endtask

  function automatic mln_data_req_t random_request(input bit load);
    mln_data_req_t value;
    value.valid = 1'b1;
    value.load  = load;
    value.size  = mln_size_e'($urandom_range(0, 3));
    value.addr  = {8'($urandom()), $urandom()};
    if ($urandom_range(0, 1) == 1) value.addr[39:30] = 10'b0000000001;
    value.addr  = value.addr & ~((ADDR_W'(1) << value.size) - 1);
    value.wdata = {$urandom(), $urandom()};
    return value;
  endfunction

  // ==========================================================================
  // One cycle
  // ==========================================================================

  // Drive, check the outputs against the model, then advance the model. The
  // pair-control part follows the controller: mismatch, fence, drain, clear.
  // With rollback a mismatch drain ends in a few RESTORE cycles without a
  // pair clear, and the core then presents the load of the replay slot again,
  // another load or a store.
  typedef enum int unsigned {
    CTRL_RUN,
    CTRL_FENCE,
    CTRL_DRAIN,
    CTRL_RESET,
    CTRL_RESTORE
  } ctrl_phase_e;

  ctrl_phase_e phase;
  int unsigned reset_left;
  int unsigned restore_left;
  bit          rollback_drain;
  bit          replay_due;
  bit          force_load_behind_store;
  bit          allow_behind_load;

  task automatic step();
    int         front;
    bit         expect_wr;
    bit         expect_rd;
    bit         mismatch_now;
    bit         allocate;
    bit         want_load;
    bit         want_new;
    bit         write_fire;
    bit         grant_fire;
    bit         drop_load;
    bit         replay_ready;
    bit         replay_check;
    bit         replay_hit;
    bit         replay_diverge;
    bit         commit_at_slot;
    bit         expect_fault;
    bit         retire_pending;
    bus_reply_t reply;

    @(negedge clk);

    // Pair control
    fence   = 1'b0;
    clear   = 1'b0;
    restore = 1'b0;
    unique case (phase)
      CTRL_FENCE: begin
        fence = 1'b1;
        phase = CTRL_DRAIN;
      end
      CTRL_DRAIN: begin
        if ((model.size() == 0) && ROLLBACK_EN && rollback_drain) begin
          restore      = 1'b1;
          phase        = CTRL_RESTORE;
          restore_left = $urandom_range(0, 5);
        end else if (model.size() == 0) begin
          clear      = 1'b1;
          phase      = CTRL_RESET;
          reset_left = $urandom_range(1, 16);
        end
      end
      CTRL_RESTORE: begin
        if (restore_left == 0) begin
          phase      = CTRL_RUN;
          latched    = 1'b0;
          replay_due = slot.valid;
          restores++;
        end else begin
          restore = 1'b1;
          restore_left--;
        end
      end
      CTRL_RESET: begin
        reset_left--;
        if (reset_left == 0) begin
          phase   = CTRL_RUN;
          latched = 1'b0;
        end
      end
      default: ;
    endcase
    run          = phase == CTRL_RUN;

    // Comparator: verify each entry three cycles after it was allocated
    verify       = 1'b0;
    mismatch_now = 1'b0;
    if ((compare_due.size() != 0) && (compare_due[0] == cycle)) begin
      void'(compare_due.pop_front());
      if (run && !latched) begin
        if ($urandom_range(0, 999) < mismatch_permille) begin
          mismatch_now = 1'b1;
        end else begin
          verify = 1'b1;
        end
      end
    end


    // Final retire records: a store's in its compare cycle, a load's a few
    // cycles after its answer. With rollback the load's record itself can
    // mismatch, which leaves its answer in the replay slot for the restart.
    retire = '0;
    if (verify && !model[oldest_unverified()].load) begin
      retire = final_record();
    end else if (run && !latched && !mismatch_now && (load_retire_cycle == longint'(cycle))) begin
      if (ROLLBACK_EN && ($urandom_range(0, 99) < 30)) begin
        mismatch_now = 1'b1;
      end else begin
        retire = final_record();
      end
    end
    retire_pending = load_retire_cycle >= longint'(cycle);

    // The comparator blocks from the cycle of the mismatch until the clear
    block  = latched || mismatch_now;

    // Core: a load only when no load is held, nothing while a load is held
    request   = '0;
    allocate  = 1'b0;
    want_load = $urandom_range(1, 100) <= load_percent;
    want_new  = $urandom_range(1, 100) <= alloc_percent;
    if (force_load_behind_store && (write_replies.size() != 0) && !load_in_buffer) begin
      want_load = 1'b1;
    end
    if (run && !latched && !mismatch_now && ready && (!load_in_buffer || allow_behind_load)
        && want_new && !(ROLLBACK_EN && retire_pending)) begin
      request  = random_request(want_load);
      allocate = 1'b1;
      if (replay_due) begin
        replay_due = 1'b0;
        if ($urandom_range(0, 99) < 80) begin
          request      = random_request(1'b1);
          request.addr = slot.addr;
          request.size = slot.size;
        end
      end
    end

    // Write channel
    wr_ready = $urandom_range(1, 100) <= write_ready_percent;
    wr_rsp   = '0;
    if ((write_replies.size() != 0) && (write_replies[0].due <= cycle)) begin
      wr_rsp.valid = 1'b1;
      wr_rsp.resp  = write_replies[0].resp;
    end

    // Read channel
    rd_rsp = '0;
    if ((read_replies.size() != 0) && (read_replies[0].due <= cycle)) begin
      rd_rsp.valid = 1'b1;
      rd_rsp.kind  = AXI_KIND_W'(RD_KIND_DEV);
      rd_rsp.data  = read_replies[0].data;
      rd_rsp.resp  = read_replies[0].resp;
      rd_rsp.last  = 1'b1;
    end else if ($urandom_range(0, 3) == 0) begin
      // Fill beats of the cache share the channel and must be ignored
      rd_rsp.valid = 1'b1;
      rd_rsp.kind  = AXI_KIND_W'($urandom_range(0, 1));
      rd_rsp.data  = {4{$urandom()}};
    end

    #1;

    // ------------------------------------------------------------------------
    // Expected outputs
    // ------------------------------------------------------------------------

    front = oldest_unissued();
    expect_wr = (front >= 0) && model[front].verified && !model[front].load && !load_out;
    replay_ready = (front == 0) && model[front].verified && model[front].load && run && !block;
    expect_rd = replay_ready && !(ROLLBACK_EN && slot.valid);

    // A restarted load meets the slot: the same address and size are answered
    // from it, any other load frees it
    replay_check = ROLLBACK_EN && replay_ready && slot.valid && slot.restart && !slot.replayed;
    replay_hit = replay_check && (model[0].addr == slot.addr) && (model[0].size == slot.size);
    replay_diverge = replay_check && !replay_hit;

    // A commit at the slot's PC before the restarted load was answered
    commit_at_slot = retire.valid && slot.valid && (!slot.pc_known || (retire.pc == slot.pc));
    expect_fault = ROLLBACK_EN && commit_at_slot && slot.restart && !slot.replayed;

    // Outside RUN a verified load is dropped once it is the oldest entry
    drop_load = !run && (model.size() != 0) && model[0].load && model[0].verified
        && !model[0].issued;

    if (ready !== (model.size() < SB_DEPTH))
      fail($sformatf("ready %0b with %0d entries", ready, model.size()));
    if (busy !== (model.size() != 0))
      fail($sformatf("busy %0b with %0d entries", busy, model.size()));
    if (wr_req.valid !== expect_wr)
      fail($sformatf("write valid %0b, expected %0b", wr_req.valid, expect_wr));
    if (rd_req.valid !== expect_rd)
      fail($sformatf("read valid %0b, expected %0b", rd_req.valid, expect_rd));

    if (expect_wr && wr_req.valid) begin
      if ((wr_req.addr !== model[front].addr) || (wr_req.data !== model[front].data)
          || (wr_req.size !== model[front].size) || (wr_req.device !== in_device(
          model[front].addr
        ))) begin
        fail($sformatf("store %0d payload differs", model[front].number));
      end
    end
    if (expect_rd && rd_req.valid) begin
      if ((rd_req.addr !== model[front].addr) || (rd_req.size !== model[front].size)
          || (rd_req.cls !== RD_CLASS_DEVICE)) begin
        fail("device load request differs");
      end
    end

    if ((load_rsp.valid !== expected_load_rsp.valid)
        || (expected_load_rsp.valid && (load_rsp !== expected_load_rsp))) begin
      fail($sformatf("load response %p, expected %p", load_rsp, expected_load_rsp));
    end
    if (event_out !== expected_event)
      fail($sformatf("event %p, expected %p", event_out, expected_event));
    if (replay_fault !== expect_fault)
      fail($sformatf("replay fault %0b, expected %0b", replay_fault, expect_fault));
    if (irq_defer !== (ROLLBACK_EN && (slot.restart || slot.diverged)))
      fail($sformatf("irq_defer %0b, expected %0b", irq_defer,
                     ROLLBACK_EN && (slot.restart || slot.diverged)));
    if (model.size() == SB_DEPTH) full_cycles++;

    if (u_dut.replay_q.valid !== slot.valid) begin
      fail($sformatf("replay slot valid %0b, expected %0b", u_dut.replay_q.valid, slot.valid));
    end else if (slot.valid) begin
      if ((u_dut.replay_q.pc_known !== slot.pc_known) || (slot.pc_known && (u_dut.replay_q.pc !== slot.pc))
          || (u_dut.replay_q.addr !== slot.addr) || (u_dut.replay_q.size !== slot.size)) begin
        fail("replay slot holds the wrong load");
      end
      if (slot.answered && ((u_dut.replay_q.error !== slot.error) || (u_dut.replay_q.data !== slot.data))) begin
        fail("replay slot holds the wrong answer");
      end
    end

    // Arbiter grants only a request it sees
    grant             = rd_req.valid && ($urandom_range(0, 2) == 0);
    write_fire        = wr_req.valid && wr_ready;
    grant_fire        = rd_req.valid && grant;

    // ------------------------------------------------------------------------
    // Model update at the end of the cycle
    // ------------------------------------------------------------------------

    expected_load_rsp = '0;
    expected_event    = '0;

    if (drop_load) begin
      void'(model.pop_front());
      dropped_loads++;
      stores_behind_drops += model.size();
      load_in_buffer = 1'b0;
      for (int index = 0; index < model.size(); index++) begin
        if (model[index].load) load_in_buffer = 1'b1;
      end
    end

    if (write_fire && expect_wr) begin
      model[front].issued = 1'b1;
      reply.due = cycle + $urandom_range(1, write_latency_max);
      reply.resp = ($urandom_range(0, 9) == 0) ? 2'($urandom_range(2, 3)) : AXI_RESP_OKAY;
      reply.data = '0;
      if (write_replies.size() != 0 && reply.due < write_replies[$].due)
        reply.due = write_replies[$].due;
      write_replies.push_back(reply);
    end

    if (grant_fire && expect_rd) begin
      model[front].issued = 1'b1;
      load_out            = 1'b1;
      slot.valid          = 1'b1;
      slot.pc_known       = pc_known;
      slot.pc             = next_pc;
      slot.size           = model[front].size;
      slot.addr           = model[front].addr;
      slot.answered       = 1'b0;
      slot.restart        = 1'b0;
      slot.replayed       = 1'b0;
      reply.due           = cycle + $urandom_range(1, 20);
      reply.resp          = ($urandom_range(0, 5) == 0) ? 2'($urandom_range(1, 3)) : AXI_RESP_OKAY;
      reply.data          = {$urandom(), $urandom(), $urandom(), $urandom()};
      read_replies.push_back(reply);
    end

    if (wr_rsp.valid) begin
      void'(write_replies.pop_front());
      if ((model.size() == 0) || !model[0].issued || model[0].load) begin
        fail("write response with no store outstanding in the model");
      end else begin
        if (wr_rsp.resp[1]) begin
          expected_event.valid = 1'b1;
          expected_event.kind  = EVT_STORE_ERROR;
          expected_event.addr  = model[0].addr;
          store_errors++;
        end
        stores_done++;
        void'(model.pop_front());
      end
    end

    if (rd_rsp.valid && (rd_rsp.kind == AXI_KIND_W'(RD_KIND_DEV))) begin
      void'(read_replies.pop_front());
      expected_load_rsp.valid = 1'b1;
      expected_load_rsp.error = rd_rsp.resp inside {AXI_RESP_SLVERR, AXI_RESP_DECERR};
      expected_load_rsp.data  = reference_load_data(rd_rsp.data, model[0].addr, model[0].size);
      if (rd_rsp.resp == AXI_RESP_EXOKAY) load_exokay++;
      if (expected_load_rsp.error) begin
        expected_event.valid = 1'b1;
        expected_event.kind  = EVT_LOAD_ERROR;
        expected_event.addr  = model[0].addr;
        load_errors++;
      end
      loads_done++;
      slot.answered     = 1'b1;
      slot.error        = expected_load_rsp.error;
      slot.data         = expected_load_rsp.data;
      load_retire_cycle = longint'(cycle) + longint'($urandom_range(2, 5));
      load_out          = 1'b0;
      load_in_buffer    = 1'b0;
      void'(model.pop_front());
    end

    if (replay_hit) begin
      expected_load_rsp.valid = 1'b1;
      expected_load_rsp.error = slot.error;
      expected_load_rsp.data  = slot.data;
      slot.replayed           = 1'b1;
      load_retire_cycle       = longint'(cycle) + longint'($urandom_range(2, 5));
      load_in_buffer          = 1'b0;
      replay_answers++;
      if (slot.error) replay_error_answers++;
      void'(model.pop_front());
    end

    if (replay_diverge) begin
      expected_event.valid = 1'b1;
      expected_event.kind  = EVT_REPLAY_DIVERGE;
      expected_event.addr  = model[0].addr;
      slot.valid           = 1'b0;
      slot.restart         = 1'b0;
      slot.diverged        = 1'b1;
      replay_diverges++;
    end

    if (verify) begin
      for (int index = 0; index < model.size(); index++) begin
        if (!model[index].verified) begin
          model[index].verified = 1'b1;
          break;
        end
      end
    end

    if (allocate) begin
      model_entry_t entry;
      entry.load     = request.load;
      entry.size     = request.size;
      entry.addr     = request.addr;
      entry.data     = request.wdata;
      entry.verified = 1'b0;
      entry.issued   = 1'b0;
      entry.number   = next_number++;
      model.push_back(entry);
      compare_due.push_back(cycle + COMPARE_DELAY);
      if (request.load) load_in_buffer = 1'b1;
    end

    // Fence: drop the uncompared entries
    if (fence) begin
      while ((model.size() != 0) && !model[$].verified) begin
        void'(model.pop_back());
        dropped_entries++;
      end
      compare_due.delete();
      load_in_buffer = 1'b0;
      for (int index = 0; index < model.size(); index++) begin
        if (model[index].load) load_in_buffer = 1'b1;
      end
    end

    if (retire.valid) begin
      if (expect_fault) begin
        replay_faults++;
      end else if (commit_at_slot && !(grant_fire && expect_rd)) begin
        slot.valid    = 1'b0;
        slot.restart  = 1'b0;
        slot.diverged = 1'b0;
        slots_freed++;
      end
      pc_known = 1'b1;
      next_pc  = retire.next_pc;
    end

    if (restore) slot.diverged = 1'b0;
    if (restore && slot.valid) begin
      slot.restart  = 1'b1;
      slot.replayed = 1'b0;
    end

    if (clear) begin
      slot.valid    = 1'b0;
      slot.restart  = 1'b0;
      slot.diverged = 1'b0;
      pc_known      = 1'b0;
    end

    if (mismatch_now) begin
      latched = 1'b1;
    end

    // A mismatch, a random software reset or a replay fault, which holds the
    // pair until software resets it, starts the fence next cycle
    if ((phase == CTRL_RUN) && (latched || expect_fault || ($urandom_range(0, 1999) == 0))) begin
      phase          = CTRL_FENCE;
      rollback_drain = latched && !expect_fault;
      fences++;
    end
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    errors                  = 0;
    stores_done             = 0;
    store_errors            = 0;
    loads_done              = 0;
    load_errors             = 0;
    full_cycles             = 0;
    fences                  = 0;
    dropped_entries         = 0;
    dropped_loads           = 0;
    stores_behind_drops     = 0;
    load_exokay             = 0;
    allow_behind_load       = 1'b0;
    next_number             = 0;
    load_out                = 1'b0;
    load_in_buffer          = 1'b0;
    latched                 = 1'b0;
    expected_load_rsp       = '0;
    slot.valid              = 1'b0;
    pc_known                = 1'b0;
    next_pc                 = '0;
    load_retire_cycle       = -1;
    slots_freed             = 0;
    restores                = 0;
    replay_answers          = 0;
    replay_error_answers    = 0;
    replay_diverges         = 0;
    replay_faults           = 0;
    rollback_drain          = 1'b0;
    replay_due              = 1'b0;
    restore                 = 1'b0;
    slot.restart            = 1'b0;
    slot.replayed           = 1'b0;
    slot.diverged           = 1'b0;
    expected_event          = '0;
    phase                   = CTRL_RUN;
    force_load_behind_store = 1'b0;

    cfg                     = '0;
    cfg.device_base         = DEVICE_BASE_RESET;
    cfg.device_mask         = DEVICE_MASK_RESET;
    run                     = 1'b0;
    fence                   = 1'b0;
    clear                   = 1'b0;
    request                 = '0;
    verify                  = 1'b0;
    retire                  = '0;
    wr_ready                = 1'b0;
    wr_rsp                  = '0;
    grant                   = 1'b0;
    rd_rsp                  = '0;
    cycle                   = 0;

    repeat (3) @(negedge clk);
    rst_n               = 1'b1;

    // Fence with a verified device load waiting behind a store's response
    alloc_percent       = 100;
    write_ready_percent = 100;
    write_latency_max   = 40;
    load_percent        = 0;
    mismatch_permille   = 0;
    for (int unsigned round = 0; round < 20; round++) begin
      force_load_behind_store = 1'b1;
      while (!(load_in_buffer && (model.size() >= 2) && model[$].verified && (write_replies.size() != 0))) begin
        step();
        if (phase != CTRL_RUN) break;
      end
      force_load_behind_store = 1'b0;
      alloc_percent = 0;
      if (phase == CTRL_RUN) phase = CTRL_FENCE;
      while (phase != CTRL_RUN) step();
      alloc_percent = 100;
    end
    if (dropped_loads < 10) fail($sformatf("only %0d loads dropped behind a store", dropped_loads));

    // Stores behind an unissued device load at the fence. This breaks the
    // core contract on purpose, so the checker rules that enforce it are off.
    // The load must be dropped and the stores behind it written.
    $assertoff(0, u_dut.u_checker.a_request_behind_load);
    $assertoff(0, u_dut.u_checker.a_load_youngest);
    stores_behind_drops = 0;
    for (int unsigned round = 0; round < 20; round++) begin
      int unsigned count;
      force_load_behind_store = 1'b1;
      allow_behind_load       = 1'b1;
      count                   = 0;
      while (!store_behind_load() && (count < 200)) begin
        step();
        count++;
        if (phase != CTRL_RUN) break;
      end
      force_load_behind_store = 1'b0;
      allow_behind_load       = 1'b0;
      alloc_percent           = 0;
      if (phase == CTRL_RUN) phase = CTRL_FENCE;
      while (phase != CTRL_RUN) step();
      alloc_percent = 100;
    end
    $asserton(0, u_dut.u_checker.a_request_behind_load);
    $asserton(0, u_dut.u_checker.a_load_youngest);
    if (stores_behind_drops < 10)
      fail($sformatf("only %0d stores written behind dropped loads", stores_behind_drops));

    // Random phases
    new_phase();
    for (int unsigned count = 0; count < CYCLES; count++) begin
      if ((count % 1000) == 0) new_phase();
      step();
    end

    // Let everything finish
    alloc_percent       = 0;
    mismatch_permille   = 0;
    write_ready_percent = 100;
    repeat (200) step();
    if (model.size() != 0 || busy) fail($sformatf("%0d entries left after the run", model.size()));

    if ((stores_done < 2000) || (store_errors < 50) || (loads_done < 200) || (load_errors < 20)
        || (load_exokay < 5)) begin
      fail("weak run: too few stores, loads or bus errors");
    end
    if ((full_cycles < 500) || (fences < 20) || (dropped_entries < 20) || (slots_freed < 100)) begin
      fail("weak run: too few full cycles, fences, dropped entries or freed replay slots");
    end
    $display("stores %0d (errors %0d), loads %0d (errors %0d), full cycles %0d", stores_done,
             store_errors, loads_done, load_errors, full_cycles);
    $display("fences %0d, dropped %0d entries and %0d loads, replay slots freed %0d", fences,
             dropped_entries, dropped_loads, slots_freed);
    $display("%0d stores written behind dropped loads, %0d EXOKAY load answers",
             stores_behind_drops, load_exokay);
    $display("%0d restores, %0d loads answered from the replay slot (%0d with an error), %0d diverged, %0d replay faults",
             restores, replay_answers, replay_error_answers, replay_diverges, replay_faults);
    if (ROLLBACK_EN && ((restores < 50) || (replay_answers < 20) || (replay_error_answers < 2)
                        || (replay_diverges < 2) || (replay_faults < 2))) begin
      fail("weak run: too few restores, replayed loads, divergences or replay faults");
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule

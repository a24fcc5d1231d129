// ============================================================================
// mln_pair_tb.sv : pair tests with two core models and a bus model
// ============================================================================

module mln_pair_tb;
  import mln_pkg::*;
  import mln_pair_tb_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned READ_LATENCY = 20;
  localparam int unsigned MAX_PASSES = 8;
  localparam longint unsigned NEVER = 64'hFFFF_FFFF_FFFF_FFFF;

  // ==========================================================================
  // Clock, reset, watchdog
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  longint unsigned cycle = 0;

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
  // Core models and fault injection on the shadow
  // ==========================================================================

  typedef enum int {
    FAULT_NONE,
    FAULT_RETIRE,
    FAULT_DATA,
    FAULT_FETCH
  } fault_kind_e;

  mln_core_out_t main_out;
  mln_core_out_t shadow_model_out;
  mln_core_out_t shadow_out;
  int unsigned   main_index;
  int unsigned   main_record;
  int unsigned   main_local;
  int unsigned   shadow_index;
  int unsigned   shadow_record;
  int unsigned   shadow_local;

  fault_kind_e   fault_kind;
  int unsigned   fault_instr;
  int unsigned   fault_record;
  int unsigned   fault_cycle;
  logic          fault_hit;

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
    shadow_out = shadow_model_out;
    fault_hit  = 1'b0;
    if (pair_core[ROLE_SHADOW].rst_n) begin
      unique case (fault_kind)
        FAULT_RETIRE: begin
          if ((shadow_index == fault_instr) && (shadow_record == fault_record)
              && shadow_model_out.retire.valid) begin
            shadow_out.retire.rd_value[0] = ~shadow_model_out.retire.rd_value[0];
            fault_hit = 1'b1;
          end
        end
        FAULT_DATA: begin
          if ((shadow_index == fault_instr) && shadow_model_out.data_req.valid) begin
            shadow_out.data_req.wdata[5] = ~shadow_model_out.data_req.wdata[5];
            fault_hit = 1'b1;
          end
        end
        FAULT_FETCH: begin
          if (shadow_local == fault_cycle) begin
            shadow_out.fetch_req.valid = ~shadow_model_out.fetch_req.valid;
            fault_hit = 1'b1;
          end
        end
        default: ;
      endcase
    end
  end

  assign core_pair[ROLE_MAIN]   = main_out;
  assign core_pair[ROLE_SHADOW] = shadow_out;

  // ==========================================================================
  // Bus model
  // ==========================================================================

  typedef struct {
    longint unsigned due;
    mln_rd_rsp_t     beat;
  } timed_beat_t;

  typedef struct {
    longint unsigned due;
    logic [1:0]      resp;
  } timed_response_t;

  timed_beat_t     read_beats                   [         $];
  timed_response_t write_responses              [         $];
  int unsigned     write_ready_percent;
  int unsigned     write_latency_min;
  int unsigned     write_latency_max;
  int unsigned     grant_percent;
  int unsigned     device_reads;
  int unsigned     device_reads_in_pass         [MAX_PASSES];
  longint unsigned first_write_response = NEVER;
  int unsigned     write_responses_allowed = 32'hFFFF_FFFF;
  int unsigned     write_responses_sent;

  function automatic void schedule_read(input int unsigned source, input mln_rd_req_t request);
    timed_beat_t entry;
    int          position;
    int unsigned beats;
    beats = (source == RD_KIND_DEV) ? 1 : FILL_BEATS;
    for (int unsigned beat = 0; beat < beats; beat++) begin
      logic [ADDR_W-1:0] addr;
      entry.due        = cycle + 64'(READ_LATENCY + beat);
      entry.beat       = '0;
      entry.beat.valid = 1'b1;
      entry.beat.kind  = AXI_KIND_W'(source);
      entry.beat.last  = beat == beats - 1;
      entry.beat.resp  = AXI_RESP_OKAY;
      if (source == RD_KIND_DEV) begin
        entry.beat.data = device_beat(request.addr);
      end else begin
        addr = {request.addr[ADDR_W-1:6], 6'(request.addr[5:0] + 16 * beat)};
        entry.beat.data = {memory_word(addr + 8), memory_word(addr)};
      end
      position = read_beats.size();
      while ((position > 0) && (read_beats[position-1].due > entry.due)) position--;
      read_beats.insert(position, entry);
    end
  endfunction

  // Drive the bus inputs of a cycle at the falling edge, then grant what is
  // requested once the requests have settled.
  task automatic drive_bus();
    int unsigned candidates[$];
    timed_response_t response;

    rd_rsp = '0;
    if ((read_beats.size() != 0) && (read_beats[0].due <= cycle)) begin
      timed_beat_t entry;
      entry  = read_beats.pop_front();
      rd_rsp = entry.beat;
    end

    wr_rsp = '0;
    if ((write_responses.size() != 0) && (write_responses[0].due <= cycle)
        && (write_responses_sent < write_responses_allowed)) begin
      write_responses_sent++;
      response     = write_responses.pop_front();
      wr_rsp.valid = 1'b1;
      if (first_write_response == NEVER) first_write_response = cycle;
      wr_rsp.resp = response.resp;
    end

    wr_ready = $urandom_range(1, 100) <= write_ready_percent;
    grant    = '0;

    #1;
    for (int unsigned source = 0; source < RD_SRC_N; source++) begin
      if (rd_req[source].valid) candidates.push_back(source);
    end
    if ((candidates.size() != 0) && ($urandom_range(1, 100) <= grant_percent)) begin
      int unsigned source;
      source        = candidates[$urandom_range(0, candidates.size()-1)];
      grant[source] = 1'b1;
    end
  endtask

  // ==========================================================================
  // Monitors
  // ==========================================================================

  mln_seen_record_t              seen_records            [         $];
  mln_seen_store_t               seen_stores             [         $];
  mln_retire_t                   actual_trace            [         $];
  int unsigned                   actual_trace_pass       [         $];
  mln_wr_req_t                   actual_writes           [         $];
  int unsigned                   actual_write_pass       [         $];
  timed_response_t               response;

  longint unsigned               cutoff                  [MAX_PASSES];
  int unsigned                   pass;
  bit                            started;
  longint unsigned               run_start               [MAX_PASSES];
  longint unsigned               shadow_start            [MAX_PASSES];
  longint unsigned               fault_seen_cycle;
  int unsigned                   fault_pass;
  longint unsigned               mismatch_event_cycle;
  logic             [       7:0] mismatch_event_syndrome;
  int unsigned                   mismatch_events;
  int unsigned                   token_fence_events;
  longint unsigned               main_reset_fall;
  logic                          main_rst_q;
  logic                          shadow_rst_q;
  logic             [ADDR_W-1:0] pending_load_addr;
  mln_size_e                     pending_load_size;
  int unsigned                   errors;

  // Device loads and the records beside them
  int unsigned                   beside_loads;
  int unsigned                   beside_waits;
  int unsigned                   shadow_beside_waits;
  longint unsigned               beside_first;
  longint unsigned               shadow_beside_first;
  bit                            load_held;
  mln_data_req_t                 held_load;
  int unsigned                   load_accepts;
  longint unsigned               load_accept_cycle;
  int unsigned                   main_load_responses;
  int unsigned                   shadow_load_responses;
  longint unsigned               main_load_response_cycle;
  longint unsigned               shadow_load_response_cycle;
  logic             [ADDR_W-1:0] device_read_addr;
  int unsigned                   stores_ahead_of_load;
  bit                            early_load_request;

  task automatic fail(input string message);
    errors++;
    if (errors < 20) $error("cycle %0d: %s", cycle, message);
  endtask

  function automatic logic [XLEN-1:0] expected_load(input logic [ADDR_W-1:0] addr,
                                                    input mln_size_e size);
    logic [AXI_DATA_W-1:0] beat;
    logic [      XLEN-1:0] result;
    beat   = device_beat(addr);
    result = '0;
    for (int unsigned index = 0; index < (1 << size); index++) begin
      result[8*index+:8] = beat[8*(32'(addr[3:0])+index)+:8];
    end
    return result;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      // Passes begin when the main core leaves reset
      if (pair_core[ROLE_MAIN].rst_n && !main_rst_q) begin
        if (started) pass++;
        started         = 1'b1;
        run_start[pass] = cycle;
      end
      if (!pair_core[ROLE_MAIN].rst_n && main_rst_q) main_reset_fall = cycle;
      if (pair_core[ROLE_SHADOW].rst_n && !shadow_rst_q) shadow_start[pass] = cycle;
      main_rst_q   = pair_core[ROLE_MAIN].rst_n;
      shadow_rst_q = pair_core[ROLE_SHADOW].rst_n;

      // Stimulus the main core presented
      if (pair_core[ROLE_MAIN].rst_n) begin
        if (main_out.retire.valid) seen_records.push_back('{cycle, pass, main_out.retire});

        // Device load beside a final record
        if (main_out.retire.valid && main_out.data_req.valid && main_out.data_req.load) begin
          beside_loads++;
          if (!pair_core[ROLE_MAIN].data_ready) begin
            beside_waits++;
            if (beside_first == NEVER) beside_first = cycle;
          end
        end

        // Waiting load held unchanged, alone on the port
        if (load_held && ((main_out.data_req !== held_load) || main_out.retire.valid)) begin
          fail("waiting device load changed or presented beside a record");
        end
        load_held = main_out.data_req.valid && main_out.data_req.load
                  && !pair_core[ROLE_MAIN].data_ready;
        held_load = main_out.data_req;

        if (main_out.data_req.valid && pair_core[ROLE_MAIN].data_ready) begin
          if (main_out.data_req.load) begin
            pending_load_addr = main_out.data_req.addr;
            pending_load_size = main_out.data_req.size;
            load_accepts++;
            load_accept_cycle = cycle;
          end else begin
            mln_wr_req_t store;
            store.valid = 1'b1;
            store.device =
              in_device_region(main_out.data_req.addr, cfg.device_base, cfg.device_mask);
            store.size = main_out.data_req.size;
            store.addr = main_out.data_req.addr;
            store.data = main_out.data_req.wdata;
            seen_stores.push_back('{cycle, pass, store});
          end
        end
        if (pair_core[ROLE_MAIN].load_rsp.valid) begin
          logic [XLEN-1:0] load_expected;
          main_load_responses++;
          main_load_response_cycle = cycle;
          load_expected = expected_load(pending_load_addr, pending_load_size);
          if (pair_core[ROLE_MAIN].load_rsp.data !== load_expected) begin
            fail($sformatf(
                 "load data %h for %h", pair_core[ROLE_MAIN].load_rsp.data, pending_load_addr));
          end
        end
      end else begin
        load_held = 1'b0;
      end

      // Same load on the shadow side
      if (pair_core[ROLE_SHADOW].rst_n) begin
        if (shadow_out.retire.valid && shadow_out.data_req.valid && shadow_out.data_req.load
            && !pair_core[ROLE_SHADOW].data_ready) begin
          shadow_beside_waits++;
          if (shadow_beside_first == NEVER) shadow_beside_first = cycle;
        end
        if (pair_core[ROLE_SHADOW].load_rsp.valid) begin
          shadow_load_responses++;
          shadow_load_response_cycle = cycle;
        end
      end

      if (fault_hit && (fault_seen_cycle == NEVER)) begin
        fault_seen_cycle = cycle;
        fault_pass       = pass;
        cutoff[pass]     = cycle - 64'(SKEW_CYCLES);
      end

      // Outputs of the block
      if (trace.valid) begin
        actual_trace.push_back(trace);
        actual_trace_pass.push_back(pass);
      end
      if (wr_req.valid && wr_ready) begin
        actual_writes.push_back(wr_req);
        actual_write_pass.push_back(pass);
        response.due  = cycle + 64'($urandom_range(write_latency_min, write_latency_max));
        response.resp = AXI_RESP_OKAY;
        if ((write_responses.size() != 0) && (write_responses[$].due > response.due)) begin
          response.due = write_responses[$].due;
        end
        write_responses.push_back(response);
      end
      for (int unsigned source = 0; source < RD_SRC_N; source++) begin
        if (rd_req[source].valid && grant[source]) begin
          schedule_read(source, rd_req[source]);

          // The shadow output of cycle f is compared and latched in f+1
          if ((fault_seen_cycle != NEVER) && (pass == fault_pass) && (cycle > fault_seen_cycle)) begin
            fail($sformatf("read %0d granted after the mismatch latched", source));
          end
          if (source == RD_KIND_DEV) begin
            device_reads++;
            device_reads_in_pass[pass]++;
            device_read_addr = rd_req[source].addr;
          end
        end
      end
      if (rd_req[RD_KIND_DEV].valid && (write_responses_sent < stores_ahead_of_load)
          && !early_load_request) begin
        fail("device load requested before every older store was answered");
        early_load_request = 1'b1;
      end
      if (events[EVT_SRC_CTRL].valid) begin
        if (events[EVT_SRC_CTRL].kind == EVT_MISMATCH) begin
          mismatch_events++;
          mismatch_event_cycle    = cycle;
          mismatch_event_syndrome = events[EVT_SRC_CTRL].syndrome;
          fault_kind              = FAULT_NONE;
        end else if (events[EVT_SRC_CTRL].kind == EVT_TOKEN_FENCE) begin
          token_fence_events++;
        end else begin
          fail($sformatf("control event %s", events[EVT_SRC_CTRL].kind.name()));
        end
      end
      if (events[EVT_SRC_STORE].valid) fail("store or load error event without a bus error");
    end
    cycle <= cycle + 1;
  end

  // ==========================================================================
  // Expected streams from the main core's stimulus
  // ==========================================================================

  // Within a pass, everything the main core presented before the cutoff is
  // compared clean and accepted; records only as whole instructions.
  task automatic check_streams();
    mln_retire_t expected_trace[$];
    mln_wr_req_t expected_writes[$];
    mln_retire_t partial[$];

    for (int unsigned index = 0; index <= pass; index++) begin
      partial.delete();
      foreach (seen_records[position]) begin
        if ((seen_records[position].pass == index) && (seen_records[position].cycle < cutoff[index])) begin
          partial.push_back(seen_records[position].record);
          if (seen_records[position].record.last) begin
            while (partial.size() != 0) expected_trace.push_back(partial.pop_front());
          end
        end
      end
      foreach (seen_stores[position]) begin
        if ((seen_stores[position].pass == index) && (seen_stores[position].cycle < cutoff[index])) begin
          expected_writes.push_back(seen_stores[position].store);
        end
      end
    end

    if (actual_trace.size() != expected_trace.size()) begin
      fail($sformatf("%0d trace records, expected %0d", actual_trace.size(), expected_trace.size()
           ));
    end
    foreach (expected_trace[position]) begin
      if (position >= actual_trace.size()) break;
      if (actual_trace[position] !== expected_trace[position]) begin
        fail($sformatf(
             "trace record %0d: pc %h, expected pc %h",
             position,
             actual_trace[position].pc,
             expected_trace[position].pc
             ));
        break;
      end
    end

    if (actual_writes.size() != expected_writes.size()) begin
      fail($sformatf(
           "%0d stores on the bus, expected %0d", actual_writes.size(), expected_writes.size()));
    end
    foreach (expected_writes[position]) begin
      if (position >= actual_writes.size()) break;
      if (actual_writes[position] !== expected_writes[position]) begin
        fail($sformatf(
             "store %0d: %h at %h, expected %h at %h",
             position,
             actual_writes[position].data,
             actual_writes[position].addr,
             expected_writes[position].data,
             expected_writes[position].addr
             ));
        break;
      end
    end
    $display("trace %0d records, %0d stores, %0d device reads, %0d passes", actual_trace.size(),
             actual_writes.size(), device_reads, pass + 1);
  endtask

  // Trace and stores of a run without faults, from the program itself
  task automatic check_program();
    int unsigned position;
    int unsigned store_position;
    position       = 0;
    store_position = 0;
    foreach (instructions[index]) begin
      mln_instr_t instr;
      instr = instructions[index];
      for (int unsigned number = 0; number < instr.records; number++) begin
        logic [XLEN-1:0] value;
        bit              last;
        last  = number == instr.records - 1;
        value = (instr.kind == INSTR_LOAD) ? expected_load(instr.addr, instr.size)
                                           : instr.value[number];
        if (position >= actual_trace.size()) begin
          fail($sformatf("trace ends before record %0d of instruction %0d", number, index));
          return;
        end
        if ((actual_trace[position].pc !== instr.pc) || (actual_trace[position].last !== last)
            || (actual_trace[position].next_pc !== (last ? instr.pc + 4 : '0))
            || (last && (actual_trace[position].rd_value !== value))) begin
          fail($sformatf("trace record %0d: pc %h value %h, expected pc %h value %h", position,
                         actual_trace[position].pc, actual_trace[position].rd_value, instr.pc,
                         value));
        end
        position++;
      end
      if (instr.kind == INSTR_STORE) begin
        if (store_position >= actual_writes.size()) begin
          fail($sformatf("store of instruction %0d not written", index));
        end else if ((actual_writes[store_position].addr !== instr.addr)
                     || (actual_writes[store_position].size !== instr.size)
                     || (actual_writes[store_position].data !== instr.wdata)) begin
          fail($sformatf("write %0d at %h, expected the store of instruction %0d at %h",
                         store_position, actual_writes[store_position].addr, index, instr.addr));
        end
        store_position++;
      end
    end
    if (actual_trace.size() != position) begin
      fail($sformatf("%0d trace records, the program has %0d", actual_trace.size(), position));
    end
    if (actual_writes.size() != store_position) begin
      fail($sformatf("%0d writes, the program has %0d stores", actual_writes.size(),
                     store_position));
    end
  endtask

  // ==========================================================================
  // Programs
  // ==========================================================================

  int unsigned next_pc_slot;

  function automatic mln_instr_t make_instr(input mln_instr_kind_e kind, input int unsigned records,
                                            input int unsigned delay);
    mln_instr_t instr;
    instr.kind    = kind;
    instr.records = (kind == INSTR_ALU) ? records : 1;
    instr.delay   = delay;
    instr.pc      = RESET_PC + 64'(4 * next_pc_slot);
    instr.size    = mln_size_e'($urandom_range(0, 3));
    instr.addr    = {8'h00, 2'b00, 30'($urandom())};
    if ((kind == INSTR_LOAD) || $urandom_range(0, 3) == 0) instr.addr[39:30] = 10'b0000000001;
    instr.addr  = instr.addr & ~((ADDR_W'(1) << instr.size) - 1);
    instr.wdata = {$urandom(), $urandom()};
    foreach (instr.value[index]) instr.value[index] = {$urandom(), $urandom()};
    next_pc_slot++;
    return instr;
  endfunction

  task automatic random_program(input int unsigned length, input int unsigned load_percent);
    instructions.delete();
    for (int unsigned index = 0; index < length; index++) begin
      int unsigned choice;
      choice = $urandom_range(1, 100);
      if (choice <= load_percent) begin
        instructions.push_back(make_instr(INSTR_LOAD, 1, $urandom_range(0, 2)));
      end else if (choice <= load_percent + 30) begin
        instructions.push_back(make_instr(INSTR_STORE, 1, $urandom_range(0, 2)));
      end else begin
        instructions.push_back(make_instr(INSTR_ALU, $urandom_range(1, 4), $urandom_range(0, 3)));
      end
    end
  endtask

  // ==========================================================================
  // Test helpers
  // ==========================================================================

  task automatic arm_fault(input fault_kind_e kind, input int unsigned instr,
                           input int unsigned record, input int unsigned local_cycle);
    fault_kind       = kind;
    fault_instr      = instr;
    fault_record     = record;
    fault_cycle      = local_cycle;
    fault_seen_cycle = NEVER;
  endtask

  task automatic wait_cycles(input int unsigned count);
    repeat (count) begin
      @(negedge clk);
      drive_bus();
    end
  endtask

  task automatic wait_program_done(input int unsigned limit);
    int unsigned count;
    count = 0;
    while (!(pair_core[ROLE_MAIN].rst_n && (main_index >= instructions.size()))) begin
      wait_cycles(1);
      count++;
      if (count > limit) begin
        fail("instructions did not finish");
        return;
      end
    end
    wait_cycles(200);
  endtask

  task automatic wait_pass(input int unsigned target, input int unsigned limit);
    int unsigned count;
    count = 0;
    while (!(started && (pass >= target))) begin
      wait_cycles(1);
      count++;
      if (count > limit) begin
        fail($sformatf("pass %0d did not start", target));
        return;
      end
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  string       test_name;
  bit          clean_store_seen;
  int unsigned first_records_seen;
  int unsigned full_wait;
  int unsigned stores_taken;
  int unsigned load_index;
  int unsigned load_percent;
  int unsigned waited;

  initial begin
    errors               = 0;
    pass                 = 0;
    started              = 1'b0;
    next_pc_slot         = 0;
    device_reads         = 0;
    mismatch_events      = 0;
    token_fence_events   = 0;
    mismatch_event_cycle = NEVER;
    main_reset_fall      = NEVER;
    fault_seen_cycle     = NEVER;
    main_rst_q           = 1'b0;
    shadow_rst_q         = 1'b0;
    write_ready_percent  = 70;
    write_latency_min    = 3;
    write_latency_max    = 30;
    grant_percent        = 70;
    fault_kind           = FAULT_NONE;
    fetch_enabled        = 1'b1;

    beside_loads               = 0;
    beside_waits               = 0;
    shadow_beside_waits        = 0;
    beside_first               = NEVER;
    shadow_beside_first        = NEVER;
    load_held                  = 1'b0;
    load_accepts               = 0;
    load_accept_cycle          = NEVER;
    main_load_responses        = 0;
    shadow_load_responses      = 0;
    main_load_response_cycle   = NEVER;
    shadow_load_response_cycle = NEVER;
    device_read_addr           = '0;
    stores_ahead_of_load       = 0;
    early_load_request         = 1'b0;
    write_responses_sent       = 0;
    load_beside_record         = $test$plusargs("LOAD_BESIDE_RECORD");

    foreach (cutoff[index]) cutoff[index] = NEVER;
    foreach (device_reads_in_pass[index]) device_reads_in_pass[index] = 0;

    cfg                = '0;
    cfg.device_base    = DEVICE_BASE_RESET;
    cfg.device_mask    = DEVICE_MASK_RESET;
    cfg.weight         = {NUM_PAIRS{WEIGHT_RESET}};
    cfg.bucket_depth   = BUCKET_DEPTH_RESET;
    cfg.refill_period  = REFILL_PERIOD_RESET;
    cfg.retry_window   = RETRY_WINDOW_RESET;
    cfg.scrub_interval = SCRUB_INTERVAL_RESET;
    regs_ctrl          = '0;
    overdraw           = 1'b0;
    grant              = '0;
    rd_rsp             = '0;
    wr_ready           = 1'b0;
    wr_rsp             = '0;

    load_percent = 10;
    void'($value$plusargs("LOAD_PERCENT=%d", load_percent));
    void'($value$plusargs("WRITE_LATENCY_MAX=%d", write_latency_max));
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";

    unique case (test_name)
      "random": random_program(300, load_percent);
      "r1", "timing", "r4": begin
        fetch_enabled = test_name != "timing";
        for (int unsigned index = 0; index < 12; index++) begin
          instructions.push_back(make_instr(INSTR_ALU, 1, 0));
        end
        instructions.push_back(make_instr(INSTR_ALU, 4, 0));
        instructions.push_back(make_instr(INSTR_ALU, 1, 0));
        instructions.push_back(make_instr(INSTR_STORE, 1, 0));
        for (int unsigned index = 0; index < 12; index++) begin
          instructions.push_back(make_instr(index % 3 == 0 ? INSTR_STORE : INSTR_ALU, 2, 1));
        end
      end
      "r2": begin
        for (int unsigned index = 0; index < 8; index++) begin
          instructions.push_back(make_instr(INSTR_ALU, 1, 0));
        end
        instructions.push_back(make_instr(INSTR_STORE, 1, 0));
        instructions.push_back(make_instr(INSTR_LOAD, 1, 0));
        for (int unsigned index = 0; index < 8; index++) begin
          instructions.push_back(make_instr(INSTR_ALU, 2, 0));
        end
      end
      "fenced": random_program(200, 10);
      "store_full": begin
        for (int unsigned index = 0; index < 8; index++) begin
          instructions.push_back(make_instr(INSTR_ALU, 1, 0));
        end
        for (int unsigned index = 0; index < 12; index++) begin
          instructions.push_back(make_instr(INSTR_STORE, 1, 0));
        end
        for (int unsigned index = 0; index < 8; index++) begin
          instructions.push_back(make_instr(INSTR_ALU, 1, 0));
        end
      end
      "load_beside_record": begin
        load_beside_record = 1'b1;
        for (int unsigned index = 0; index < 4; index++) begin
          instructions.push_back(make_instr(INSTR_ALU, 1, 0));
        end
        for (int unsigned index = 0; index < SB_DEPTH; index++) begin
          instructions.push_back(make_instr(INSTR_STORE, 1, 0));
        end
        instructions.push_back(make_instr(INSTR_ALU, 2, 0));
        load_index = instructions.size();
        instructions.push_back(make_instr(INSTR_LOAD, 1, 0));
        for (int unsigned index = 0; index < 4; index++) begin
          instructions.push_back(make_instr(INSTR_ALU, 1, 0));
        end
      end
      default:  $fatal(1, "unknown test %s", test_name);
    endcase

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    unique case (test_name)
      // ----------------------------------------------------------------------
      "random": begin
        // Two passes cut by faults of a random kind, the third runs through
        for (int unsigned round = 0; round < 2; round++) begin
          int unsigned kind;
          int unsigned instr;
          wait_pass(round, 2000);
          kind  = $urandom_range(0, 2);
          instr = $urandom_range(20, instructions.size() - 20);
          unique case (kind)
            0: arm_fault(FAULT_RETIRE, instr, 0, 0);
            1: begin
              while ((instr + 1 < instructions.size()) && (instructions[instr].kind != INSTR_STORE))
              instr++;
              arm_fault(FAULT_DATA, instr, 0, 0);
            end
            default: arm_fault(FAULT_FETCH, 0, 0, $urandom_range(100, 600));
          endcase
          wait_pass(round + 1, 20000);
        end
        wait_program_done(50000);
        if (mismatch_events != 2)
          fail($sformatf("%0d mismatch events, expected 2", mismatch_events));
      end

      // ----------------------------------------------------------------------
      "r1": begin
        // Mismatch on a register write, then a clean store in the next cycle
        arm_fault(FAULT_RETIRE, 13, 0, 0);
        wait_pass(1, 4000);
        wait_program_done(20000);
        if (fault_seen_cycle == NEVER) fail("fault never reached the shadow");
        foreach (actual_writes[position]) begin
          if ((actual_write_pass[position] == 0) && (actual_writes[position].addr == instructions[14].addr)) begin
            fail("store after the mismatch left the block before the restart");
          end
        end
        clean_store_seen = 1'b0;
        foreach (seen_stores[position]) begin
          if ((seen_stores[position].pass == 0)
              && (seen_stores[position].store.addr == instructions[14].addr)) begin
            clean_store_seen = seen_stores[position].cycle == cutoff[0] + 1;
          end
        end
        if (!clean_store_seen) fail("store was not accepted right after the faulty record");
      end

      // ----------------------------------------------------------------------
      "r4": begin
        // Four-record instruction cut at its third record
        arm_fault(FAULT_RETIRE, 12, 2, 0);
        wait_pass(1, 4000);
        wait_program_done(20000);
        if (fault_seen_cycle == NEVER) fail("fault never reached the shadow");
        first_records_seen = 0;
        foreach (seen_records[position]) begin
          if ((seen_records[position].pass == 0) && (seen_records[position].record.pc == instructions[12].pc)
              && (seen_records[position].cycle < cutoff[0])) begin
            first_records_seen++;
          end
        end
        if (first_records_seen != 2)
          fail("cut instruction did not present two clean records first");
        foreach (actual_trace[position]) begin
          if ((actual_trace_pass[position] == 0) && (actual_trace[position].pc == instructions[12].pc)) begin
            fail("record of the cut instruction reached the trace before the restart");
          end
        end
      end

      // ----------------------------------------------------------------------
      "timing": begin
        longint unsigned fault_cycle_main;
        arm_fault(FAULT_RETIRE, 10, 0, 0);
        wait_pass(1, 4000);
        fault_cycle_main = fault_seen_cycle - 64'(SKEW_CYCLES);
        if (mismatch_event_cycle != fault_cycle_main + 4) begin
          fail($sformatf(
               "mismatch event %0d cycles after the main output",
               mismatch_event_cycle - fault_cycle_main
               ));
        end
        if (mismatch_event_syndrome != 8'h04)
          fail($sformatf("mismatch mask %h", mismatch_event_syndrome));
        if (main_reset_fall != fault_cycle_main + 4) begin
          fail($sformatf(
               "main core reset %0d cycles after its output", main_reset_fall - fault_cycle_main));
        end
        if (run_start[1] != fault_cycle_main + 22) begin
          fail($sformatf(
               "main core released %0d cycles after its output", run_start[1] - fault_cycle_main));
        end
        wait_cycles(4);
        if (shadow_start[1] != run_start[1] + 64'(SKEW_CYCLES))
          fail("shadow core not released two cycles after the main");
        $display("main output %0d, event %0d, reset %0d, released %0d, shadow released %0d",
                 fault_cycle_main, mismatch_event_cycle, main_reset_fall, run_start[1],
                 shadow_start[1]);
        wait_program_done(20000);
      end

      // ----------------------------------------------------------------------
      "r2": begin
        // A fetch mismatch while the device load waits for the store's response
        write_ready_percent = 100;
        write_latency_min   = 80;
        write_latency_max   = 80;
        while (!(main_out.data_req.valid && main_out.data_req.load && pair_core[ROLE_MAIN].data_ready)) begin
          wait_cycles(1);
        end
        arm_fault(FAULT_FETCH, 0, 0, main_local + 8);
        wait_pass(1, 4000);
        write_latency_min = 3;
        write_latency_max = 10;
        wait_program_done(20000);
        if (device_reads_in_pass[0] != 0) fail("device load left the block after the fence");
        if ((actual_write_pass.size() == 0) || (actual_write_pass[0] != 0)
            || (actual_writes[0].addr != instructions[8].addr)) begin
          fail("store ahead of the load did not leave before the restart");
        end
        if (device_reads_in_pass[1] != 1) fail("device load not read once after the restart");
        if (first_write_response >= run_start[1])
          fail("cores released before the store was answered");
        if (fault_seen_cycle == NEVER) fail("fault never reached the shadow");
      end

      // ----------------------------------------------------------------------
      "store_full": begin
        // Write responses held, so eight stores fill the buffer and the ninth
        // waits. The shadow's copy of the waiting store then differs.
        write_ready_percent = 100;
        write_latency_min   = 300;
        write_latency_max   = 300;
        full_wait           = 0;
        while (full_wait < 4) begin
          wait_cycles(1);
          if (pair_core[ROLE_MAIN].rst_n && main_out.data_req.valid
              && !pair_core[ROLE_MAIN].data_ready) begin
            full_wait++;
          end else begin
            full_wait = 0;
          end
        end
        stores_taken = 0;
        foreach (seen_stores[position]) stores_taken += int'(seen_stores[position].pass == 0);
        if ((stores_taken != 8) || (main_index != 16)) begin
          fail($sformatf("store %0d waits after %0d stores were taken, expected store 16 after 8",
                         main_index, stores_taken));
        end
        foreach (seen_records[position]) begin
          if (seen_records[position].record.pc == instructions[main_index].pc) begin
            fail("record of the waiting store presented before the store was taken");
          end
        end
        arm_fault(FAULT_DATA, main_index, 0, 0);
        wait_pass(1, 4000);
        write_latency_min = 3;
        write_latency_max = 10;
        wait_program_done(20000);
        if (fault_seen_cycle == NEVER) fail("fault never reached the shadow");
        if ((mismatch_events != 1) || (mismatch_event_syndrome != 8'h02)) begin
          fail($sformatf("%0d mismatch events, mask %h, expected one on the data channel",
                         mismatch_events, mismatch_event_syndrome));
        end
        stores_taken = 0;
        foreach (actual_write_pass[position]) begin
          stores_taken += int'(actual_write_pass[position] == 0);
        end
        if (stores_taken != 8) begin
          fail($sformatf("%0d stores written in the first pass", stores_taken));
        end
      end

      // ----------------------------------------------------------------------
      "fenced": begin
        longint unsigned fenced_at;
        wait_cycles(400);
        overdraw  = 1'b1;
        cutoff[0] = cycle - 64'(SKEW_CYCLES);
        wait_cycles(1);
        overdraw = 1'b0;
        while (status.state != PAIR_FENCED) wait_cycles(1);
        fenced_at = cycle;
        for (int unsigned index = 0; index < 300; index++) begin
          wait_cycles(1);
          if (status.state != PAIR_FENCED) fail("pair left FENCED by itself");
          if (pair_core[ROLE_MAIN].rst_n || pair_core[ROLE_SHADOW].rst_n)
            fail("core out of reset while fenced");
          if (rd_req[0].valid || rd_req[1].valid || rd_req[2].valid || wr_req.valid)
            fail("bus request while fenced");
        end
        if (token_fence_events != 1) fail("no token fence event");

        // Software reset with HOLD, then release
        regs_ctrl.reset_req = 1'b1;
        regs_ctrl.hold      = 1'b1;
        wait_cycles(1);
        regs_ctrl.reset_req = 1'b0;
        wait_cycles(100);
        if ((status.state != PAIR_RESET) || pair_core[ROLE_MAIN].rst_n)
          fail("HOLD did not keep the cores in reset");
        regs_ctrl.hold = 1'b0;
        wait_pass(1, 100);
        wait_program_done(50000);
        $display("fenced at cycle %0d", fenced_at);
      end

      // ----------------------------------------------------------------------
      "load_beside_record": begin
        // Eight stores fill the buffer behind held write responses, and the
        // load waits beside the final record of the instruction before it.
        write_ready_percent     = 100;
        write_responses_allowed = 0;
        stores_ahead_of_load    = SB_DEPTH;
        waited                  = 0;
        while ((beside_waits == 0) && (waited < 2000)) begin
          wait_cycles(1);
          waited++;
        end
        if (beside_waits == 0) fail("device load never waited beside a final record");
        wait_cycles(40);
        if (actual_writes.size() != SB_DEPTH) begin
          fail($sformatf("%0d stores written while the load waited, expected %0d",
                         actual_writes.size(), SB_DEPTH));
        end
        if (load_accepts != 0) fail("device load accepted while the store buffer was full");
        if ((beside_waits != 0) && ((shadow_beside_waits != beside_waits)
            || (shadow_beside_first != beside_first + 64'(SKEW_CYCLES)))) begin
          fail($sformatf("shadow load waited beside its record in cycle %0d, main in %0d",
                         shadow_beside_first, beside_first));
        end

        // One write response frees one entry, and the load must take it
        write_responses_allowed = 1;
        wait_cycles(40);
        if (load_accepts != 1) fail("device load not accepted after an entry was freed");
        else if (load_accept_cycle < first_write_response)
          fail("device load accepted before an entry was freed");
        if (device_reads != 0) fail("device load read before the older stores were answered");

        write_responses_allowed = 32'hFFFF_FFFF;
        wait_program_done(5000);
        if (device_reads != 1) fail($sformatf("%0d device reads, expected 1", device_reads));
        else if (device_read_addr !== instructions[load_index].addr)
          fail($sformatf("device read at %h, expected %h", device_read_addr,
                         instructions[load_index].addr));
        if (main_load_responses != 1)
          fail($sformatf("%0d load responses to the main core", main_load_responses));
        if ((shadow_load_responses != 1)
            || (shadow_load_response_cycle != main_load_response_cycle + 64'(SKEW_CYCLES))) begin
          fail($sformatf("%0d load responses to the shadow core, the last in cycle %0d",
                         shadow_load_responses, shadow_load_response_cycle));
        end
        if ((mismatch_events != 0) || (pass != 0))
          fail($sformatf("%0d mismatch events in %0d passes", mismatch_events, pass + 1));
        check_program();
        $display("load beside the record in cycle %0d, accepted in %0d, first write response %0d",
                 beside_first, load_accept_cycle, first_write_response);
      end
      default: ;
    endcase

    if (load_beside_record)
      $display("%0d device loads beside a final record, %0d of them waiting", beside_loads,
               beside_waits);
    check_streams();
    if (main_index < instructions.size()) fail("last pass did not finish the instructions");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule

// ============================================================================
// mln_tb_core.sv : core model replaying a commit log
// ============================================================================

module mln_tb_core
  import mln_pkg::*;
  import mln_tb_pkg::*;
#(
    parameter int unsigned PAIR = 0,
    parameter int unsigned ROLE = ROLE_MAIN
) (
    input  logic          clk_i,
    input  mln_core_in_t  core_i,
    output mln_core_out_t core_o
);

  localparam int unsigned FETCH_WINDOW = 12;
  localparam int unsigned NOISE_W = ($bits(mln_core_out_t) + 31) / 32 * 32;

  // ==========================================================================
  // State
  // ==========================================================================

  mln_tb_program         program_q;
  mln_tb_rng             rng;
  int unsigned           fetch_index;
  int unsigned           answered;
  int unsigned           retire_index;
  int unsigned           retire_part_index;
  bit                    trap_armed;
  int unsigned           trap_index;
  int unsigned           pending_fetches   [           $];
  bit                    load_issued;
  bit                    load_answered;
  bit                    stopped;
  bit                    in_reset = 1'b1;
  string                 who;

  // Restore words are kept aside until the final one
  bit             [63:0] restore_held      [GOLDEN_WORDS];
  bit                    restore_seen      [GOLDEN_WORDS];
  bit                    restore_done;
  bit             [63:0] restore_values    [GOLDEN_WORDS];

  // Registered outputs; a store record waits for data_ready
  mln_fetch_req_t        fetch_req_q;
  mln_data_req_t         data_req_q;
  mln_retire_t           retire_q;
  logic                  retire_on_ready_q;

  // Idle payloads and the shadow's flip of this cycle
  mln_tb_rng             noise_rng;
  mln_core_out_t         noise_q;
  mln_tb_flip_t          flip_q;

  initial begin
    who               = $sformatf("core %0d.%0d", PAIR, ROLE);
    fetch_req_q       = '0;
    data_req_q        = '0;
    retire_q          = '0;
    retire_on_ready_q = 1'b0;
    noise_q           = '0;
    flip_q            = output_flip(0, '0, '0);
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  // Every valid drops as soon as rst_n falls, and the first fetch is offered
  // in the first cycle with rst_n high.
  always_comb begin
    core_o = '0;
    if (core_i.rst_n === 1'b1) begin
      core_o.fetch_req = fetch_req_q;
      core_o.data_req  = data_req_q;
      core_o.retire    = retire_q;
      if (retire_on_ready_q) begin
        core_o.retire.valid = retire_q.valid & (core_i.data_ready === 1'b1);
      end
    end

    // Every field of a channel whose valid is low carries noise
    if (idle_noise[PAIR]) begin
      if (core_o.fetch_req.valid !== 1'b1) core_o.fetch_req = {1'b0, noise_q.fetch_req.addr};
      if (core_o.data_req.valid !== 1'b1) begin
        core_o.data_req       = noise_q.data_req;
        core_o.data_req.valid = 1'b0;
      end
      if (core_o.retire.valid !== 1'b1) begin
        core_o.retire       = noise_q.retire;
        core_o.retire.valid = 1'b0;
      end
    end

    if (ROLE == ROLE_SHADOW) begin
      if (flip_q.payload_flip[CHANNEL_FETCH]) core_o.fetch_req.addr[6] ^= 1'b1;
      if (flip_q.payload_flip[CHANNEL_DATA]) core_o.data_req.addr[3] ^= 1'b1;
      if (flip_q.payload_flip[CHANNEL_RETIRE]) core_o.retire.pc[2] ^= 1'b1;
      if (core_i.rst_n === 1'b1) begin
        if (flip_q.valid_flip[CHANNEL_FETCH]) core_o.fetch_req.valid ^= 1'b1;
        if (flip_q.valid_flip[CHANNEL_DATA]) core_o.data_req.valid ^= 1'b1;
        if (flip_q.valid_flip[CHANNEL_RETIRE]) core_o.retire.valid ^= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic bit device_load_at(int unsigned index);
    return program_q.is_device_load(index, device_base, device_mask);
  endfunction

  function automatic mln_retire_t record_of(int unsigned index);
    if (trap_armed && index == trap_index) return trap_record(PAIR, program_q.records[index].pc);
    return retire_part(program_q.records[index], retire_part_index);
  endfunction

  // The next device load may go out beside the final record of any
  // instruction but a store, once the load has been fetched and answered
  function automatic bit load_beside_at(int unsigned index);
    if (retire_part_index + 1 < record_count(program_q.records[index])) return 1'b0;
    if (index + 1 >= answered || (trap_armed && index + 1 == trap_index)) return 1'b0;
    return device_load_at(index + 1);
  endfunction

  function automatic mln_data_req_t data_of(int unsigned index);
    return data_req_of(program_q.records[index]);
  endfunction

  function automatic void stop(string reason);
    stopped = 1'b1;
    core_stopped[PAIR][ROLE] = 1'b1;
    $display("%0t %s stopped at record %0d: %s", $time, who, retire_index, reason);
  endfunction

  function automatic bit input_known();
    return !$isunknown(
        {
          core_i.fetch_ready,
          core_i.fetch_rsp.valid,
          core_i.data_ready,
          core_i.load_rsp.valid,
          core_i.restore.valid,
          core_i.irq_defer
        }
    );
  endfunction

  // Register state after the first count instructions, from the log
  function automatic void check_restore(int unsigned count);
    bit [63:0] expected[GOLDEN_WORDS];
    for (int k = 0; k < GOLDEN_WORDS; k++) expected[k] = '0;
    for (int unsigned i = 0; i < count && i < program_q.size(); i++) begin
      mln_tb_commit_t rec;
      rec = program_q.records[i];
      if (rec.rd_file == RD_X) expected[int'(RESTORE_X_BASE)+rec.rd_index] = rec.rd_value;
      if (rec.rd_file == RD_F) expected[int'(RESTORE_F_BASE)+rec.rd_index] = rec.rd_value;
      for (int unsigned k = 0; k < rec.csr_count && k < RECORDS_MAX; k++) begin
        expected[int'(RESTORE_CSR_BASE)+int'(rec.csr_slot[k])] = rec.csr_value[k];
      end
    end
    // Next PC of the last committed instruction, or the boot address
    expected[RESTORE_PC] = (count == 0) ? program_q.records[0].pc :
                                          program_q.records[count-1].next_pc;
    expected[RESTORE_COUNT] = 64'(count);
    for (int k = 0; k < GOLDEN_WORDS; k++) begin
      if (restore_values[k] !== expected[k]) begin
        fail($sformatf(
             "%s: restored word %0d is %h, log gives %h after %0d instructions",
             who,
             k,
             restore_values[k],
             expected[k],
             count
             ));
      end
    end
  endfunction

  // ==========================================================================
  // Reset and restart
  // ==========================================================================

  task automatic drop_state();
    pending_fetches.delete();
    retire_part_index        = 0;
    trap_armed               = 1'b0;
    load_issued              = 1'b0;
    load_answered            = 1'b0;
    stopped                  = 1'b0;
    core_stopped[PAIR][ROLE] = 1'b0;
  endtask

  // Start point for the next release, prepared while rst_n is low
  task automatic arm_start();
    int unsigned start;
    program_q = pair_program[PAIR];
    rng       = new(core_seed[PAIR]);
    start     = 0;
    if (program_q != null && restore_done) begin
      start = int'(restore_values[RESTORE_COUNT]);
      if (start > program_q.size()) begin
        fail($sformatf("%s: restored count %0d beyond the log (%0d)", who, start, program_q.size()
             ));
        start = program_q.size();
      end
    end
    fetch_index               = start;
    answered                  = start;
    retire_index              = start;
    core_retired[PAIR][ROLE]  = start;
    core_finished[PAIR][ROLE] = (program_q == null) || (start >= program_q.size());
  endtask

  task automatic take_restore();
    int unsigned target;
    if (core_i.restore.valid !== 1'b1) return;
    target = 32'(core_i.restore.target);
    if (target >= GOLDEN_WORDS) begin
      fail($sformatf("%s: restore target %0d out of range", who, target));
      return;
    end
    restore_held[target] = core_i.restore.value;
    restore_seen[target] = 1'b1;
    if (core_i.restore.last === 1'b1) begin
      for (int k = 0; k < GOLDEN_WORDS; k++) begin
        if (!restore_seen[k]) fail($sformatf("%s: restore ended without word %0d", who, k));
        restore_values[k] = restore_held[k];
        restore_seen[k]   = 1'b0;
      end
      restore_done = 1'b1;
    end
  endtask

  // ==========================================================================
  // Cycle
  // ==========================================================================

  always @(posedge clk_i) begin
    mln_fetch_req_t next_fetch;
    mln_data_req_t  next_data;
    mln_retire_t    next_retire;
    logic           next_on_ready;
    bit             beside;

    beside        = 1'b0;
    next_fetch    = '0;
    next_data     = '0;
    next_retire   = '0;
    next_on_ready = 1'b0;

    // The first edge of the run counts as reset, as the design may only
    // then leave a random start state.
    if (core_i.rst_n !== 1'b1 || cycle == 0) begin
      // ---------------------------------------------------------------------
      // In reset
      // ---------------------------------------------------------------------
      if (cycle > 0 && (core_i.fetch_rsp.valid === 1'b1 || core_i.load_rsp.valid === 1'b1)) begin
        fail($sformatf("%s: response delivered while rst_n is low", who));
      end
      if (!in_reset) begin
        in_reset     = 1'b1;
        restore_done = 1'b0;
        for (int k = 0; k < GOLDEN_WORDS; k++) restore_seen[k] = 1'b0;
      end
      drop_state();
      if (cycle > 0) take_restore();
      arm_start();
      if (program_q != null && fetch_index < program_q.size()) begin
        next_fetch.valid = 1'b1;
        next_fetch.addr  = {program_q.records[fetch_index].pc[ADDR_W-1:3], 3'b000};
      end
    end else begin
      bit retired;
      bit data_taken;

      if (in_reset) begin
        in_reset = 1'b0;
        if (restore_done && program_q != null) check_restore(retire_index);
        restore_done = 1'b0;

        // Next planned fault, armed once the pair runs again. Its record
        // counts from the restore point unless it is absolute.
        if (ROLE == ROLE_SHADOW && !shadow_fault[PAIR].armed && fault_plan[PAIR].size() > 0) begin
          shadow_fault[PAIR] = fault_plan[PAIR].pop_front();
          if (!shadow_fault[PAIR].absolute) shadow_fault[PAIR].record += retire_index;
        end
      end

      if (!input_known()) fail($sformatf("%s: unknown input while out of reset", who));
      if (core_i.restore.valid === 1'b1)
        fail($sformatf("%s: restore word while rst_n is high", who));

      // ---------------------------------------------------------------------
      // Fetch request and response
      // ---------------------------------------------------------------------
      if (fetch_req_q.valid && core_i.fetch_ready === 1'b1) begin
        pending_fetches.push_back(fetch_index);
        if (ROLE == ROLE_MAIN) core_fetch_addr[PAIR] = fetch_req_q.addr;
        fetch_index++;
      end

      if (core_i.fetch_rsp.valid === 1'b1) begin
        if (pending_fetches.size() == 0) begin
          fail($sformatf("%s: fetch response without a request", who));
        end else begin
          int unsigned           index;
          mln_tb_commit_t        rec;
          bit             [31:0] word;
          index = pending_fetches.pop_front();
          rec   = program_q.records[index];
          word  = rec.pc[2] ? core_i.fetch_rsp.data[63:32] : core_i.fetch_rsp.data[31:0];
          if (!stopped && core_i.fetch_rsp.error === 1'b1 && fetch_error_trap[PAIR]) begin
            // Trap: one final record at the failing PC once it is the oldest
            if (!trap_armed) begin
              trap_armed = 1'b1;
              trap_index = index;
              answered   = index + 1;
            end
          end else if (!stopped && core_i.fetch_rsp.error === 1'b1) begin
            if (!fetch_error_ok[PAIR]) begin
              fail($sformatf("%s: fetch error at pc %h", who, rec.pc));
            end
            stop($sformatf("fetch error at pc %h", rec.pc));
          end else if (!stopped && !trap_armed) begin
            if (word !== rec.insn) begin
              fail($sformatf("%s: pc %h fetched %h, log has %h", who, rec.pc, word, rec.insn));
            end
            if (core_i.fetch_rsp.data !== memory.read_image({rec.pc[ADDR_W-1:3], 3'b000})) begin
              fail($sformatf(
                   "%s: fetch of %h returned %h, image holds %h",
                   who,
                   rec.pc,
                   core_i.fetch_rsp.data,
                   memory.read_image(
                       {rec.pc[ADDR_W-1:3], 3'b000}
                   )
                   ));
            end
            answered = index + 1;
          end
        end
      end

      // ---------------------------------------------------------------------
      // Retire, store and device load
      // ---------------------------------------------------------------------
      data_taken = data_req_q.valid && core_i.data_ready === 1'b1;
      retired    = retire_q.valid && (!retire_on_ready_q || core_i.data_ready === 1'b1);

      if (core_i.load_rsp.valid === 1'b1) begin
        if (!load_issued || load_answered) begin
          fail($sformatf("%s: load response without a load", who));
        end else begin
          mln_tb_commit_t rec;
          rec = program_q.records[retire_index];
          load_answered = 1'b1;
          if (core_i.load_rsp.error === 1'b1) begin
            if (!load_error_ok[PAIR]) fail($sformatf("%s: load error at %h", who, rec.mem_addr));
            stop($sformatf("load error at %h", rec.mem_addr));
          end else if (rec.mem == MEM_LOAD && core_i.load_rsp.data !== (rec.mem_data & size_mask(
                  rec.mem_size
              ))) begin
            fail($sformatf(
                 "%s: load of %h returned %h, log has %h",
                 who,
                 rec.mem_addr,
                 core_i.load_rsp.data,
                 rec.mem_data
                 ));
          end
        end
      end

      if (retired && trap_armed && retire_index == trap_index) begin
        stop($sformatf("trap at pc %h after a fetch error", program_q.records[retire_index].pc));
      end else if (retired && !retire_q.last) begin
        retire_part_index++;
      end else if (retired) begin
        retire_index++;
        retire_part_index = 0;
        load_issued = 1'b0;
        load_answered = 1'b0;
        core_retired[PAIR][ROLE] = retire_index;
        if (retire_index == program_q.size()) core_finished[PAIR][ROLE] = 1'b1;
      end

      // Taken after the retire above, as a load presented beside the older
      // record can be accepted in the cycle that record retires.
      if (data_taken && data_req_q.load) load_issued = 1'b1;

      // ---------------------------------------------------------------------
      // Next outputs
      // ---------------------------------------------------------------------
      // A request that was not accepted stays as it is
      if (fetch_req_q.valid && core_i.fetch_ready !== 1'b1) begin
        next_fetch = fetch_req_q;
      end else if (!stopped && !trap_armed && program_q != null && fetch_index < program_q.size() &&
                   fetch_index < retire_index + FETCH_WINDOW && !rng.chance(
              core_gap_percent
          )) begin
        next_fetch.valid = 1'b1;
        next_fetch.addr  = {program_q.records[fetch_index].pc[ADDR_W-1:3], 3'b000};
      end

      // A waiting store keeps its record. A waiting load may have had the
      // older record beside it, which retired regardless of data_ready.
      if (data_req_q.valid && !data_taken) begin
        next_data = data_req_q;
        if (retire_on_ready_q) begin
          next_retire   = retire_q;
          next_on_ready = 1'b1;
        end
      end else if (!stopped && program_q != null && retire_index < answered && !rng.chance(
              core_gap_percent
          )) begin
        if (trap_armed && retire_index == trap_index) begin
          next_retire = record_of(retire_index);
        end else if (program_q.is_store(retire_index)) begin
          next_data     = data_of(retire_index);
          next_retire   = record_of(retire_index);
          next_on_ready = 1'b1;
        end else if (device_load_at(retire_index)) begin
          if (!load_issued) begin
            next_data = data_of(retire_index);
          end else if (load_answered) begin
            next_retire = record_of(retire_index);
            beside      = load_beside_record[PAIR] && load_beside_at(retire_index);
          end
        end else begin
          next_retire = record_of(retire_index);
          beside      = load_beside_record[PAIR] && load_beside_at(retire_index);
        end
        if (beside) next_data = data_of(retire_index + 1);
      end
    end

    // -----------------------------------------------------------------------
    // Shadow fault hook
    // -----------------------------------------------------------------------
    // A fault on a record fires on the first output of its channel that
    // belongs to that record or a younger one, so that it always changes a
    // valid output and is seen by the comparator.
    if (ROLE == ROLE_SHADOW && shadow_fault[PAIR].armed && core_i.rst_n === 1'b1) begin
      mln_tb_fault_t fault;
      bit            hit;
      fault = shadow_fault[PAIR];
      if (!fault.on_record) hit = cycle + 1 == fault.cycle;
      else if (fault_is_fetch(fault.field)) hit = next_fetch.valid && fetch_index >= fault.record;
      else if (fault_is_data(fault.field)) hit = next_data.valid && retire_index + beside >= fault.record;
      else begin
        hit = next_retire.valid && (retire_index > fault.record ||
                                    (retire_index == fault.record && retire_part_index >= fault.part));
      end
      if (hit) begin
        case (fault.field)
          FAULT_FETCH_ADDR:     next_fetch.addr ^= fault.mask[ADDR_W-1:0];
          FAULT_DATA_ADDR:      next_data.addr ^= fault.mask[ADDR_W-1:0];
          FAULT_DATA_WDATA:     next_data.wdata ^= fault.mask;
          FAULT_RETIRE_PC:      next_retire.pc ^= fault.mask;
          FAULT_RETIRE_NEXT_PC: next_retire.next_pc ^= fault.mask;
          FAULT_RETIRE_VALUE:   next_retire.rd_value ^= fault.mask;
          FAULT_RETIRE_DROP:    next_retire.valid = 1'b0;
          default:              ;
        endcase
        shadow_fault[PAIR].armed = 1'b0;
        shadow_fault[PAIR].fired = 1'b1;
        faults_fired[PAIR]++;
        fault_fields_fired[fault.field]++;
      end
    end

    fetch_req_q       <= next_fetch;
    data_req_q        <= next_data;
    retire_q          <= next_retire;
    retire_on_ready_q <= next_on_ready;
  end

  // ==========================================================================
  // Idle payloads and output flips
  // ==========================================================================

  // A generator of its own per core, so that the main and shadow payloads
  // differ and the replayed program stream is not disturbed
  always @(posedge clk_i) begin
    mln_tb_flip_t next_flip;

    if (idle_noise[PAIR]) begin
      logic [NOISE_W-1:0] bits;
      if (noise_rng == null) noise_rng = new(core_seed[PAIR] ^ (64'h6E6F_6973_6500_0000 + 64'(ROLE)));
      for (int k = 0; k < NOISE_W; k += 32) bits[k+:32] = noise_rng.next();
      noise_q <= bits[$bits(mln_core_out_t)-1:0];
    end

    // Flips of the cycle that starts at this edge, in time order; a flip
    // queued for a cycle already past is dropped
    next_flip = output_flip(cycle + 1, '0, '0);
    if (ROLE == ROLE_SHADOW) begin
      while (shadow_flips[PAIR].size() > 0 && shadow_flips[PAIR][0].cycle <= cycle + 1) begin
        if (shadow_flips[PAIR][0].cycle == cycle + 1) begin
          next_flip.valid_flip |= shadow_flips[PAIR][0].valid_flip;
          next_flip.payload_flip |= shadow_flips[PAIR][0].payload_flip;
        end
        void'(shadow_flips[PAIR].pop_front());
      end
    end
    flip_q <= next_flip;
  end

endmodule

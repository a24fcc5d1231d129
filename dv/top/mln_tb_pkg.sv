// ============================================================================
// mln_tb_pkg.sv : top testbench types, programs and memory image
// ============================================================================

package mln_tb_pkg;
  import mln_pkg::*;

  // ==========================================================================
  // Check failures
  // ==========================================================================

  int unsigned error_count;

  // Every check failure goes through here, so the test can tell PASS
  function automatic void fail(string message);
    error_count++;
    $error("%s", message);
  endfunction

  function automatic bit read_line(int fd, output string line);
    return $fgets(line, fd) > 0;
  endfunction

  // ==========================================================================
  // Commit records
  // ==========================================================================

  typedef enum int {
    RD_NONE = 0,
    RD_X    = 1,
    RD_F    = 2
  } mln_tb_rd_e;

  typedef enum int {
    MEM_NONE       = 0,
    MEM_LOAD       = 1,
    MEM_STORE      = 2,
    MEM_LOAD_BLIND = 3
  } mln_tb_mem_e;

  typedef struct {
    bit [63:0]   pc;
    bit [31:0]   insn;
    bit [63:0]   next_pc;
    mln_tb_rd_e  rd_file;
    int unsigned rd_index;
    bit [63:0]   rd_value;
    mln_tb_mem_e mem;
    bit [39:0]   mem_addr;
    int unsigned mem_size;
    bit [63:0]   mem_data;
    int unsigned csr_count;
    bit [3:0]    csr_slot [4];
    bit [63:0]   csr_value[4];
  } mln_tb_commit_t;

  // Maximum records of one instruction, one per CSR write
  localparam int unsigned RECORDS_MAX = 4;

  // mcause of an instruction access fault
  localparam bit [63:0] MCAUSE_FETCH_FAULT = 64'd1;
  localparam int unsigned MCAUSE_SLOT = 3;

  // ==========================================================================
  // Random numbers
  // ==========================================================================

  // Own generator, so that every simulator draws the same sequence
  class mln_tb_rng;
    bit [63:0] state;

    function new(bit [63:0] seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == '0) state = 64'h1;
    endfunction

    function bit [31:0] next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state[47:16];
    endfunction

    function int unsigned below(int unsigned limit);
      if (limit == 0) return 0;
      return next() % limit;
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      return low + below(high - low + 1);
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

  // ==========================================================================
  // Program: one commit log
  // ==========================================================================

  class mln_tb_program;
    string          name;
    mln_tb_commit_t records     [$];
    int unsigned    store_count;

    function new(string name);
      this.name = name;
    endfunction

    function bit load(string path);
      int             fd;
      string          line;
      mln_tb_commit_t rec;
      int unsigned    rd_file;
      int unsigned    mem;
      int             fields;

      fd = $fopen(path, "r");
      if (fd == 0) begin
        fail($sformatf("cannot open commit log %s", path));
        return 0;
      end
      records.delete();
      store_count = 0;
      while (read_line(
          fd, line
      )) begin
        if (line.len() < 2 || line[0] == "#") continue;
        fields = $sscanf(
            line,
            "%h %h %h %h %h %h %h %h %h %h",
            rec.pc,
            rec.insn,
            rec.next_pc,
            rd_file,
            rec.rd_index,
            rec.rd_value,
            mem,
            rec.mem_addr,
            rec.mem_size,
            rec.mem_data
        );
        if (fields != 10) begin
          fail($sformatf("%s: bad commit line %0d: %s", path, records.size() + 1, line));
          $fclose(fd);
          return 0;
        end
        rec.rd_file = mln_tb_rd_e'(rd_file);
        rec.mem     = mln_tb_mem_e'(mem);
        if (rec.mem == MEM_STORE) store_count++;
        records.push_back(rec);
      end
      $fclose(fd);
      if (records.size() == 0) begin
        fail($sformatf("commit log %s is empty", path));
        return 0;
      end
      return 1;
    endfunction

    function int unsigned size();
      return records.size();
    endfunction

    function bit is_store(int unsigned index);
      return records[index].mem == MEM_STORE;
    endfunction

    function bit is_device_load(int unsigned index, bit [ADDR_W-1:0] base, bit [ADDR_W-1:0] mask);
      return (records[index].mem == MEM_LOAD || records[index].mem == MEM_LOAD_BLIND) &&
             in_device_region(records[index].mem_addr, base, mask);
    endfunction
  endclass

  // ==========================================================================
  // Memory image of the L2
  // ==========================================================================

  class mln_tb_memory;
    bit [63:0] image[bit [36:0]];
    bit [63:0] words[bit [36:0]];

    // Hex file of 64-bit little-endian words with word addresses
    function bit load_hex(string path);
      int           fd;
      string        line;
      bit    [63:0] value;
      bit    [63:0] address;
      int           start;

      fd = $fopen(path, "r");
      if (fd == 0) begin
        fail($sformatf("cannot open image %s", path));
        return 0;
      end
      address = '0;
      while (read_line(
          fd, line
      )) begin
        if (line.len() == 0) continue;
        if (line[0] == "@") begin
          void'($sscanf(line, "@%h", address));
          continue;
        end
        // Word by word, as the count $sscanf returns at the end of a line
        // differs between simulators
        start = 0;
        for (int i = 0; i <= line.len(); i++) begin
          if (i == line.len() || line[i] inside {" ", "\t", "\n", "\r"}) begin
            if (i > start && $sscanf(line.substr(start, i - 1), "%h", value) == 1) begin
              image[address[36:0]] = value;
              words[address[36:0]] = value;
              address++;
            end
            start = i + 1;
          end
        end
      end
      $fclose(fd);
      return 1;
    endfunction

    // Back to the loaded image, as after a reset of the L2
    function void reload();
      words = image;
    endfunction

    function bit [63:0] read_image(bit [ADDR_W-1:0] addr);
      if (image.exists(addr[39:3])) return image[addr[39:3]];
      return '0;
    endfunction

    function bit [63:0] read64(bit [ADDR_W-1:0] addr);
      if (words.exists(addr[39:3])) return words[addr[39:3]];
      return '0;
    endfunction

    function bit [127:0] read128(bit [ADDR_W-1:0] addr);
      bit [ADDR_W-1:0] base;
      base = {addr[39:4], 4'h0};
      return {read64(base + 8), read64(base)};
    endfunction

    function void write128(bit [ADDR_W-1:0] addr, bit [127:0] data, bit [15:0] strb);
      bit [ADDR_W-1:0] base;
      bit [      63:0] word;
      base = {addr[39:4], 4'h0};
      for (int half = 0; half < 2; half++) begin
        word = read64(base + 8 * half);
        for (int b = 0; b < 8; b++) begin
          if (strb[8*half+b]) word[8*b+:8] = data[64*half+8*b+:8];
        end
        words[37'((base+ADDR_W'(8*half))>>3)] = word;
      end
    endfunction
  endclass

  // ==========================================================================
  // Shadow fault hooks
  // ==========================================================================

  typedef enum int {
    FAULT_FETCH_ADDR,
    FAULT_DATA_ADDR,
    FAULT_DATA_WDATA,
    FAULT_RETIRE_PC,
    FAULT_RETIRE_NEXT_PC,
    FAULT_RETIRE_VALUE,
    FAULT_RETIRE_DROP
  } mln_tb_fault_e;

  typedef struct {
    bit              armed;
    mln_tb_fault_e   field;
    bit              on_record;
    longint unsigned cycle;
    int unsigned     record;
    int unsigned     part;
    bit              absolute;
    bit [63:0]       mask;
    bit              fired;
  } mln_tb_fault_t;

  function automatic mln_tb_fault_t fault_on_record(mln_tb_fault_e field, int unsigned record,
                                                    bit [63:0] mask);
    mln_tb_fault_t fault;
    fault.armed     = 1'b1;
    fault.field     = field;
    fault.on_record = 1'b1;
    fault.cycle     = 0;
    fault.record    = record;
    fault.part      = 0;
    fault.absolute  = 1'b0;
    fault.mask      = mask;
    fault.fired     = 1'b0;
    return fault;
  endfunction

  function automatic mln_tb_fault_t fault_in_cycle(mln_tb_fault_e field, longint unsigned when,
                                                   bit [63:0] mask);
    mln_tb_fault_t fault;
    fault           = fault_on_record(field, 0, mask);
    fault.on_record = 1'b0;
    fault.cycle     = when;
    return fault;
  endfunction

  function automatic bit fault_is_fetch(mln_tb_fault_e field);
    return field == FAULT_FETCH_ADDR;
  endfunction

  function automatic bit fault_is_data(mln_tb_fault_e field);
    return field inside {FAULT_DATA_ADDR, FAULT_DATA_WDATA};
  endfunction

  // ==========================================================================
  // Output flips and idle payloads
  // ==========================================================================

  // Channel bits, in the order of the mismatch event's channel mask
  localparam int unsigned CHANNEL_FETCH  = 0;
  localparam int unsigned CHANNEL_DATA   = 1;
  localparam int unsigned CHANNEL_RETIRE = 2;

  // A change to the shadow core's outputs in one cycle only, made after the
  // model has computed them, so that the model itself runs on unchanged. A
  // valid bit is inverted only while the core is out of reset.
  typedef struct {
    longint unsigned cycle;
    bit [2:0]        valid_flip;
    bit [2:0]        payload_flip;
  } mln_tb_flip_t;

  function automatic mln_tb_flip_t output_flip(longint unsigned when, bit [2:0] valid_flip,
                                               bit [2:0] payload_flip);
    mln_tb_flip_t flip;
    flip.cycle        = when;
    flip.valid_flip   = valid_flip;
    flip.payload_flip = payload_flip;
    return flip;
  endfunction

  // ==========================================================================
  // Restart after a rollback
  // ==========================================================================

  // Cycles of one mismatch and its restart. The figure is the shadow
  // release less the mismatching main output, less the DRAIN cycles in which
  // the pair had an AXI read or write outstanding (bus_wait) or only a
  // verified store waiting for AW or W (store_wait).
  typedef struct {
    int unsigned     pair;
    longint unsigned mismatch;
    longint unsigned fence;
    longint unsigned restore_first;
    longint unsigned main_release;
    longint unsigned shadow_release;
    int unsigned     bus_wait;
    int unsigned     store_wait;
    int unsigned     figure;
  } mln_tb_restart_t;

  // ==========================================================================
  // AXI transactions seen by the L2
  // ==========================================================================

  typedef struct {
    longint unsigned cycle;
    mln_axi_ax_t     ar;
  } mln_tb_read_t;

  typedef struct {
    longint unsigned cycle;
    mln_axi_ax_t     aw;
    bit [127:0]      data;
    bit [15:0]       strb;
  } mln_tb_write_t;

  // Error response for transfers matching id and address under their masks;
  // count 0 keeps the rule for every match
  typedef struct {
    bit [AXI_ID_W-1:0] id;
    bit [AXI_ID_W-1:0] id_mask;
    bit [ADDR_W-1:0]   addr;
    bit [ADDR_W-1:0]   addr_mask;
    int unsigned       beat;
    bit [1:0]          resp;
    int unsigned       count;
  } mln_tb_error_rule_t;

  typedef class mln_tb_pair_ref;

  // ==========================================================================
  // Shared testbench state
  // ==========================================================================

  // verilog_format: off
  mln_tb_memory       memory;
  mln_tb_program      pair_program[NUM_PAIRS];
  bit [63:0]          core_seed[NUM_PAIRS];
  int unsigned        core_gap_percent;
  longint unsigned    cycle;

  // Reference copy of the device region registers
  bit [ADDR_W-1:0]    device_base        = DEVICE_BASE_RESET;
  bit [ADDR_W-1:0]    device_mask        = DEVICE_MASK_RESET;

  mln_tb_pair_ref     pair_ref[NUM_PAIRS];
  longint unsigned    last_trace_cycle;
  bit                 fatal_ok[NUM_PAIRS];

  // Core model state for the tests
  int unsigned        core_retired[NUM_PAIRS][NUM_ROLES];
  bit                 core_finished[NUM_PAIRS][NUM_ROLES];
  bit                 core_stopped[NUM_PAIRS][NUM_ROLES];
  bit [ADDR_W-1:0]    core_fetch_addr[NUM_PAIRS];
  bit                 fetch_error_ok[NUM_PAIRS];
  bit                 load_error_ok[NUM_PAIRS];
  mln_tb_fault_t      shadow_fault[NUM_PAIRS];
  bit                 fetch_error_trap[NUM_PAIRS];
  bit                 load_beside_record[NUM_PAIRS];
  bit [63:0]          trap_vector[NUM_PAIRS];
  mln_tb_fault_t      fault_plan[NUM_PAIRS][$];
  mln_tb_flip_t       shadow_flips[NUM_PAIRS][$];

  // Random payload on every channel whose valid is low, on both cores
  bit                 idle_noise[NUM_PAIRS];
  int unsigned        faults_fired[NUM_PAIRS];
  int unsigned        fault_fields_fired[mln_tb_fault_e];

  // Restart figures of the rollback build
  mln_tb_restart_t    restart_log[$];
  int unsigned        restart_worst;
  int unsigned        restart_worst_issued;

  // L2 settings and transaction logs
  int unsigned        l2_read_latency    = 20;
  int unsigned        l2_ar_ready_pct    = 100;
  int unsigned        l2_aw_ready_pct    = 100;
  int unsigned        l2_w_ready_pct     = 100;
  int unsigned        l2_r_gap_pct       = 0;
  int unsigned        l2_b_gap_pct       = 0;
  int unsigned        l2_b_delay_max     = 4;
  int unsigned        l2_read_error_pct  = 0;
  int unsigned        l2_write_error_pct = 0;
  // verilog_format: on

  // Extra read latency of up to l2_read_extra_max cycles per read. ARREADY
  // is held low while l2_ar_hold is set (taken at the next edge), and a new
  // AR is refused in its first cycle in l2_ar_refuse_pct of the offers,
  // then for up to l2_ar_stretch_max more cycles.
  // verilog_format: off
  int unsigned        l2_read_extra_max  = 0;
  bit                 l2_ar_hold;
  int unsigned        l2_ar_refuse_pct   = 0;
  int unsigned        l2_ar_stretch_max  = 0;
  bit [63:0]          l2_seed;
  mln_tb_error_rule_t l2_read_errors[$];
  mln_tb_error_rule_t l2_write_errors[$];
  longint unsigned    l2_b_hold_until[NUM_PAIRS];
  mln_tb_read_t       l2_read_log[$];
  mln_tb_write_t      l2_write_log[$];
  // verilog_format: on

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic bit [15:0] strobe_of(bit [ADDR_W-1:0] addr, int unsigned size);
    bit [15:0] ones;
    ones = 16'((32'd1 << size) - 1);
    return ones << addr[3:0];
  endfunction

  function automatic bit [2:0] axi_size_of(int unsigned size);
    case (size)
      1:       return 3'd0;
      2:       return 3'd1;
      4:       return 3'd2;
      default: return 3'd3;
    endcase
  endfunction

  function automatic mln_size_e size_code_of(int unsigned size);
    case (size)
      1:       return SIZE_1;
      2:       return SIZE_2;
      4:       return SIZE_4;
      default: return SIZE_8;
    endcase
  endfunction

  function automatic bit [63:0] size_mask(int unsigned size);
    return (size >= 8) ? '1 : ((64'd1 << (8 * size)) - 1);
  endfunction

  // An instruction sends one record per CSR write, and at least one
  function automatic int unsigned record_count(mln_tb_commit_t rec);
    return (rec.csr_count > 1) ? rec.csr_count : 1;
  endfunction

  // Record part of one logged instruction, as the core presents it. Only
  // the final record carries last, next_pc and the register write.
  function automatic mln_retire_t retire_part(mln_tb_commit_t rec, int unsigned part);
    mln_retire_t retire;
    bit          final_part;
    final_part     = part + 1 >= record_count(rec);
    retire         = '0;
    retire.valid   = 1'b1;
    retire.last    = final_part;
    retire.pc      = rec.pc;
    retire.next_pc = final_part ? rec.next_pc : '0;
    if (final_part && rec.rd_file != RD_NONE) begin
      retire.rd_valid = 1'b1;
      retire.rd_file  = (rec.rd_file == RD_F) ? REG_FILE_F : REG_FILE_X;
      retire.rd_index = 5'(rec.rd_index);
      retire.rd_value = rec.rd_value;
    end
    if (part < rec.csr_count) begin
      retire.csr_valid = 1'b1;
      retire.csr_slot  = rec.csr_slot[part];
      retire.csr_value = rec.csr_value[part];
    end
    return retire;
  endfunction

  function automatic mln_retire_t retire_of(mln_tb_commit_t rec);
    return retire_part(rec, record_count(rec) - 1);
  endfunction

  // Record a core in fetch-error trap mode commits at the failing PC
  function automatic mln_retire_t trap_record(int unsigned pair, bit [63:0] pc);
    mln_retire_t retire;
    retire           = '0;
    retire.valid     = 1'b1;
    retire.last      = 1'b1;
    retire.pc        = pc;
    retire.next_pc   = trap_vector[pair];
    retire.csr_valid = 1'b1;
    retire.csr_slot  = CSR_SLOT_W'(MCAUSE_SLOT);
    retire.csr_value = MCAUSE_FETCH_FAULT;
    return retire;
  endfunction

  // Store data sits in the byte lanes of addr[2:0]
  function automatic bit [63:0] store_lanes(mln_tb_commit_t rec);
    return (rec.mem_data & size_mask(rec.mem_size)) << (8 * rec.mem_addr[2:0]);
  endfunction

  function automatic mln_data_req_t data_req_of(mln_tb_commit_t rec);
    mln_data_req_t request;
    request       = '0;
    request.valid = 1'b1;
    request.load  = rec.mem != MEM_STORE;
    request.size  = size_code_of(rec.mem_size);
    request.addr  = rec.mem_addr;
    if (!request.load) request.wdata = store_lanes(rec);
    return request;
  endfunction

  // ==========================================================================
  // Reference model of one pair
  // ==========================================================================

  // Expected streams of one run of a program: the verified retire records,
  // the store writes and the device reads, all in program order.
  class mln_tb_pair_ref;
    int unsigned   pair;
    mln_tb_program program_h;
    bit            running;
    int unsigned   trace_index;
    int unsigned   trace_part;
    int unsigned   traps;
    int unsigned   store_list       [$];
    int unsigned   load_list        [$];
    int unsigned   stores_written;
    int unsigned   loads_read;
    int unsigned   store_records;
    int unsigned   load_records;
    int unsigned   releases;
    int unsigned   rollbacks;
    int unsigned   replays;
    int unsigned   first_fetches;
    bit            fetched_lines[bit     [ADDR_W-7:0]];

    // Device reads waiting for their look-back check, and the first answer
    // to each load of the run (record, address and size)
    longint unsigned read_cycles  [$];
    int unsigned     read_ordinals[$];
    bit [64:0]       load_answers [string];

    // Device load read before a rollback and not committed, which the
    // replay slot holds
    bit              replay_pending;
    bit              replay_replaced;
    int unsigned     replay_index;
    mln_axi_ax_t     replay_read;
    mln_axi_ax_t     last_read;

    function new(int unsigned pair);
      this.pair = pair;
    endfunction

    function void start_run(mln_tb_program program_h, int unsigned start, bit [ADDR_W-1:0] base,
                            bit [ADDR_W-1:0] mask);
      this.program_h = program_h;
      running        = program_h != null;
      trace_index    = start;
      trace_part     = 0;
      replay_pending = 1'b0;
      stores_written = 0;
      loads_read     = 0;
      store_records  = 0;
      load_records   = 0;
      store_list.delete();
      load_list.delete();
      read_cycles.delete();
      read_ordinals.delete();
      load_answers.delete();
      if (!running) return;
      for (int unsigned i = start; i < program_h.size(); i++) begin
        if (program_h.is_store(i)) store_list.push_back(i);
        if (program_h.is_device_load(i, base, mask)) load_list.push_back(i);
      end
    endfunction

    // Rollback: the run goes on from the restored retire count. Everything
    // committed was written, nothing younger was, and at most the device
    // load at the restore point was read, which the replay slot answers.
    function void resume_run(int unsigned count);
      rollbacks++;
      if (!running) begin
        fail($sformatf("pair %0d: restore of count %0d with no program running", pair, count));
        return;
      end
      if (count != trace_index) begin
        fail($sformatf(
             "pair %0d %s: restored retire count %0d, but %0d records were verified",
             pair,
             program_h.name,
             count,
             trace_index
             ));
      end
      if (trace_part != 0) begin
        fail($sformatf(
             "pair %0d %s: rollback with %0d records of instruction %0d on the verified stream",
             pair,
             program_h.name,
             trace_part,
             trace_index
             ));
        trace_part = 0;
      end
      if (stores_written != store_records) begin
        fail($sformatf(
             "pair %0d %s: rollback to %0d with %0d stores written and %0d committed",
             pair,
             program_h.name,
             count,
             stores_written,
             store_records
             ));
      end
      replay_replaced = 1'b0;
      if (loads_read == load_records + 1) begin
        replay_pending = 1'b1;
        replays++;
        replay_index   = load_list[load_records];
        replay_read    = last_read;
        if (load_list[load_records] != count) begin
          fail($sformatf(
               "pair %0d %s: uncommitted device load %0d read, but the restore point is %0d",
               pair,
               program_h.name,
               load_list[load_records],
               count
               ));
        end
      end else if (loads_read != load_records) begin
        fail($sformatf(
             "pair %0d %s: rollback to %0d with %0d device reads and %0d loads committed",
             pair,
             program_h.name,
             count,
             loads_read,
             load_records
             ));
      end
    endfunction

    // Block reset: the run is cut off and nothing is owed
    function void abandon();
      running = 1'b0;
    endfunction

    function void check_trace(mln_retire_t trace);
      mln_retire_t expected;
      if (!running) begin
        fail($sformatf("pair %0d: retire record %h with no program running", pair, trace.pc));
        return;
      end
      if (trace_index >= program_h.size()) begin
        fail($sformatf(
             "pair %0d: retire record beyond the end of %s, pc %h", pair, program_h.name, trace.pc
             ));
        return;
      end
      if (fetch_error_trap[pair] && trace_part == 0 &&
          trace === trap_record(pair, program_h.records[trace_index].pc)) begin
        $display("%0t pair %0d %s: trap record at %h", $time, pair, program_h.name, trace.pc);
        traps++;
        trace_index++;
        return;
      end
      expected = retire_part(program_h.records[trace_index], trace_part);
      if (trace !== expected) begin
        fail($sformatf(
             "pair %0d %s record %0d: got pc %h next %h rd %b/%0d/%0d=%h last %b csr %b, expected pc %h next %h rd %b/%0d/%0d=%h",
             pair,
             program_h.name,
             trace_index,
             trace.pc,
             trace.next_pc,
             trace.rd_valid,
             trace.rd_file,
             trace.rd_index,
             trace.rd_value,
             trace.last,
             trace.csr_valid,
             expected.pc,
             expected.next_pc,
             expected.rd_valid,
             expected.rd_file,
             expected.rd_index,
             expected.rd_value
             ));
      end
      if (!expected.last) begin
        trace_part++;
        return;
      end
      trace_part = 0;
      if (program_h.is_store(trace_index)) store_records++;
      if (load_records < load_list.size() && load_list[load_records] == trace_index) begin
        load_records++;
        replay_pending = 1'b0;
      end
      trace_index++;
    endfunction

    function void check_write(mln_tb_write_t write);
      mln_tb_commit_t                rec;
      bit             [  ADDR_W-1:0] addr;
      bit             [        63:0] lanes;
      bit             [       127:0] data;
      bit             [        15:0] strb;
      bit             [         2:0] size;
      bit             [         3:0] cache;
      bit             [AXI_ID_W-1:0] id;
      addr = write.aw.addr;
      if (!running || stores_written >= store_list.size()) begin
        fail($sformatf("pair %0d: unexpected store to %h data %h", pair, addr, write.data));
        return;
      end
      rec = program_h.records[store_list[stores_written]];
      lanes = store_lanes(rec);
      data = {lanes, lanes};
      strb = strobe_of(rec.mem_addr, rec.mem_size);
      size = axi_size_of(rec.mem_size);
      cache = in_device_region(addr, device_base, device_mask) ? AXI_CACHE_DEVICE :
          AXI_CACHE_NORMAL;
      id = {PAIR_W'(pair), AXI_KIND_W'(WR_KIND_STORE)};
      if (addr !== rec.mem_addr || write.aw.size !== size || write.strb !== strb ||
          write.data !== data) begin
        fail($sformatf(
             "pair %0d %s store %0d (pc %h): AW %h size %0d strb %h data %h, expected %h %0d %h %h",
             pair,
             program_h.name,
             stores_written,
             rec.pc,
             addr,
             write.aw.size,
             write.strb,
             write.data,
             rec.mem_addr,
             size,
             strb,
             data
             ));
      end
      if (write.aw.len != 0 || write.aw.burst != AXI_BURST_INCR || write.aw.prot != 3'b000 ||
          write.aw.id != id || write.aw.cache != cache) begin
        fail($sformatf(
             "pair %0d: store to %h with id %h len %0d burst %0d cache %b prot %b",
             pair,
             addr,
             write.aw.id,
             write.aw.len,
             write.aw.burst,
             write.aw.cache,
             write.aw.prot
             ));
      end
      stores_written++;
    endfunction

    function void check_device_read(mln_axi_ax_t ar);
      mln_tb_commit_t              rec;
      bit             [       2:0] size;
      int unsigned                 ordinal;
      ordinal = loads_read;

      // A replayed load whose record now differs from the read held in the
      // slot is read anew, and the old read is no longer owed. The new load
      // takes the slot until it commits.
      if (running && replay_pending && !replay_replaced) begin
        rec = program_h.records[replay_index];
        if (rec.mem_addr !== replay_read.addr || axi_size_of(rec.mem_size) !== replay_read.size) begin
          replay_replaced = 1'b1;
          ordinal         = loads_read - 1;
          loads_read--;
        end
      end
      if (!running || loads_read >= load_list.size()) begin
        fail($sformatf("pair %0d: unexpected device read of %h", pair, ar.addr));
        return;
      end
      last_read = ar;
      rec  = program_h.records[load_list[loads_read]];
      size = axi_size_of(rec.mem_size);
      if (ar.addr !== rec.mem_addr || ar.size !== size || ar.len != 0 ||
          ar.burst != AXI_BURST_INCR || ar.cache != AXI_CACHE_DEVICE || ar.prot != 3'b000) begin
        fail($sformatf(
             "pair %0d %s device load %0d (pc %h): AR %h size %0d len %0d burst %0d cache %b prot %b, expected %h size %0d",
             pair,
             program_h.name,
             loads_read,
             rec.pc,
             ar.addr,
             ar.size,
             ar.len,
             ar.burst,
             ar.cache,
             ar.prot,
             rec.mem_addr,
             size
             ));
      end
      read_cycles.push_back(cycle);
      read_ordinals.push_back(ordinal);
      loads_read++;
    endfunction

    // A device load issues only once every older instruction has committed,
    // so when its read is eight cycles old (the trace lags the commit by up
    // to five) every older load must show on the verified stream. A second
    // read of a load that is still uncommitted fails here.
    function void check_read_order();
      while (read_cycles.size() > 0 && read_cycles[0] + 8 <= cycle) begin
        int unsigned ordinal;
        void'(read_cycles.pop_front());
        ordinal = read_ordinals.pop_front();
        if (running && ordinal > load_records) begin
          fail($sformatf(
               "pair %0d %s: device read %0d with only %0d device loads committed",
               pair,
               program_h.name,
               ordinal,
               load_records
               ));
        end
      end
    endfunction

    // Every answer to one load record of a run carries the same error flag
    // and data, whether it came from the bus or the replay slot
    function void check_load_answer(int unsigned index, bit error, bit [63:0] data);
      bit    [64:0] answer;
      string        key;
      answer = {error, error ? 64'h0 : data};
      if (!running || index >= program_h.size()) return;
      key = $sformatf("%0d %h %0d", index, program_h.records[index].mem_addr,
                      program_h.records[index].mem_size);
      if (!load_answers.exists(key)) begin
        load_answers[key] = answer;
      end else if (load_answers[key] !== answer) begin
        fail($sformatf(
             "pair %0d %s: load %s answered with error %b data %h, first answer %b %h",
             pair,
             program_h.name,
             key,
             answer[64],
             answer[63:0],
             load_answers[key][64],
             load_answers[key][63:0]
             ));
      end
    endfunction

    function void check_fill(mln_axi_ax_t ar);
      bit [ADDR_W-7:0] line;
      bit              demand;
      bit              next;
      line   = ar.addr[ADDR_W-1:6];
      demand = fetched_lines.exists(line);
      next   = fetched_lines.exists(line - 1);
      if (ar.len != 8'd3 || ar.size != 3'd4 || ar.burst != AXI_BURST_WRAP ||
          ar.cache != AXI_CACHE_NORMAL || ar.prot != 3'b100 || ar.addr[4:0] != '0) begin
        fail($sformatf(
             "pair %0d: fill of %h with len %0d size %0d burst %0d cache %b prot %b",
             pair,
             ar.addr,
             ar.len,
             ar.size,
             ar.burst,
             ar.cache,
             ar.prot
             ));
      end
      if (in_device_region({line, 6'b0}, device_base, device_mask)) begin
        fail($sformatf("pair %0d: fill of %h in the device region", pair, ar.addr));
      end
      if (!demand && !next) begin
        fail($sformatf(
             "pair %0d: fill of %h, a line the core never fetched nor follows", pair, ar.addr));
      end else if (!demand && ar.addr[5]) begin
        fail($sformatf(
             "pair %0d: prefetch of %h does not start at the first half line", pair, ar.addr));
      end
    endfunction

    // A run cut off by a fence: every committed store was written, and at
    // most the one device load in flight was read without committing.
    function void end_run();
      if (!running) return;
      if (stores_written != store_records) begin
        fail($sformatf(
             "pair %0d: run ended with %0d stores written and %0d store records committed",
             pair,
             stores_written,
             store_records
             ));
      end
      if (loads_read != load_records && loads_read != load_records + 1) begin
        fail($sformatf(
             "pair %0d: run ended with %0d device reads and %0d device load records",
             pair,
             loads_read,
             load_records
             ));
      end
      running = 1'b0;
    endfunction

    function bit complete();
      return !running || (trace_index == program_h.size() && stores_written == store_list.size() &&
                          loads_read == load_list.size());
    endfunction

    function void check_complete();
      if (!running) return;
      if (trace_index != program_h.size()) begin
        fail($sformatf(
             "pair %0d %s: %0d of %0d records on the verified stream",
             pair,
             program_h.name,
             trace_index,
             program_h.size()
             ));
      end
      if (stores_written != store_list.size() || store_records != store_list.size()) begin
        fail($sformatf(
             "pair %0d %s: %0d stores written, %0d committed, %0d in the log",
             pair,
             program_h.name,
             stores_written,
             store_records,
             store_list.size()
             ));
      end
      if (loads_read != load_list.size() || load_records != load_list.size()) begin
        fail($sformatf(
             "pair %0d %s: %0d device reads, %0d committed, %0d in the log",
             pair,
             program_h.name,
             loads_read,
             load_records,
             load_list.size()
             ));
      end
    endfunction
  endclass

endpackage

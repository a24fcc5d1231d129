// ============================================================================
// tests_extra.svh : corner, review-row and target tests with their helpers
// ============================================================================

// ============================================================================
// Addresses and settings
// ============================================================================

// verilog_format: off
localparam logic [ADDR_W-1:0] CORNER_CODE_BASE     = 40'h00_9000_0000;
localparam logic [ADDR_W-1:0] CORNER_DATA_BASE     = 40'h00_9800_0000;
localparam logic [ADDR_W-1:0] CORNER_STORM_BASE    = 40'h00_A000_0000;
localparam logic [ADDR_W-1:0] CORNER_DEVICE_WORD   = 40'h00_4000_0200;
localparam logic [ADDR_W-1:0] CORNER_LINE_MASK     = 40'hFF_FFFF_FFC0;
localparam int unsigned       CORNER_SET_SPAN      = 8192;
localparam int unsigned       CORNER_LINE_BYTES    = 64;
localparam int unsigned       CORNER_FILL_SLOTS    = 2;
localparam int unsigned       CORNER_FULL_BUCKET   = 8;

// BUCKET with D = 8 and P = 65535, so that no refill lands inside a test
localparam logic [31:0]       CORNER_SLOW_REFILL   = 32'hFFFF_0008;

// Target figures
localparam int unsigned       CORNER_HIT_LATENCY   = 3;
localparam int unsigned       CORNER_CORRECTED_MAX = 32;
localparam int unsigned       CORNER_VICTIM_FILL   = 48;
localparam int unsigned       CORNER_VICTIM_SHARE  = 90;
// verilog_format: on

// ============================================================================
// Monitor records
// ============================================================================

typedef struct {
  int unsigned       pair;
  int unsigned       kind;
  mln_rd_class_e     cls;
  logic [ADDR_W-1:0] addr;
  longint unsigned   request;
  longint unsigned   issue;
  longint unsigned   last;
  bit                issued;
  bit                error;
  bit                withdrawn;
} corner_read_t;

typedef struct {
  longint unsigned   accept;
  longint unsigned   answer;
  logic [ADDR_W-1:0] addr;
  logic              error;
} corner_fetch_t;

typedef struct {
  longint unsigned   cycle;
  int unsigned       pair;
  logic              load;
  logic              error;
  logic [ADDR_W-1:0] addr;
} corner_access_t;

// Release of the main core, with the verified records seen up to then
typedef struct {
  longint unsigned released;
  int unsigned     traces;
} corner_run_t;

bit                    corner_monitor_on;
corner_read_t          corner_reads         [        $];
corner_read_t          corner_open          [NUM_PAIRS] [RD_SRC_N];
bit                    corner_open_valid    [NUM_PAIRS] [RD_SRC_N];
bit                    corner_request_prev  [NUM_PAIRS] [RD_SRC_N];
longint unsigned       corner_request_rise  [NUM_PAIRS] [RD_SRC_N];
longint unsigned       corner_first_rise    [NUM_PAIRS] [RD_SRC_N];
int unsigned           corner_probe_errors;
string                 corner_probe_notes   [        $];
int unsigned           corner_eight_windows;
longint unsigned       corner_eight_first;

corner_fetch_t         corner_fetch_wait    [NUM_PAIRS] [       $];
corner_fetch_t         corner_fetches       [NUM_PAIRS] [       $];
corner_access_t        corner_data_log      [NUM_PAIRS] [       $];
corner_access_t        corner_load_rsp      [NUM_PAIRS] [       $];
corner_access_t        corner_writes        [        $];
int unsigned           corner_trace_count   [NUM_PAIRS];
longint unsigned       corner_fence_cycle   [NUM_PAIRS];
longint unsigned       corner_release_cycle [NUM_PAIRS];
bit                    corner_main_run      [NUM_PAIRS];
corner_run_t           corner_runs          [NUM_PAIRS] [       $];
mln_core_out_t         corner_main_history  [NUM_PAIRS] [       2];
longint unsigned       corner_data_diverge  [NUM_PAIRS];
longint unsigned       corner_first_error   [NUM_PAIRS];
logic            [1:0] corner_ready_latch   [NUM_PAIRS];

function automatic void corner_clear_logs();
  corner_reads.delete();
  corner_writes.delete();
  corner_probe_notes.delete();
  corner_probe_errors  = 0;
  corner_eight_windows = 0;
  corner_eight_first   = 0;
  for (int p = 0; p < NUM_PAIRS; p++) begin
    corner_fetch_wait[p].delete();
    corner_fetches[p].delete();
    corner_data_log[p].delete();
    corner_load_rsp[p].delete();
    corner_trace_count[p] = 0;
    corner_runs[p].delete();
    corner_fence_cycle[p]   = 0;
    corner_release_cycle[p] = 0;
    corner_main_run[p]      = 1'b0;
    corner_data_diverge[p]  = 0;
    corner_ready_latch[p]   = 2'b11;
    corner_first_error[p]   = 0;
    for (int k = 0; k < RD_SRC_N; k++) begin
      corner_open_valid[p][k]   = 1'b0;
      corner_request_prev[p][k] = 1'b0;
      corner_request_rise[p][k] = 0;
      corner_first_rise[p][k]   = 0;
    end
  end
endfunction

// ============================================================================
// Probe of the per-pair read requests
// ============================================================================

// The request into the fill arbiter marks the start of a fill for the
// victim latency target, and its class tells an error refetch from a demand
// fill. It is the one internal signal the tests read apart from the arrays.
function automatic mln_rd_req_t [NUM_PAIRS-1:0][RD_SRC_N-1:0] corner_requests();
`ifdef MLN_TB_NO_BACKDOOR
  return '0;
`else
  return u_dut.pair_arb_rd_req;
`endif
endfunction

// ============================================================================
// Monitor
// ============================================================================

function automatic bit corner_channel_differs(mln_core_out_t main_out, mln_core_out_t shadow_out);
  if (main_out.data_req.valid !== shadow_out.data_req.valid) return 1'b1;
  return main_out.data_req.valid === 1'b1 && main_out.data_req !== shadow_out.data_req;
endfunction

function automatic void corner_probe_error(string note);
  corner_probe_errors++;
  if (corner_probe_notes.size() < 8)
    corner_probe_notes.push_back($sformatf("cycle %0d: %s", cycle, note));
endfunction

function automatic corner_read_t corner_new_read(int unsigned pair, int unsigned kind);
  corner_read_t read;
  read.pair      = pair;
  read.kind      = kind;
  read.cls       = RD_CLASS_DEMAND;
  read.addr      = '0;
  read.request   = cycle;
  read.issue     = 0;
  read.last      = 0;
  read.issued    = 1'b0;
  read.error     = 1'b0;
  read.withdrawn = 1'b0;
  return read;
endfunction

function automatic void corner_sample_reads();
  mln_rd_req_t [NUM_PAIRS-1:0][RD_SRC_N-1:0] requests;
  bit                                        all_recent;
  requests = corner_requests();

  // Request rises
  for (int p = 0; p < NUM_PAIRS; p++) begin
    for (int k = 0; k < RD_SRC_N; k++) begin
      bit valid;
      valid = requests[p][k].valid === 1'b1;
      if (valid && !corner_request_prev[p][k]) begin
        if (corner_open_valid[p][k]) begin
          if (corner_open[p][k].issued) begin
            corner_probe_error($sformatf("request %0d.%0d while its read is on", p, k));
          end else begin
            corner_open[p][k].withdrawn = 1'b1;
            corner_reads.push_back(corner_open[p][k]);
          end
        end
        corner_open[p][k]         = corner_new_read(p, k);
        corner_open[p][k].cls     = requests[p][k].cls;
        corner_open[p][k].addr    = requests[p][k].addr;
        corner_open_valid[p][k]   = 1'b1;
        corner_request_rise[p][k] = cycle;
        if (corner_first_rise[p][k] == 0) corner_first_rise[p][k] = cycle;
      end
      corner_request_prev[p][k] = valid;
    end
  end

  // Every fill slot of every pair rose within three cycles
  all_recent = 1'b1;
  for (int p = 0; p < NUM_PAIRS; p++) begin
    for (int k = 0; k < CORNER_FILL_SLOTS; k++) begin
      if (corner_request_rise[p][k] == 0 || corner_request_rise[p][k] + 3 < cycle) begin
        all_recent = 1'b0;
      end
    end
  end
  if (all_recent) begin
    if (corner_eight_windows == 0) corner_eight_first = cycle;
    corner_eight_windows++;
  end

  // Address handshake
  if (axi_ar.valid === 1'b1 && axi_ar_ready === 1'b1) begin
    int unsigned p;
    int unsigned k;
    bit          matched;
    p = axi_ar.id[AXI_ID_W-1:AXI_KIND_W];
    k = axi_ar.id[AXI_KIND_W-1:0];
    matched = corner_open_valid[p][k] && !corner_open[p][k].issued;
    if (matched && k != RD_KIND_DEV)
      matched = corner_same_line(corner_open[p][k].addr, axi_ar.addr);
    if (!matched) begin
      corner_probe_error($sformatf("AR %h with ID %h and no request", axi_ar.addr, axi_ar.id));
      corner_open[p][k]       = corner_new_read(p, k);
      corner_open_valid[p][k] = 1'b1;
    end
    corner_open[p][k].addr   = axi_ar.addr;
    corner_open[p][k].issue  = cycle;
    corner_open[p][k].issued = 1'b1;
  end

  // Read beats
  if (axi_r.valid === 1'b1 && axi_r_ready === 1'b1) begin
    int unsigned p;
    int unsigned k;
    p = axi_r.id[AXI_ID_W-1:AXI_KIND_W];
    k = axi_r.id[AXI_KIND_W-1:0];
    if (!corner_open_valid[p][k] || !corner_open[p][k].issued) begin
      corner_probe_error($sformatf("R beat with ID %h and no read", axi_r.id));
    end else begin
      if (axi_r.resp != AXI_RESP_OKAY) begin
        corner_open[p][k].error = 1'b1;
        if (corner_first_error[p] == 0) corner_first_error[p] = cycle;
      end
      if (axi_r.last === 1'b1) begin
        corner_open[p][k].last = cycle;
        corner_reads.push_back(corner_open[p][k]);
        corner_open_valid[p][k] = 1'b0;
      end
    end
  end
endfunction

function automatic void corner_sample_pair(int unsigned p);
  mln_core_in_t  main_in;
  mln_core_out_t main_out;
  bit            differs;
  main_in  = dcls_core[p][ROLE_MAIN];
  main_out = core_dcls[p][ROLE_MAIN];

  // Core reset edges, which drop every unanswered fetch
  if (main_in.rst_n !== 1'b1) begin
    if (corner_main_run[p]) corner_fence_cycle[p] = cycle;
    corner_main_run[p] = 1'b0;
    corner_fetch_wait[p].delete();
  end else if (!corner_main_run[p]) begin
    corner_main_run[p]      = 1'b1;
    corner_release_cycle[p] = cycle;
    corner_runs[p].push_back('{released: cycle, traces: corner_trace_count[p]});
  end

  // Fetch responses before the accepts of the same cycle
  if (main_in.fetch_rsp.valid === 1'b1) begin
    if (corner_fetch_wait[p].size() == 0) begin
      corner_probe_error($sformatf("pair %0d fetch response with no fetch waiting", p));
    end else begin
      corner_fetch_t fetch;
      fetch        = corner_fetch_wait[p].pop_front();
      fetch.answer = cycle;
      fetch.error  = main_in.fetch_rsp.error;
      corner_fetches[p].push_back(fetch);
    end
  end
  if (main_out.fetch_req.valid === 1'b1 && main_in.fetch_ready === 1'b1) begin
    corner_fetch_wait[p].push_back('{accept: cycle, answer: 0, addr: main_out.fetch_req.addr,
                                   error: 1'b0});
  end

  // Data port and device load responses
  if (main_out.data_req.valid === 1'b1 && main_in.data_ready === 1'b1) begin
    corner_data_log[p].push_back('{cycle: cycle, pair: p, load: main_out.data_req.load,
                                 error: 1'b0, addr: main_out.data_req.addr});
  end
  if (main_in.load_rsp.valid === 1'b1) begin
    corner_load_rsp[p].push_back('{cycle: cycle, pair: p, load: 1'b1,
                                 error: main_in.load_rsp.error, addr: '0});
  end

  // First data-channel difference between the shadow and the main core
  differs = corner_channel_differs(corner_main_history[p][1], core_dcls[p][ROLE_SHADOW]);
  if (main_in.rst_n === 1'b1 && corner_data_diverge[p] == 0 && differs) begin
    corner_data_diverge[p] = cycle;
  end
  if (corner_data_diverge[p] != 0 && cycle == corner_data_diverge[p] + 1) begin
    corner_ready_latch[p] = {main_in.fetch_ready, main_in.data_ready};
  end
  corner_main_history[p][1] = corner_main_history[p][0];
  corner_main_history[p][0] = main_out;

  if (dcls_trace[p].valid === 1'b1) corner_trace_count[p]++;
endfunction

always @(posedge clk) begin
  if (corner_monitor_on) begin
    if (rst_n !== 1'b1) begin
      for (int p = 0; p < NUM_PAIRS; p++) begin
        corner_fetch_wait[p].delete();
        corner_main_run[p] = 1'b0;
        for (int k = 0; k < RD_SRC_N; k++) begin
          corner_open_valid[p][k]   = 1'b0;
          corner_request_prev[p][k] = 1'b0;
          corner_request_rise[p][k] = 0;
        end
      end
    end else begin
      corner_sample_reads();
      for (int p = 0; p < NUM_PAIRS; p++) corner_sample_pair(p);
      if (axi_aw.valid === 1'b1 && axi_aw_ready === 1'b1) begin
        corner_writes.push_back('{cycle: cycle, pair: axi_aw.id[AXI_ID_W-1:AXI_KIND_W],
                                load: 1'b0, error: 1'b0, addr: axi_aw.addr});
      end
    end
  end
end

// ============================================================================
// Monitor queries
// ============================================================================

function automatic bit corner_same_line(logic [ADDR_W-1:0] left, logic [ADDR_W-1:0] right);
  return ((left ^ right) & CORNER_LINE_MASK) == '0;
endfunction

// Finished fills and device reads of a pair requested in [from, to)
function automatic int unsigned corner_count_reads(int unsigned pair, logic [ADDR_W-1:0] line,
                                                   longint unsigned from, longint unsigned to,
                                                   bit device = 1'b0);
  int unsigned count;
  count = 0;
  foreach (corner_reads[i]) begin
    corner_read_t read;
    read = corner_reads[i];
    if (read.pair != pair || !read.issued || read.request < from || read.request >= to) continue;
    if (device != (read.kind == RD_KIND_DEV)) continue;
    if (!device && !corner_same_line(read.addr, line)) continue;
    count++;
  end
  return count;
endfunction

function automatic int unsigned corner_count_writes(int unsigned pair, longint unsigned from,
                                                    longint unsigned to);
  int unsigned count;
  count = 0;
  foreach (corner_writes[i]) begin
    if (corner_writes[i].pair == pair && corner_writes[i].cycle >= from &&
        corner_writes[i].cycle < to) begin
      count++;
    end
  end
  return count;
endfunction

// ============================================================================
// Array backdoor
// ============================================================================

function automatic logic [TAG_ENTRY_W-1:0] corner_tag_entry(int pair, int way, int set);
`ifdef MLN_TB_NO_BACKDOOR
  return '0;
`else
  case ({
    pair[1:0], way[1:0]
  })
    4'd0:    return u_dut.g_pair[0].u_pair.u_icache.g_way[0].u_tag_ram.backdoor_read(set);
    4'd1:    return u_dut.g_pair[0].u_pair.u_icache.g_way[1].u_tag_ram.backdoor_read(set);
    4'd2:    return u_dut.g_pair[0].u_pair.u_icache.g_way[2].u_tag_ram.backdoor_read(set);
    4'd3:    return u_dut.g_pair[0].u_pair.u_icache.g_way[3].u_tag_ram.backdoor_read(set);
    4'd4:    return u_dut.g_pair[1].u_pair.u_icache.g_way[0].u_tag_ram.backdoor_read(set);
    4'd5:    return u_dut.g_pair[1].u_pair.u_icache.g_way[1].u_tag_ram.backdoor_read(set);
    4'd6:    return u_dut.g_pair[1].u_pair.u_icache.g_way[2].u_tag_ram.backdoor_read(set);
    4'd7:    return u_dut.g_pair[1].u_pair.u_icache.g_way[3].u_tag_ram.backdoor_read(set);
    4'd8:    return u_dut.g_pair[2].u_pair.u_icache.g_way[0].u_tag_ram.backdoor_read(set);
    4'd9:    return u_dut.g_pair[2].u_pair.u_icache.g_way[1].u_tag_ram.backdoor_read(set);
    4'd10:   return u_dut.g_pair[2].u_pair.u_icache.g_way[2].u_tag_ram.backdoor_read(set);
    4'd11:   return u_dut.g_pair[2].u_pair.u_icache.g_way[3].u_tag_ram.backdoor_read(set);
    4'd12:   return u_dut.g_pair[3].u_pair.u_icache.g_way[0].u_tag_ram.backdoor_read(set);
    4'd13:   return u_dut.g_pair[3].u_pair.u_icache.g_way[1].u_tag_ram.backdoor_read(set);
    4'd14:   return u_dut.g_pair[3].u_pair.u_icache.g_way[2].u_tag_ram.backdoor_read(set);
    default: return u_dut.g_pair[3].u_pair.u_icache.g_way[3].u_tag_ram.backdoor_read(set);
  endcase
`endif
endfunction

function automatic logic [ROW_BITS-1:0] corner_data_row(int pair, int way, int row);
`ifdef MLN_TB_NO_BACKDOOR
  return '0;
`else
  case ({
    pair[1:0], way[1:0]
  })
    4'd0:    return u_dut.g_pair[0].u_pair.u_icache.g_way[0].u_data_ram.backdoor_read(row);
    4'd1:    return u_dut.g_pair[0].u_pair.u_icache.g_way[1].u_data_ram.backdoor_read(row);
    4'd2:    return u_dut.g_pair[0].u_pair.u_icache.g_way[2].u_data_ram.backdoor_read(row);
    4'd3:    return u_dut.g_pair[0].u_pair.u_icache.g_way[3].u_data_ram.backdoor_read(row);
    4'd4:    return u_dut.g_pair[1].u_pair.u_icache.g_way[0].u_data_ram.backdoor_read(row);
    4'd5:    return u_dut.g_pair[1].u_pair.u_icache.g_way[1].u_data_ram.backdoor_read(row);
    4'd6:    return u_dut.g_pair[1].u_pair.u_icache.g_way[2].u_data_ram.backdoor_read(row);
    4'd7:    return u_dut.g_pair[1].u_pair.u_icache.g_way[3].u_data_ram.backdoor_read(row);
    4'd8:    return u_dut.g_pair[2].u_pair.u_icache.g_way[0].u_data_ram.backdoor_read(row);
    4'd9:    return u_dut.g_pair[2].u_pair.u_icache.g_way[1].u_data_ram.backdoor_read(row);
    4'd10:   return u_dut.g_pair[2].u_pair.u_icache.g_way[2].u_data_ram.backdoor_read(row);
    4'd11:   return u_dut.g_pair[2].u_pair.u_icache.g_way[3].u_data_ram.backdoor_read(row);
    4'd12:   return u_dut.g_pair[3].u_pair.u_icache.g_way[0].u_data_ram.backdoor_read(row);
    4'd13:   return u_dut.g_pair[3].u_pair.u_icache.g_way[1].u_data_ram.backdoor_read(row);
    4'd14:   return u_dut.g_pair[3].u_pair.u_icache.g_way[2].u_data_ram.backdoor_read(row);
    default: return u_dut.g_pair[3].u_pair.u_icache.g_way[3].u_data_ram.backdoor_read(row);
  endcase
`endif
endfunction

// Ways whose tag entry holds the line with good parity
function automatic logic [CACHE_WAYS-1:0] corner_ways_holding(int unsigned pair,
                                                              logic [ADDR_W-1:0] addr);
  logic [CACHE_WAYS-1:0] ways;
  logic [     TAG_W-1:0] tag;
  tag  = tag_of(addr);
  ways = '0;
  for (int w = 0; w < CACHE_WAYS; w++) begin
    if (corner_tag_entry(pair, w, set_of(addr)) === {^tag, tag}) ways[w] = 1'b1;
  end
  return ways;
endfunction

function automatic int corner_way_of(int unsigned pair, logic [ADDR_W-1:0] addr);
  logic [CACHE_WAYS-1:0] ways;
  ways = corner_ways_holding(pair, addr);
  if ($countones(ways) != 1) return -1;
  for (int w = 0; w < CACHE_WAYS; w++) if (ways[w]) return w;
  return -1;
endfunction

// One bit of the codeword that holds the word at addr
task automatic corner_flip_word(int unsigned pair, int way, logic [ADDR_W-1:0] addr,
                                int unsigned bit_index);
  backdoor_flip_data(pair, way, row_of(addr), ECC_CODE_W * addr[4:3] + bit_index);
endtask

// ============================================================================
// Synthetic programs
// ============================================================================

// Hand-made commit logs. The block never decodes an instruction, so a
// record needs only its PC, its word in the image and its side effects.
int unsigned corner_record_serial;

function automatic logic [ADDR_W-1:0] corner_line(int unsigned tag_index, int unsigned set);
  return CORNER_CODE_BASE + ADDR_W'(tag_index) * CORNER_SET_SPAN + ADDR_W'(set) * CORNER_LINE_BYTES;
endfunction

function automatic bit [63:0] corner_hash(bit [63:0] value);
  bit [63:0] mixed;
  mixed = (value ^ (value >> 31)) * 64'h9E37_79B9_7F4A_7C15;
  return mixed ^ (mixed >> 29);
endfunction

function automatic void corner_put(logic [ADDR_W-1:0] addr, bit [63:0] value);
  memory.image[addr[ADDR_W-1:3]] = value;
  memory.words[addr[ADDR_W-1:3]] = value;
endfunction

function automatic bit [63:0] corner_code_at(logic [ADDR_W-1:0] pc);
  if (!memory.image.exists(pc[ADDR_W-1:3])) corner_put(pc, corner_hash(64'(pc)));
  return memory.image[pc[ADDR_W-1:3]];
endfunction

function automatic mln_tb_program corner_program(string name);
  mln_tb_program program_h;
  program_h      = new(name);
  programs[name] = program_h;
  return program_h;
endfunction

function automatic void corner_append(mln_tb_program program_h, mln_tb_commit_t rec);
  bit             [63:0] word;
  mln_tb_commit_t        previous;
  word        = corner_code_at(rec.pc[ADDR_W-1:0]);
  rec.insn    = rec.pc[2] ? word[63:32] : word[31:0];
  rec.next_pc = rec.pc + 4;
  if (program_h.records.size() > 0) begin
    previous         = program_h.records.pop_back();
    previous.next_pc = rec.pc;
    program_h.records.push_back(previous);
  end
  if (rec.mem == MEM_STORE) program_h.store_count++;
  program_h.records.push_back(rec);
  corner_record_serial++;
endfunction

function automatic mln_tb_commit_t corner_blank(logic [ADDR_W-1:0] pc);
  mln_tb_commit_t rec;
  rec.pc       = 64'(pc);
  rec.insn     = '0;
  rec.next_pc  = '0;
  rec.rd_file  = RD_NONE;
  rec.rd_index = 0;
  rec.rd_value = '0;
  rec.mem      = MEM_NONE;
  rec.mem_addr = '0;
  rec.mem_size = 0;
  rec.mem_data = '0;
  return rec;
endfunction

// Register write
function automatic void corner_alu(mln_tb_program program_h, logic [ADDR_W-1:0] pc);
  mln_tb_commit_t rec;
  rec          = corner_blank(pc);
  rec.rd_file  = RD_X;
  rec.rd_index = 1 + corner_record_serial % 31;
  rec.rd_value = corner_hash(64'(pc) ^ 64'(corner_record_serial));
  corner_append(program_h, rec);
endfunction

function automatic void corner_store(mln_tb_program program_h, logic [ADDR_W-1:0] pc,
                                     logic [ADDR_W-1:0] addr, bit [63:0] data);
  mln_tb_commit_t rec;
  rec          = corner_blank(pc);
  rec.mem      = MEM_STORE;
  rec.mem_addr = addr;
  rec.mem_size = 8;
  rec.mem_data = data;
  corner_append(program_h, rec);
endfunction

// Eight-byte device load of a word placed in the image
function automatic void corner_device_load(mln_tb_program program_h, logic [ADDR_W-1:0] pc,
                                           logic [ADDR_W-1:0] addr, bit [63:0] value);
  mln_tb_commit_t rec;
  corner_put(addr, value);
  rec          = corner_blank(pc);
  rec.rd_file  = RD_X;
  rec.rd_index = 10;
  rec.rd_value = value;
  rec.mem      = MEM_LOAD;
  rec.mem_addr = addr;
  rec.mem_size = 8;
  rec.mem_data = value;
  corner_append(program_h, rec);
endfunction

// One record per 8-byte word, wrapping inside the line
function automatic void corner_words(mln_tb_program program_h, logic [ADDR_W-1:0] line,
                                     int unsigned first, int unsigned count);
  for (int unsigned i = 0; i < count; i++) begin
    corner_alu(program_h, line + ADDR_W'(8 * ((first + i) % 8)));
  end
endfunction

function automatic void corner_loop(mln_tb_program program_h, logic [ADDR_W-1:0] line,
                                    int unsigned iterations);
  for (int unsigned i = 0; i < iterations; i++) corner_words(program_h, line, 0, 8);
endfunction

// One record in each of count consecutive lines
function automatic void corner_stride(mln_tb_program program_h, logic [ADDR_W-1:0] start,
                                      int unsigned count);
  for (int unsigned i = 0; i < count; i++) begin
    corner_alu(program_h, start + ADDR_W'(CORNER_LINE_BYTES) * ADDR_W'(i));
  end
endfunction

// ============================================================================
// Test steps
// ============================================================================

// Block reset with fresh monitor logs, then the slow refill so that token
// counts stay exact for the rest of the test
task automatic corner_start(bit slow_refill = 1'b1);
  corner_monitor_on = 1'b0;
  block_reset();
  corner_clear_logs();
  corner_monitor_on = 1'b1;
  first_access_after_block_reset();
  if (slow_refill) reg_write(REG_BUCKET, CORNER_SLOW_REFILL);
endtask

task automatic corner_wait_retired(int unsigned pair, int unsigned count,
                                   int unsigned limit = 400_000);
  longint unsigned start;
  start = cycle;
  while (core_retired[pair][ROLE_MAIN] < count) begin
    @(posedge clk);
    if (cycle - start > limit) begin
      fail($sformatf("pair %0d: record %0d not retired within %0d cycles", pair, count, limit));
      return;
    end
  end
endtask

task automatic corner_wait_until(longint unsigned when);
  while (cycle < when) @(posedge clk);
endtask

task automatic corner_status(int unsigned pair, output mln_pair_state_e state, output bit demoted,
                             output int unsigned tokens);
  logic [31:0] data;
  reg_read(pair_reg(pair, PAIR_STATUS), data);
  state   = mln_pair_state_e'(data[2:0]);
  demoted = data[8];
  tokens  = data[15:12];
endtask

// Running, with the given tokens and the demotion that goes with them
task automatic corner_expect_bucket(int unsigned pair, int unsigned tokens, string what);
  mln_pair_state_e state;
  bit              demoted;
  int unsigned     seen;
  corner_status(pair, state, demoted, seen);
  if (state != PAIR_RUN || seen != tokens || demoted != (tokens < CORNER_FULL_BUCKET)) begin
    fail($sformatf(
         "pair %0d %s: %s with %0d tokens, demoted %b, expected RUN with %0d tokens",
         pair,
         what,
         state.name(),
         seen,
         demoted,
         tokens
         ));
  end
endtask

// Every counter of a pair against the expected counts
task automatic corner_expect_counters(int unsigned pair, int unsigned expected[EVT_TYPES]);
  for (int k = 1; k < EVT_TYPES; k++) begin
    int unsigned value;
    mln_event_e  kind;
    kind = mln_event_e'(k);
    read_counter(pair, kind, value);
    if (value != expected[k]) begin
      fail($sformatf("pair %0d: %0d %s, expected %0d", pair, value, kind.name(), expected[k]));
    end
  end
endtask

// Syndrome, way and set are compared where the expected value is not negative
function automatic void corner_check_record(int unsigned pair, tb_record_t record, mln_event_e kind,
                                            int syndrome, int way, int set, logic [ADDR_W-1:0] addr,
                                            string what);
  bit wrong;
  wrong = record.kind != kind || record.pair != pair || record.addr !== addr ||
          (syndrome >= 0 && record.syndrome != 8'(syndrome)) ||
          (syndrome < 0 && record.syndrome == '0) ||
          (way >= 0 && record.way != WAY_W'(way)) ||
          (set >= 0 && record.set != SET_W'(set));
  if (wrong) begin
    fail($sformatf(
         "pair %0d %s: record %s syndrome %h way %0d set %0d pair %0d address %h",
         pair,
         what,
         record.kind.name(),
         record.syndrome,
         record.way,
         record.set,
         record.pair,
         record.addr
         ));
    fail($sformatf(
         "pair %0d %s: expected %s syndrome %0d way %0d set %0d address %h",
         pair,
         what,
         kind.name(),
         syndrome,
         way,
         set,
         addr
         ));
  end
endfunction

task automatic corner_pair_reset(int unsigned pair);
  longint unsigned start;
  reg_write(pair_reg(pair, PAIR_CTRL), CTRL_RESET);
  start = cycle;
  while (dcls_core[pair][ROLE_MAIN].rst_n === 1'b1 && cycle < start + 32) @(posedge clk);
  if (dcls_core[pair][ROLE_MAIN].rst_n === 1'b1)
    fail($sformatf("pair %0d: pair reset not taken", pair));
endtask

task automatic corner_wait_run(int unsigned pair, int unsigned limit = 20_000);
  longint unsigned start;
  start = cycle;
  while (dcls_core[pair][ROLE_MAIN].rst_n !== 1'b1 && cycle < start + limit) @(posedge clk);
  if (dcls_core[pair][ROLE_MAIN].rst_n !== 1'b1) begin
    fail($sformatf("pair %0d: not back in RUN after %0d cycles", pair, limit));
  end
  @(posedge clk);
endtask

// Other pairs run the shipped programs and must see nothing
function automatic void corner_background(int unsigned pair, mln_tb_program program_h,
                                          bit others_run);
  if (others_run) assign_all_programs(rng.below(NUM_PROGRAMS));
  else for (int p = 0; p < NUM_PAIRS; p++) pair_program[p] = null;
  pair_program[pair] = program_h;
endfunction

task automatic corner_check_others(int unsigned pair, bit others_run);
  for (int p = 0; p < NUM_PAIRS; p++) begin
    if (p == pair) continue;
    check_no_events(p);
    if (others_run && pair_ref[p].releases != 1) begin
      fail($sformatf("pair %0d released %0d times", p, pair_ref[p].releases));
    end
  end
endtask

// ============================================================================
// Error storm on pair 0
// ============================================================================

// The core models stop at a fetch error. Pair 0's two cores are restarted
// at the falling edge after each stop, which keeps them in step, so that
// the pair keeps fetching into its failing lines as a trapping core would.
bit corner_keep_fetching;

always @(negedge clk) begin
  if (corner_keep_fetching) begin
    g_pair[0].g_role[ROLE_MAIN].u_core.stopped   = 1'b0;
    g_pair[0].g_role[ROLE_SHADOW].u_core.stopped = 1'b0;
  end
end

typedef struct {
  int unsigned count;
  int unsigned worst;
  int unsigned over;
  real         mean;
} corner_fill_stats_t;

function automatic mln_tb_program corner_storm_program();
  mln_tb_program program_h;
  program_h = corner_program("storm_stride");
  if (program_h.size() == 0) corner_stride(program_h, CORNER_STORM_BASE, 8000);
  return program_h;
endfunction

function automatic void corner_storm_errors();
  mln_tb_error_rule_t rule;
  rule.id        = 4'b0000;
  rule.id_mask   = 4'b1100;
  rule.addr      = '0;
  rule.addr_mask = '0;
  rule.beat      = 0;
  rule.resp      = AXI_RESP_SLVERR;
  rule.count     = 0;
  l2_read_errors.push_back(rule);
endfunction

// Restarts pair 0 each time an overdraw has fenced it, until the given cycle
task automatic corner_storm_run(longint unsigned stop_cycle, output int unsigned restarts);
  restarts = 0;
  while (cycle < stop_cycle) begin
    @(posedge clk);
    if (irq_fatal[0] === 1'b1) begin
      longint unsigned start;
      reg_write(pair_reg(0, PAIR_CTRL), CTRL_RESET);
      restarts++;
      start = cycle;
      while (irq_fatal[0] === 1'b1 && cycle < start + 2000) @(posedge clk);
      if (irq_fatal[0] === 1'b1) fail("pair 0 still fenced after its pair reset");
    end
  end
endtask

// Fill latency, from the first request cycle to the cycle after the last beat
function automatic corner_fill_stats_t corner_fill_stats(int unsigned pair, longint unsigned from,
                                                         longint unsigned to, bit show = 1'b1);
  corner_fill_stats_t stats;
  longint unsigned    total;
  stats = '{count: 0, worst: 0, over: 0, mean: 0.0};
  total = 0;
  foreach (corner_reads[i]) begin
    corner_read_t read;
    int unsigned  latency;
    read = corner_reads[i];
    if (read.pair != pair || read.kind == RD_KIND_DEV || !read.issued || read.withdrawn) continue;
    if (read.request < from || read.request >= to) continue;
    latency = read.last + 1 - read.request;
    stats.count++;
    total += latency;
    if (latency > stats.worst) stats.worst = latency;
    if (latency > CORNER_VICTIM_FILL) begin
      stats.over++;
      if (show && stats.over <= 4) begin
        $display("  pair %0d slot %0d %s fill of %h: requested %0d, AR +%0d, last beat +%0d", pair,
                 read.kind, read.cls.name(), read.addr, read.request, read.issue - read.request,
                 read.last - read.request);
      end
    end
  end
  if (stats.count > 0) stats.mean = real'(total) / real'(stats.count);
  return stats;
endfunction

// One phase of the storm set-up. Pair 0 strides through new lines, pairs 1
// to 3 run the cache-thrashing program and the L2 keeps its plain latency.
// Returns the records each pair committed in the window after the release.
task automatic corner_storm_phase(bit errors, int unsigned window,
                                  output int unsigned retired[NUM_PAIRS],
                                  output longint unsigned start, output int unsigned restarts);
  int unsigned   committed_before[NUM_PAIRS];
  mln_tb_program thrash;
  quiet_traffic();
  thrash          = programs["cache_thrash"];
  pair_program[0] = corner_storm_program();
  for (int p = 1; p < NUM_PAIRS; p++) pair_program[p] = thrash;
  l2_read_errors.delete();
  if (errors) corner_storm_errors();
  corner_keep_fetching = errors;
  fetch_error_ok[0]    = errors;
  fatal_ok[0]          = errors;
  corner_start(1'b0);

  corner_wait_run(1);
  start = cycle;
  for (int p = 0; p < NUM_PAIRS; p++) committed_before[p] = corner_trace_count[p];
  if (errors) corner_storm_run(start + window, restarts);
  else begin
    restarts = 0;
    corner_wait_until(start + window);
  end
  for (int p = 0; p < NUM_PAIRS; p++) retired[p] = corner_trace_count[p] - committed_before[p];
endtask

// Fill latency of every victim pair over a window, false when one is over the target
function automatic bit corner_report_fills(string label, longint unsigned from,
                                           longint unsigned to);
  bit ok;
  ok = 1'b1;
  for (int p = 1; p < NUM_PAIRS; p++) begin
    corner_fill_stats_t stats;
    stats = corner_fill_stats(p, from, to);
    $display("%s: pair %0d %0d fills, latency mean %0.1f worst %0d cycles, %0d over %0d", label, p,
             stats.count, stats.mean, stats.worst, stats.over, CORNER_VICTIM_FILL);
    if (stats.over != 0) ok = 1'b0;
  end
  return ok;
endfunction

// Hands pair 0 back to an empty program so that the victims can finish
task automatic corner_storm_stop();
  corner_keep_fetching = 1'b0;
  l2_read_errors.delete();
  pair_program[0] = null;
  corner_pair_reset(0);
  corner_wait_run(0);
endtask

// ============================================================================
// Tests
// ============================================================================

`include "tests/test_corner_tag_other_way.svh"
`include "tests/test_corner_fill_error_second_fetch.svh"
`include "tests/test_corner_mismatch_write_burst.svh"
`include "tests/test_corner_refetch_slverr.svh"
`include "tests/test_corner_refetch_bad_again.svh"
`include "tests/test_review_r1_clean_store.svh"
`include "tests/test_review_r2_fence_device_load.svh"
`include "tests/test_review_r2_fence_fill_waiting.svh"
`include "tests/test_review_r3_device_load_slverr.svh"
`include "tests/test_review_r6_storm.svh"
`include "tests/test_review_s2_device_prefetch.svh"
`include "tests/test_review_s5_failed_prefetch.svh"
`include "tests/test_review_s6_tag_parity_token.svh"
`include "tests/test_target_hit_latency.svh"
`include "tests/test_target_corrected_32.svh"
`include "tests/test_target_storm.svh"
`include "tests/test_mismatch_restart_clean.svh"
`include "tests/test_first_cycle_after_reset.svh"

task automatic run_extra_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "tag_parity_other_way_hits":     test_corner_tag_other_way();
    "fill_error_second_fetch":       test_corner_fill_error_second_fetch();
    "mismatch_write_burst":          test_corner_mismatch_write_burst();
    "refetch_slverr":                test_corner_refetch_slverr();
    "refetch_bad_again":             test_corner_refetch_bad_again();
    "r1_clean_store_after_mismatch": test_review_r1_clean_store();
    "r2_fence_device_load":          test_review_r2_fence_device_load();
    "r2_fence_fill_waiting":         test_review_r2_fence_fill_waiting();
    "r3_device_load_slverr":         test_review_r3_device_load_slverr();
    "r6_storm":                      test_review_r6_storm();
    "s2_device_prefetch":            test_review_s2_device_prefetch();
    "s5_failed_prefetch_no_token":   test_review_s5_failed_prefetch();
    "s6_tag_parity_token":           test_review_s6_tag_parity_token();
    "target_hit_latency":            test_target_hit_latency();
    "target_corrected_32":           test_target_corrected_32();
    "target_storm":                  test_target_storm();
    "mismatch_restart_clean":        test_mismatch_restart_clean();
    "first_cycle_after_reset":       test_first_cycle_after_reset();
    default:                         found = 1'b0;
  endcase
  if (found && corner_probe_errors != 0) begin
    foreach (corner_probe_notes[i]) $display("monitor: %s", corner_probe_notes[i]);
    fail($sformatf("%0d bus or fetch events did not match the probe", corner_probe_errors));
  end
endtask

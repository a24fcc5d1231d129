// ============================================================================
// test_ar_fields.svh : fills from both slots and device loads of every size
// ============================================================================

// verilog_format: off
localparam logic [ADDR_W-1:0] AR_CODE_BASE     = 40'h00_9400_0000;
localparam logic [ADDR_W-1:0] AR_CODE_STRIDE   = 40'h00_0010_0000;
localparam logic [ADDR_W-1:0] AR_ROUND_STRIDE  = 40'h00_0000_2000;
localparam logic [ADDR_W-1:0] AR_DEVICE_BASE   = 40'h00_4000_4000;
localparam logic [ADDR_W-1:0] AR_DEVICE_STRIDE = 40'h00_0000_0400;
localparam int unsigned       AR_ROUNDS        = 32;
localparam int unsigned       AR_READY_MIN     = 25;
localparam int unsigned       AR_READY_MAX     = 75;
// verilog_format: on

// ============================================================================
// Program
// ============================================================================

// Device load of size bytes. The expected data comes from the words placed
// in the image, in the byte lanes of the address.
function automatic void ar_device_load(mln_tb_program program_h, logic [ADDR_W-1:0] pc,
                                       logic [ADDR_W-1:0] addr, int unsigned size);
  mln_tb_commit_t        rec;
  bit             [63:0] value;
  value        = (memory.image[addr[ADDR_W-1:3]] >> (8 * addr[2:0])) & size_mask(size);
  rec          = corner_blank(pc);
  rec.rd_file  = RD_X;
  rec.rd_index = 10;
  rec.rd_value = value;
  rec.mem      = MEM_LOAD;
  rec.mem_addr = addr;
  rec.mem_size = size;
  rec.mem_data = value;
  corner_append(program_h, rec);
endfunction

// Each round enters a fresh line whose previous line is never fetched, at a
// word in either half, runs on into the next line and ends with a device
// load. The lines and device words of each pair are its own, so a read
// with another pair's ID finds no request behind it.
function automatic mln_tb_program ar_program(int unsigned pair);
  mln_tb_program               program_h;
  logic          [ADDR_W-1:0] code;
  logic          [ADDR_W-1:0] device;
  int unsigned                 sizes     [4] = '{1, 2, 4, 8};

  program_h = corner_program($sformatf("ar_fields_%0d", pair));
  code      = AR_CODE_BASE + ADDR_W'(pair) * AR_CODE_STRIDE;
  device    = AR_DEVICE_BASE + ADDR_W'(pair) * AR_DEVICE_STRIDE;

  // A clean fill first, as an unproven pair makes no prefetch
  corner_loop(program_h, code, 3);

  for (int unsigned round = 0; round < AR_ROUNDS; round++) begin
    logic        [ADDR_W-1:0] line;
    logic        [ADDR_W-1:0] word;
    int unsigned              first;
    int unsigned              size;

    // Fresh line, entered in the upper half in odd rounds
    line  = code + AR_ROUND_STRIDE * ADDR_W'(round + 1) +
            ADDR_W'(CORNER_LINE_BYTES) * ADDR_W'((5 * round) % CACHE_SETS);
    first = (round % 2 == 1) ? 4 + rng.below(4) : rng.below(4);
    corner_words(program_h, line, first, 8 - first);
    corner_words(program_h, line + ADDR_W'(CORNER_LINE_BYTES), 0, 1 + rng.below(7));

    // Device load in a lane of its size
    size = sizes[round % 4];
    word = device + ADDR_W'(16 * round);
    corner_put(word, {rng.next(), rng.next()});
    corner_put(word + 8, {rng.next(), rng.next()});
    ar_device_load(program_h, line + ADDR_W'(2 * CORNER_LINE_BYTES) - 8,
                   word + ADDR_W'(size * rng.below(16 / size)), size);
  end
  return program_h;
endfunction

// ============================================================================
// Test
// ============================================================================

task automatic test_ar_fields();
  int unsigned reads        [NUM_PAIRS] [4];
  int unsigned device_sizes [NUM_PAIRS] [4];
  int unsigned upper_fills  [NUM_PAIRS];
  int unsigned fill_stalls  [NUM_PAIRS];
  int unsigned device_stalls[NUM_PAIRS];
  int unsigned device_loads [NUM_PAIRS];
  bit          done;

  randomize_traffic();
  l2_ar_ready_pct = rng.range(AR_READY_MIN, AR_READY_MAX);
  $display("ARREADY %0d%%", l2_ar_ready_pct);

  for (int p = 0; p < NUM_PAIRS; p++) begin
    mln_tb_program program_h;
    program_h = ar_program(p);
    assign_program(p, program_h.name);
    device_loads[p] = 0;
    for (int unsigned i = 0; i < program_h.size(); i++) begin
      if (program_h.is_device_load(i, DEVICE_BASE_RESET, DEVICE_MASK_RESET)) device_loads[p]++;
    end
    upper_fills[p]   = 0;
    fill_stalls[p]   = 0;
    device_stalls[p] = 0;
    for (int k = 0; k < 4; k++) begin
      reads[p][k]        = 0;
      device_sizes[p][k] = 0;
    end
  end

  block_reset();
  first_access_after_block_reset();

  // Count what went out on AR
  done = 1'b0;
  fork
    begin
      wait_programs();
      done = 1'b1;
    end
    while (!done) begin
      int unsigned pair;
      int unsigned kind;
      @(negedge clk);
      if (axi_ar.valid !== 1'b1) continue;
      pair = 32'(axi_ar.id[AXI_ID_W-1:AXI_KIND_W]);
      kind = 32'(axi_ar.id[AXI_KIND_W-1:0]);
      if (axi_ar_ready !== 1'b1) begin
        if (kind == RD_KIND_DEV) device_stalls[pair]++;
        else fill_stalls[pair]++;
        continue;
      end
      reads[pair][kind]++;
      if (kind == RD_KIND_DEV) device_sizes[pair][axi_ar.size[1:0]]++;
      else if (axi_ar.addr[5]) upper_fills[pair]++;
    end
  join

  // Stimulus reached on every pair
  for (int p = 0; p < NUM_PAIRS; p++) begin
    $display("pair %0d: fills %0d + %0d (%0d from the upper half), device reads %0d/%0d/%0d/%0d of 1/2/4/8 bytes, ARREADY waits %0d fill %0d device",
             p, reads[p][RD_KIND_FILL0], reads[p][RD_KIND_FILL1], upper_fills[p],
             device_sizes[p][0], device_sizes[p][1], device_sizes[p][2], device_sizes[p][3],
             fill_stalls[p], device_stalls[p]);
    if (reads[p][RD_KIND_FILL0] == 0 || reads[p][RD_KIND_FILL1] == 0) begin
      fail($sformatf("pair %0d: fills from slot 0 %0d and slot 1 %0d, expected both", p,
                     reads[p][RD_KIND_FILL0], reads[p][RD_KIND_FILL1]));
    end
    if (reads[p][RD_KIND_DEV] != device_loads[p]) begin
      fail($sformatf("pair %0d: %0d device reads for %0d device loads", p, reads[p][RD_KIND_DEV],
                     device_loads[p]));
    end
    for (int k = 0; k < 4; k++) begin
      if (device_sizes[p][k] == 0) fail($sformatf("pair %0d: no device read of size %0d", p, k));
    end
    if (upper_fills[p] == 0) fail($sformatf("pair %0d: no fill from the upper half line", p));
    if (fill_stalls[p] == 0 || device_stalls[p] == 0) begin
      fail($sformatf("pair %0d: %0d fill and %0d device cycles waiting for ARREADY", p,
                     fill_stalls[p], device_stalls[p]));
    end
  end
  for (int p = 0; p < NUM_PAIRS; p++) check_no_events(p);
endtask

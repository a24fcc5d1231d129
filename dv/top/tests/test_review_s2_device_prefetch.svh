// ============================================================================
// test_review_s2_device_prefetch.svh : code in the last line below the device region
// ============================================================================

// Builds a program that loops in an unrelated line, then in a normal line,
// then runs through the last line below the region into its first word.
// The first loop proves the pair with a clean fill, because an unproven
// pair makes no prefetch (rule L1), and the next line of the normal line
// must be prefetched.
function automatic mln_tb_program corner_edge_program(string name, logic [ADDR_W-1:0] normal,
                                                      logic [ADDR_W-1:0] region);
  mln_tb_program program_h;
  program_h = corner_program(name);
  corner_loop(program_h, normal - 40'h1000, 4);
  corner_loop(program_h, normal, 5);
  corner_loop(program_h, region - CORNER_LINE_BYTES, 3);
  corner_alu(program_h, region);
  corner_alu(program_h, region + 8);
  return program_h;
endfunction

// Runs one edge program on the pair and checks its reads, fetch error and event
task automatic corner_device_edge(int unsigned pair, logic [ADDR_W-1:0] normal,
                                  logic [ADDR_W-1:0] region, inout int unsigned device_fetches);
  longint unsigned start;
  longint unsigned release_cycle;
  int unsigned     errors;
  int unsigned     normal_reads;
  int unsigned     next_reads;
  int unsigned     last_reads;
  tb_record_t      records       [$];
  int unsigned     lost;

  // Stopped by the fetch error in the region
  release_cycle = corner_release_cycle[pair];
  start         = cycle;
  while (!core_stopped[pair][ROLE_MAIN] && cycle < start + 20_000) @(posedge clk);
  if (!core_stopped[pair][ROLE_MAIN]) begin
    fail($sformatf("no fetch error at %h", region));
    return;
  end
  wait_cycles(60);

  // Reads: the normal line and its next line, the last line, nothing else
  foreach (corner_reads[i]) begin
    corner_read_t read;
    read = corner_reads[i];
    if (read.pair != pair || read.request < release_cycle) continue;
    if (in_device_region(read.addr & CORNER_LINE_MASK, device_base, device_mask)) begin
      fail($sformatf("read of %h inside the device region", read.addr));
    end
  end
  normal_reads = corner_count_reads(pair, normal, release_cycle, cycle);
  next_reads   = corner_count_reads(pair, normal + CORNER_LINE_BYTES, release_cycle, cycle);
  last_reads   = corner_count_reads(pair, region - CORNER_LINE_BYTES, release_cycle, cycle);
  $display("pair %0d: reads of %h %0d, of the next line %0d, of the last line below %h %0d", pair,
           normal, normal_reads, next_reads, region, last_reads);
  if (next_reads != 1) fail("no prefetch of the line after the normal line");
  if (last_reads != 1) fail("last line below the region not read exactly once");

  // Each fetch into the region answered with the error flag and one event
  errors = 0;
  pop_records(pair, records, lost);
  for (int i = 0; i < corner_fetches[pair].size(); i++) begin
    corner_fetch_t fetch;
    fetch = corner_fetches[pair][i];
    if (fetch.accept < release_cycle) continue;
    if (fetch.error !== in_device_region(fetch.addr, device_base, device_mask)) begin
      fail($sformatf("fetch of %h answered with error %b", fetch.addr, fetch.error));
    end
    if (fetch.error !== 1'b1) continue;
    if (errors < records.size()) begin
      corner_check_record(pair, records[errors], EVT_DEVICE_FETCH, 0, 0, set_of(fetch.addr),
                          fetch.addr, "device fetch");
    end
    errors++;
  end
  if (errors == 0 || records.size() != errors || lost != 0) begin
    fail($sformatf(
         "pair %0d: %0d records and %0d lost for %0d fetches into the region",
         pair,
         records.size(),
         lost,
         errors
         ));
  end
  device_fetches += errors;
  corner_expect_bucket(pair, CORNER_FULL_BUCKET, "after a device fetch");
endtask

task automatic test_review_s2_device_prefetch();
  localparam logic [ADDR_W-1:0] MOVED_BASE = 40'h00_9200_0000;
  localparam logic [ADDR_W-1:0] MOVED_MASK = 40'hFF_FF00_0000;
  int unsigned                pair;
  mln_tb_program              reset_edge;
  mln_tb_program              moved_edge;
  logic          [ADDR_W-1:0] normal;
  int unsigned                device_fetches;
  int unsigned                expected       [EVT_TYPES];

  pair       = rng.below(NUM_PAIRS);
  normal     = DEVICE_BASE_RESET - 40'h1000;
  reset_edge = corner_edge_program("device_edge", normal, DEVICE_BASE_RESET);
  moved_edge = corner_edge_program("moved_device_edge", MOVED_BASE - 40'h1000, MOVED_BASE);

  randomize_traffic();
  corner_background(pair, reset_edge, 1'b0);
  fetch_error_ok[pair] = 1'b1;
  corner_start();

  // Region at its reset place
  corner_wait_run(pair);
  device_fetches = 0;
  corner_device_edge(pair, normal, DEVICE_BASE_RESET, device_fetches);

  // Region moved while the pair waits, then a pair reset
  reg_write(REG_DEV_BASE_LO, MOVED_BASE[31:0]);
  reg_write(REG_DEV_BASE_HI, 32'(MOVED_BASE[39:32]));
  reg_write(REG_DEV_MASK_LO, MOVED_MASK[31:0]);
  reg_write(REG_DEV_MASK_HI, 32'(MOVED_MASK[39:32]));
  device_base        = MOVED_BASE;
  device_mask        = MOVED_MASK;
  pair_program[pair] = moved_edge;
  corner_pair_reset(pair);
  corner_wait_run(pair);
  corner_device_edge(pair, MOVED_BASE - 40'h1000, MOVED_BASE, device_fetches);

  // No token for either, then an empty run to close the test
  expected = '{default: 0};
  expected[EVT_DEVICE_FETCH] = device_fetches;
  corner_expect_counters(pair, expected);
  pair_program[pair] = null;
  corner_pair_reset(pair);
  corner_wait_run(pair);
  wait_programs();
  corner_check_others(pair, 1'b0);
endtask

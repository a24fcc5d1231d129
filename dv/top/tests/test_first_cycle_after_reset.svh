// ============================================================================
// test_first_cycle_after_reset.svh : every port used as each reset ends
// ============================================================================

// First cycle of RUN of each main core: fetch presented, ready levels
typedef struct {
  longint unsigned cycle;
  logic            fetch_valid;
  logic            fetch_ready;
  logic            data_ready;
} first_cycle_t;

bit           first_cycle_monitor_on;
bit           first_cycle_running[NUM_PAIRS];
first_cycle_t first_cycles       [NUM_PAIRS] [$];

always @(posedge clk) begin
  if (first_cycle_monitor_on) begin
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (dcls_core[p][ROLE_MAIN].rst_n !== 1'b1) begin
        first_cycle_running[p] = 1'b0;
      end else if (!first_cycle_running[p]) begin
        first_cycle_running[p] = 1'b1;
        first_cycles[p].push_back('{cycle: cycle,
                                    fetch_valid: core_dcls[p][ROLE_MAIN].fetch_req.valid,
                                    fetch_ready: dcls_core[p][ROLE_MAIN].fetch_ready,
                                    data_ready: dcls_core[p][ROLE_MAIN].data_ready});
      end
    end
  end
end

// An APB read whose setup phase falls in the first cycle of RUN
task automatic first_cycle_access(int unsigned pair, string what);
  logic [31:0] status;
  logic        slverr;
  @(posedge dcls_core[pair][ROLE_MAIN].rst_n);
  u_apb.read(pair_reg(pair, PAIR_STATUS), status, slverr, 1'b1);
  if (slverr !== 1'b0 || status[2:0] !== 3'(PAIR_RUN) || u_apb.wait_states != 0) begin
    fail($sformatf("pair %0d %s: PAIR_STATUS %h, PSLVERR %b, %0d wait states", pair, what, status,
                   slverr, u_apb.wait_states));
  end
endtask

// Block reset, software pair reset and mismatch of one pair that runs a
// loop with stores. The first cycle out of block reset takes an APB access
// with no wait state and has RREADY and BREADY high. The first cycle of every
// RUN takes the fetch the main core presents and has data_ready high, and an
// APB access starts in it.
task automatic test_first_cycle_after_reset();
  mln_tb_program                program_h;
  logic            [ADDR_W-1:0] code;
  int unsigned                  pair;
  logic            [       1:0] ready;
  int unsigned                  releases;

  pair      = rng.below(NUM_PAIRS);
  code      = corner_line(6, rng.range(0, 100));
  program_h = corner_program("first_cycle_after_reset");
  for (int k = 0; k < 40; k++) begin
    corner_words(program_h, code, 0, 6);
    corner_store(program_h, code + 48, CORNER_DATA_BASE + ADDR_W'(8 * k), corner_hash(64'(k)));
    corner_words(program_h, code, 7, 1);
  end
  randomize_traffic();
  corner_background(pair, program_h, 1'b0);
  clear_fault_plans();
  plan_fault(pair, FAULT_RETIRE_VALUE, pair_program[pair].size() * 2 / 3);
  for (int p = 0; p < NUM_PAIRS; p++) first_cycles[p].delete();
  first_cycle_monitor_on = 1'b1;

  // Block reset: access phase and ready levels in the first cycle out of reset
  block_reset();
  fork
    first_access_after_block_reset(1'b1);
    begin
      repeat (2) @(posedge clk);
      #(HALF_PERIOD);
      ready = {axi_r_ready, axi_b_ready};
    end
  join
  if (ready !== 2'b11) fail($sformatf("RREADY and BREADY %b in the first cycle out of reset", ready));
  first_cycle_access(pair, "after the block reset");

  // Software pair reset in mid-program
  corner_wait_retired(pair, pair_program[pair].size() / 3);
  reg_write(pair_reg(pair, PAIR_CTRL), CTRL_RESET);
  wait (dcls_core[pair][ROLE_MAIN].rst_n === 1'b0);
  first_cycle_access(pair, "after the pair reset");

  // Planned mismatch: restart of the base build or rollback
  wait (dcls_core[pair][ROLE_MAIN].rst_n === 1'b0);
  first_cycle_access(pair, ROLLBACK_EN ? "after the rollback" : "after the restart");
  wait_programs();
  first_cycle_monitor_on = 1'b0;

  if (faults_fired[pair] != 1) fail($sformatf("pair %0d: %0d faults fired", pair, faults_fired[pair]));
  for (int p = 0; p < NUM_PAIRS; p++) begin
    releases = (p == pair) ? 3 : 1;
    if (pair_program[p] == null) continue;
    if (first_cycles[p].size() != releases) begin
      fail($sformatf("pair %0d: %0d releases, expected %0d", p, first_cycles[p].size(), releases));
    end
    foreach (first_cycles[p][i]) begin
      first_cycle_t seen;
      seen = first_cycles[p][i];
      if ({seen.fetch_valid, seen.fetch_ready, seen.data_ready} !== 3'b111) begin
        fail($sformatf(
             "pair %0d release %0d in cycle %0d: fetch valid %b, fetch_ready %b, data_ready %b",
             p, i, seen.cycle, seen.fetch_valid, seen.fetch_ready, seen.data_ready));
      end
    end
    if (p != pair) check_no_events(p);
  end
  read_counter(pair, EVT_MISMATCH, releases);
  if (releases != 1) fail($sformatf("pair %0d: %0d mismatch events, expected one", pair, releases));
endtask

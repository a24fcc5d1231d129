// ============================================================================
// test_bitflip.svh : programs run while cache bits are flipped
// ============================================================================

typedef enum int {
  FLIP_SINGLE,
  FLIP_DOUBLE,
  FLIP_TAG
} tb_flip_e;

localparam int unsigned CODEWORD_BITS = ECC_CODE_W;

// Each flip hits the row or set the main core fetches right now, in all four
// ways, so that whichever way holds the line is hit. A codeword or a set is
// flipped at most once per test to keep the single and double counts apart.
class tb_flip_log;
  int unsigned count;
  int unsigned ops          [NUM_PAIRS][         3];
  bit          used[string];
  bit          data_sets    [NUM_PAIRS][CACHE_SETS];
  bit          tag_sets     [NUM_PAIRS][CACHE_SETS];
endclass

task automatic flip_one(tb_flip_log log);
  int unsigned              candidates[$];
  int unsigned              pair;
  tb_flip_e                 kind;
  bit          [ADDR_W-1:0] addr;
  int unsigned              row;
  int unsigned              set;
  int unsigned              word;
  string                    key;

  // A pair well inside its program
  for (int p = 0; p < NUM_PAIRS; p++) begin
    if (pair_program[p] != null && dcls_core[p][ROLE_MAIN].rst_n === 1'b1 &&
        core_retired[p][ROLE_MAIN] > 200 &&
        core_retired[p][ROLE_MAIN] + 1000 < pair_program[p].size()) begin
      candidates.push_back(p);
    end
  end
  if (candidates.size() == 0) return;
  pair = candidates[rng.below(candidates.size())];

  case (log.count % 4)
    0, 3:    kind = FLIP_SINGLE;
    1:       kind = FLIP_TAG;
    default: kind = FLIP_DOUBLE;
  endcase
  log.count++;

  addr = core_fetch_addr[pair];
  row  = 32'(row_of(addr));
  set  = 32'(set_of(addr));
  word = 32'(addr[4:3]);

  if (kind == FLIP_TAG) begin
    int unsigned bit_index;
    key = $sformatf("tag %0d %0d", pair, set);
    if (log.used.exists(key)) return;
    bit_index = rng.below(TAG_ENTRY_W);
    for (int way = 0; way < CACHE_WAYS; way++) backdoor_flip_tag(pair, way, set, bit_index);
    log.tag_sets[pair][set] = 1'b1;
  end else begin
    int unsigned first;
    int unsigned second;
    key = $sformatf("data %0d %0d %0d", pair, row, word);
    if (log.used.exists(key)) return;
    first  = rng.below(CODEWORD_BITS);
    second = (first + rng.range(1, CODEWORD_BITS - 1)) % CODEWORD_BITS;
    for (int way = 0; way < CACHE_WAYS; way++) begin
      backdoor_flip_data(pair, way, row, CODEWORD_BITS * word + first);
      if (kind == FLIP_DOUBLE) backdoor_flip_data(pair, way, row, CODEWORD_BITS * word + second);
    end
    log.data_sets[pair][set] = 1'b1;
  end

  log.used[key] = 1'b1;
  log.ops[pair][kind]++;
  $display("%0t flip %s pair %0d set %0d row %0d word %0d (fetch at %h)", $time, kind.name(), pair,
           set, row, word, addr);
endtask

// Counts and records of one pair against the flips made in it
task automatic check_flip_events(int unsigned pair, tb_flip_log log,
                                 output int unsigned data_events, output int unsigned tag_events);
  int unsigned counts[EVT_TYPES];
  tb_record_t records[$];
  int unsigned lost;
  int unsigned total;

  for (int k = 1; k < EVT_TYPES; k++) read_counter(pair, mln_event_e'(k), counts[k]);

  if (counts[EVT_DATA_SINGLE] > CACHE_WAYS * log.ops[pair][FLIP_SINGLE] ||
      counts[EVT_DATA_DOUBLE] > CACHE_WAYS * log.ops[pair][FLIP_DOUBLE] ||
      counts[EVT_TAG_PARITY] > CACHE_WAYS * log.ops[pair][FLIP_TAG]) begin
    fail($sformatf(
         "pair %0d: %0d single, %0d double, %0d tag events from %0d, %0d, %0d flips",
         pair,
         counts[EVT_DATA_SINGLE],
         counts[EVT_DATA_DOUBLE],
         counts[EVT_TAG_PARITY],
         log.ops[pair][FLIP_SINGLE],
         log.ops[pair][FLIP_DOUBLE],
         log.ops[pair][FLIP_TAG]
         ));
  end
  for (int k = int'(EVT_FILL_ERROR); k < EVT_TYPES; k++) begin
    if (counts[k] != 0) fail($sformatf("pair %0d: %0d events of type %0d", pair, counts[k], k));
  end

  pop_records(pair, records, lost);
  total = counts[EVT_DATA_SINGLE] + counts[EVT_DATA_DOUBLE] + counts[EVT_TAG_PARITY];
  if (records.size() + lost != total) begin
    fail($sformatf(
         "pair %0d: %0d records and %0d lost for %0d events", pair, records.size(), lost, total));
  end
  foreach (records[i]) begin
    tb_record_t record;
    record = records[i];
    if (32'(record.pair) != pair || record.set != set_of(record.addr)) begin
      fail($sformatf(
           "pair %0d: record of pair %0d, set %0d, address %h",
           pair,
           record.pair,
           record.set,
           record.addr
           ));
    end
    case (record.kind)
      EVT_DATA_SINGLE, EVT_DATA_DOUBLE: begin
        if (!log.data_sets[pair][record.set] || record.syndrome == '0) begin
          fail($sformatf(
               "pair %0d: %s record in set %0d with syndrome %h",
               pair,
               record.kind.name(),
               record.set,
               record.syndrome
               ));
        end
      end
      EVT_TAG_PARITY: begin
        if (!log.tag_sets[pair][record.set] || record.syndrome[3:0] == '0 ||
            record.syndrome[7:4] != '0) begin
          fail($sformatf(
               "pair %0d: tag parity record in set %0d with ways %b",
               pair,
               record.set,
               record.syndrome
               ));
        end
      end
      default: fail($sformatf("pair %0d: unexpected %s record", pair, record.kind.name()));
    endcase
  end

  reg_expect(pair_reg(pair, PAIR_STATUS), 32'(PAIR_RUN), 32'h7);
  data_events = counts[EVT_DATA_SINGLE] + counts[EVT_DATA_DOUBLE];
  tag_events  = counts[EVT_TAG_PARITY];
  $display("pair %0d: flips %0d single %0d double %0d tag, events %0d single %0d double %0d tag",
           pair, log.ops[pair][FLIP_SINGLE], log.ops[pair][FLIP_DOUBLE], log.ops[pair][FLIP_TAG],
           counts[EVT_DATA_SINGLE], counts[EVT_DATA_DOUBLE], counts[EVT_TAG_PARITY]);
endtask

task automatic run_bitflip(bit all_pairs);
  tb_flip_log  log;
  bit          stop_flips;
  int unsigned data_ops;
  int unsigned tag_ops;
  int unsigned data_events;
  int unsigned tag_events;
  string       name;

  log = new();
  randomize_traffic();
  if (all_pairs) begin
    assign_all_programs(rng.below(NUM_PROGRAMS));
  end else begin
    if (!$value$plusargs("PROGRAM=%s", name)) name = program_name(0);
    for (int p = 0; p < NUM_PAIRS; p++) assign_program(p, "");
    assign_program(0, name);
  end

  block_reset();
  first_access_after_block_reset();

  // Flips spaced so that refetches never empty a token bucket
  stop_flips = 1'b0;
  fork
    begin
      wait_programs();
      stop_flips = 1'b1;
    end
    while (!stop_flips) begin
      int unsigned gap;
      gap = rng.range(1500, 3000);
      for (int k = 0; k < gap && !stop_flips; k++) @(posedge clk);
      if (!stop_flips) flip_one(log);
    end
  join

  // Events
  data_ops    = 0;
  tag_ops     = 0;
  data_events = 0;
  tag_events  = 0;
  for (int p = 0; p < NUM_PAIRS; p++) begin
    int unsigned pair_data;
    int unsigned pair_tag;
    check_flip_events(p, log, pair_data, pair_tag);
    data_ops += log.ops[p][FLIP_SINGLE] + log.ops[p][FLIP_DOUBLE];
    tag_ops += log.ops[p][FLIP_TAG];
    data_events += pair_data;
    tag_events += pair_tag;
  end
  if (data_ops < 2 || tag_ops < 1) begin
    fail($sformatf("only %0d data and %0d tag flips were made", data_ops, tag_ops));
  end
  if (data_events == 0) fail($sformatf("%0d data flips and no data error event", data_ops));
  if (tag_events == 0) fail($sformatf("%0d tag flips and no tag parity event", tag_ops));
endtask

task automatic test_bitflip();
  run_bitflip(1'b1);
endtask

task automatic test_bitflip_pair0();
  run_bitflip(1'b0);
endtask

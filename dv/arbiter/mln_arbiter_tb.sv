// ============================================================================
// mln_arbiter_tb.sv : fill arbiter and token bucket unit tests
// ============================================================================

module mln_arbiter_tb;

  import mln_pkg::*;
  import mln_arbiter_model_pkg::*;

  // ==========================================================================
  // Clock, reset, watchdog
  // ==========================================================================

  localparam int PERIOD = 10;
  localparam int DRIVE_DELAY = 2;
  localparam int SAMPLE_DELAY = 8;
  localparam int MAX_CYCLES = 200000;

  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > MAX_CYCLES) $fatal(1, "watchdog: test still running after %0d cycles", cycle);
    end
  end

  // ==========================================================================
  // DUT
  // ==========================================================================

  mln_cfg_t                                    cfg;
  logic          [NUM_PAIRS-1:0]               run;
  logic          [NUM_PAIRS-1:0]               clear;
  mln_rd_req_t   [NUM_PAIRS-1:0][RD_SRC_N-1:0] req;
  logic          [NUM_PAIRS-1:0][RD_SRC_N-1:0] grant;
  logic          [NUM_PAIRS-1:0]               proven;
  mln_rd_issue_t                               issue;
  logic                                        ar_free;
  logic          [NUM_PAIRS-1:0]               rd_done;
  logic          [NUM_PAIRS-1:0]               fill_clean;
  logic          [NUM_PAIRS-1:0]               fill_error;
  logic          [NUM_PAIRS-1:0][         1:0] take;
  logic          [NUM_PAIRS-1:0]               overdraw;
  logic          [NUM_PAIRS-1:0]               demoted;
  logic          [NUM_PAIRS-1:0][         3:0] tokens;

  mln_fill_arbiter u_dut (
    .clk_i                (clk),
    .rst_ni               (rst_n),
    .cfg_i                (cfg),
    .pair_arb_run_i       (run),
    .pair_arb_clear_i     (clear),
    .pair_arb_rd_req_i    (req),
    .arb_pair_grant_o     (grant),
    .arb_pair_proven_o    (proven),
    .arb_axi_rd_o         (issue),
    .axi_arb_ar_free_i    (ar_free),
    .axi_arb_rd_done_i    (rd_done),
    .axi_arb_fill_clean_i (fill_clean),
    .axi_arb_fill_error_i (fill_error),
    .pair_arb_token_take_i(take),
    .arb_pair_overdraw_o  (overdraw),
    .arb_regs_demoted_o   (demoted),
    .arb_regs_tokens_o    (tokens)
  );

  // ==========================================================================
  // Pair sources and a serial R channel
  // ==========================================================================

  typedef enum int {
    SOURCE_IDLE,
    SOURCE_REQUEST,
    SOURCE_FLIGHT
  } mln_source_state_e;

  typedef struct {
    int pair;
    int source;
    int first_beat;
    bit error;
  } mln_read_job_t;

  mln_source_state_e source_state[NUM_PAIRS][RD_SRC_N];
  int request_cycle[NUM_PAIRS][RD_SRC_N];
  mln_read_job_t reads[$];
  int channel_free_at;
  int beats_per_read[RD_SRC_N] = '{FILL_BEATS, FILL_BEATS, 1};

  // Read latency from grant to first beat: AR one cycle later, then the L2
  int l2_latency;
  int last_beat_cycle[NUM_PAIRS][RD_SRC_N];
  int grant_cycle[NUM_PAIRS][RD_SRC_N];

  // Reads of these pairs end with an error beat; others fail at random
  logic [NUM_PAIRS-1:0] failing_pairs;
  int read_error_percent;

  arbiter_model model;

  // The granted request is held through the clock edge and dropped after it
  bit drop_pending;
  int drop_pair;
  int drop_source;

  // Pairs whose sources request again at once, without waiting for the data
  logic [NUM_PAIRS-1:0] stream_pairs;

  // Test-visible statistics
  int grants_total;
  int grants_overridden;
  int grants_demoted;
  int overdraw_pulses;
  int refills_seen;
  int max_others_granted;
  int resets_done;
  int holds_seen;
  int held_turns_seen;
  bit trace_on;
  int others_granted[NUM_PAIRS];

  function automatic void request(int p, int s, mln_rd_class_e class_value, logic [ADDR_W-1:0] addr,
                                  mln_size_e size);
    source_state[p][s]  = SOURCE_REQUEST;
    request_cycle[p][s] = cycle;
    req[p][s].valid     = 1'b1;
    req[p][s].cls       = class_value;
    req[p][s].addr      = addr;
    req[p][s].size      = size;
  endfunction

  function automatic void reset_sources();
    drop_pending = 1'b0;
    reads.delete();
    channel_free_at = 0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      others_granted[p] = 0;
      for (int s = 0; s < RD_SRC_N; s++) begin
        source_state[p][s]    = SOURCE_IDLE;
        req[p][s]             = '0;
        last_beat_cycle[p][s] = -1;
        grant_cycle[p][s]     = -1;
      end
    end
  endfunction

  // The R channel carries one beat per cycle, reads in AR order
  function automatic void complete_reads();
    rd_done    = '0;
    fill_clean = '0;
    fill_error = '0;
    if (reads.size() != 0) begin
      mln_read_job_t head;
      int            start;
      int            last;
      head  = reads[0];
      start = (head.first_beat > channel_free_at) ? head.first_beat : channel_free_at;
      last  = start + beats_per_read[head.source] - 1;
      if (cycle == last) begin
        rd_done[head.pair]                      = 1'b1;
        fill_clean[head.pair]                   = !head.error && head.source != RD_KIND_DEV;
        fill_error[head.pair]                   = head.error && head.source != RD_KIND_DEV;
        last_beat_cycle[head.pair][head.source] = cycle;
        channel_free_at                         = cycle + 1;
        if (!stream_pairs[head.pair]) source_state[head.pair][head.source] = SOURCE_IDLE;
        void'(reads.pop_front());
      end
    end
  endfunction

  // ==========================================================================
  // One cycle: drive, sample and compare, then the edge
  // ==========================================================================

  task automatic drive_model();
    model.free = ar_free;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      model.run[p]   = run[p];
      model.clear[p] = clear[p];
      model.done[p]  = rd_done[p];
      model.clean[p] = fill_clean[p];
      model.error[p] = fill_error[p];
      model.take[p]  = int'(take[p][0]) + int'(take[p][1]);
      for (int s = 0; s < RD_SRC_N; s++) begin
        model.valid[p][s] = req[p][s].valid;
        model.cls[p][s]   = int'(req[p][s].cls);
      end
    end
  endtask

  task automatic check(string what, logic ok);
    if (!ok) begin
      errors++;
      if (errors < 20) $error("cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic sample_and_compare();
    logic [NUM_PAIRS-1:0][RD_SRC_N-1:0] expected;
    drive_model();
    model.evaluate();
    if (trace_on) begin
      $display("cycle %0d run %b pointer %0d burst %0d waits %p tokens %p grant %0b %0d.%0d",
               cycle, run, model.pointer, model.burst, model.waits, model.tokens,
               model.grant_valid, model.grant_pair, model.grant_source);
    end
    expected = '0;
    if (model.grant_valid) expected[model.grant_pair][model.grant_source] = 1'b1;
    check($sformatf("grant %h, expected %h", grant, expected), grant === expected);
    check("issue valid", issue.valid === model.grant_valid);
    if (model.grant_valid) begin
      check($sformatf("issue pair %b, expected pair %0d", issue.pair, model.grant_pair),
            issue.pair === NUM_PAIRS'(1 << model.grant_pair));
    end

    // Every requesting pair offers its own choice of source, granted or not
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (model.valid[p][0] || model.valid[p][1] || model.valid[p][2]) begin
        int s;
        s = model.source_of(p);
        check($sformatf("pair %0d offers kind %0d, expected %0d", p, issue.offer[p].kind, s),
              issue.offer[p].kind === AXI_KIND_W'(s));
        check($sformatf("pair %0d offer address", p), issue.offer[p].addr === req[p][s].addr);
        check($sformatf("pair %0d offer size", p), issue.offer[p].size === req[p][s].size);
      end
    end
    for (int p = 0; p < NUM_PAIRS; p++) begin
      holds_seen += int'(model.requesting(p) && !model.demoted(p) && model.held(p));
      held_turns_seen += int'(p == model.pointer && model.requesting(p) && model.held(p) &&
                              model.grant_valid);
      check($sformatf("pair %0d proven %b, expected %b", p, proven[p], model.proven[p]),
            proven[p] === model.proven[p]);
      check($sformatf("pair %0d tokens %0d, expected %0d", p, tokens[p], model.tokens[p]),
            tokens[p] === 4'(model.tokens[p]));
      check($sformatf("pair %0d demoted", p), demoted[p] === (model.tokens[p] < model.depth));
      check($sformatf("pair %0d overdraw", p), overdraw[p] === model.overdraw[p]);
      overdraw_pulses += int'(overdraw[p]);
    end

    // Grants to others while waiting, measured without the model
    if (model.grant_valid) begin
      grants_total++;
      grants_overridden += int'(model.overridden);
      grants_demoted += int'(model.demoted_grant);
      for (int p = 0; p < NUM_PAIRS; p++) begin
        if (p == model.grant_pair || !model.waiting(p)) begin
          others_granted[p] = 0;
        end else begin
          others_granted[p]++;
          if (others_granted[p] > max_others_granted) max_others_granted = others_granted[p];
        end
      end
    end else begin
      for (int p = 0; p < NUM_PAIRS; p++) begin
        if (!model.waiting(p)) others_granted[p] = 0;
      end
    end
  endtask

  task automatic after_edge();
    clear = '0;
    take  = '0;
    if (drop_pending) begin
      if (source_state[drop_pair][drop_source] != SOURCE_REQUEST) begin
        req[drop_pair][drop_source].valid = 1'b0;
      end
      drop_pending = 1'b0;
    end
    complete_reads();
  endtask

  // Runs after the comparison, before the clock edge
  task automatic accept_grant();
    if (model.grant_valid) begin
      mln_read_job_t read;
      int            p;
      int            s;
      p                  = model.grant_pair;
      s                  = model.grant_source;
      source_state[p][s] = stream_pairs[p] ? SOURCE_IDLE : SOURCE_FLIGHT;
      drop_pending       = 1'b1;
      drop_pair          = p;
      drop_source        = s;
      read.pair          = p;
      read.source        = s;
      read.first_beat    = cycle + 1 + l2_latency;
      read.error         = failing_pairs[p] || ($urandom_range(0, 99) < read_error_percent);
      grant_cycle[p][s]  = cycle;
      reads.push_back(read);
    end
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (model.tokens[p] < model.depth && model.timer[p] >= model.period - 1) refills_seen++;
    end
    model.commit();
  endtask

  task automatic step(bit first_after_reset = 1'b0);
    #(SAMPLE_DELAY - DRIVE_DELAY);
    if (first_after_reset) begin
      check("no grant in the first cycle after reset", grant[0][RD_KIND_FILL0] === 1'b1);
    end
    sample_and_compare();
    accept_grant();
    @(posedge clk);
    #(DRIVE_DELAY);
    after_edge();
  endtask

  // ==========================================================================
  // Setup
  // ==========================================================================

  task automatic apply_reset(int cycles);
    rst_n   = 1'b0;
    ar_free = 1'b0;
    run     = '0;
    clear   = '0;
    take    = '0;
    rd_done    = '0;
    fill_clean = '0;
    fill_error = '0;
    reset_sources();
    model.reset();
    repeat (cycles) begin
      @(posedge clk);
      #(DRIVE_DELAY);
      check("grant during reset", grant === '0);
      check("tokens not full during reset", tokens[0] === cfg.bucket_depth);
    end
    rst_n = 1'b1;
  endtask

  task automatic set_config(int weights[NUM_PAIRS], int depth, int refill);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      cfg.weight[p]   = 3'(weights[p]);
      model.weight[p] = weights[p];
    end
    cfg.bucket_depth  = 4'(depth);
    cfg.refill_period = 16'(refill);
    model.depth       = depth;
    model.period      = refill;
  endtask

  // ==========================================================================
  // Test: random traffic against the model
  // ==========================================================================

  task automatic test_random(int cycles, bit with_resets);
    int weights[NUM_PAIRS];
    for (int phase = 0; phase < 4; phase++) begin
      foreach (weights[p]) weights[p] = $urandom_range(1, 4);
      // The last phase has a shallow, slow bucket so that it runs dry
      if (phase == 3) set_config(weights, $urandom_range(1, 3), $urandom_range(100, 300));
      else set_config(weights, $urandom_range(1, 15), $urandom_range(1, 40));
      apply_reset(3);
      @(posedge clk);
      #(DRIVE_DELAY);
      l2_latency         = 20;
      read_error_percent = 30;
      for (int n = 0; n < cycles; n++) begin
        ar_free = ($urandom_range(0, 9) < 8);
        for (int p = 0; p < NUM_PAIRS; p++) begin
          // Pair leaves RUN for a while and gets its clear before it returns
          if (run[p] && $urandom_range(0, 399) == 0) begin
            run[p] = 1'b0;
          end else if (!run[p] && $urandom_range(0, 29) == 0) begin
            clear[p] = 1'b1;
          end else if (!run[p] && !clear[p] && $urandom_range(0, 9) == 0) begin
            run[p] = 1'b1;
          end
          if ($urandom_range(0, 79) == 0) take[p] = 2'($urandom_range(1, 3));
          for (int s = 0; s < RD_SRC_N; s++) begin
            if (source_state[p][s] == SOURCE_IDLE && $urandom_range(0, 5) == 0) begin
              if (s == RD_KIND_DEV) begin
                request(p, s, RD_CLASS_DEVICE, ADDR_W'({$urandom, $urandom}),
                        mln_size_e'($urandom_range(0, 3)));
              end else begin
                request(p, s, mln_rd_class_e'($urandom_range(1, 3)),
                        ADDR_W'({$urandom, $urandom}) & ~ADDR_W'(31), SIZE_8);
              end
            end
          end
        end
        l2_latency = $urandom_range(3, 24);
        if (with_resets && $urandom_range(0, 1499) == 0) begin
          #1 apply_reset($urandom_range(1, 4));
          run     = '1;
          ar_free = 1'b1;
          request(0, RD_KIND_FILL0, RD_CLASS_DEMAND, ADDR_W'('h1000), SIZE_8);
          step(1'b1);
          resets_done++;
          continue;
        end
        step();
      end
    end
    check("random traffic made no grant", grants_total > 100);
    check("random traffic never used the deadline override", grants_overridden > 0);
    check("random traffic never granted a demoted pair", grants_demoted > 0);
    check("random traffic never overdrew a bucket", overdraw_pulses > 0);
    check("random traffic never refilled a bucket", refills_seen > 0);
    check("reset test made no reset", !with_resets || resets_done > 0);
    check("random traffic never held an unproven pair", holds_seen > 0);
    check("random traffic never passed a held pair at the turn", held_turns_seen > 0);
    read_error_percent = 0;
    $display(
        "random: %0d grants, %0d overridden, %0d demoted, %0d overdraws, %0d refills, max wait %0d",
        grants_total, grants_overridden, grants_demoted, overdraw_pulses, refills_seen,
        max_others_granted);
    $display("random: %0d cycles with an unproven pair held", holds_seen);
  endtask

  // ==========================================================================
  // Test: weights 4,1,1,1 and three pairs starting to wait together
  // ==========================================================================

  task automatic test_r7();
    int weights          [NUM_PAIRS] = '{4, 1, 1, 1};
    int grants_until     [NUM_PAIRS];
    int started;
    int worst;
    int pair0_grants = 0;
    set_config(weights, 8, 256);
    apply_reset(3);
    @(posedge clk);
    #(DRIVE_DELAY);
    l2_latency   = 1;
    run          = '1;
    ar_free      = 1'b1;

    // Pair 0 asks again before its reads end, which only the hold keeps
    // within the read counter, so it starts with a failed fill
    failing_pairs = 4'b0001;
    request(0, RD_KIND_FILL0, RD_CLASS_DEMAND, 40'h0, SIZE_8);
    while (source_state[0][RD_KIND_FILL0] != SOURCE_IDLE) step();
    failing_pairs = '0;

    started      = 0;
    stream_pairs = 4'b0001;
    worst        = 0;
    foreach (grants_until[p]) grants_until[p] = 0;

    // Pair 0 streams on its three sources; pairs 1 to 3 join after its first grant
    for (int n = 0; n < 40; n++) begin
      for (int s = 0; s < RD_SRC_N; s++) begin
        if (source_state[0][s] == SOURCE_IDLE) begin
          request(0, s, (s == RD_KIND_DEV) ? RD_CLASS_DEVICE : RD_CLASS_DEMAND, 40'(n * 64),
                  SIZE_8);
        end
      end
      if (pair0_grants == 1 && started == 0) begin
        started = 1;
        for (int p = 1; p < NUM_PAIRS; p++)
        request(p, RD_KIND_FILL0, RD_CLASS_DEMAND, 40'(p * 4096), SIZE_8);
      end
      #(SAMPLE_DELAY - DRIVE_DELAY);
      sample_and_compare();
      if (model.grant_valid && model.grant_pair == 0) pair0_grants++;
      if (started == 1 && model.grant_valid) begin
        for (int p = 1; p < NUM_PAIRS; p++) begin
          if (grants_until[p] >= 0) begin
            grants_until[p]++;
            if (model.grant_pair == p) begin
              if (grants_until[p] > worst) worst = grants_until[p];
              grants_until[p] = -1;
            end
          end
        end
      end
      accept_grant();
      @(posedge clk);
      #(DRIVE_DELAY);
      after_edge();
    end
    for (int p = 1; p < NUM_PAIRS; p++) begin
      check($sformatf("pair %0d never granted", p), grants_until[p] == -1);
    end
    check($sformatf("worst wait %0d grants, bound 4", worst), worst <= 4 && worst > 0);
    stream_pairs = '0;
    $display("r7: worst wait of pairs 1 to 3 is %0d grants, own grant included", worst);
  endtask

  // The same pattern without the override must break the bound, or the
  // scenario above would not exercise it.
  task automatic test_r7_plain_model();
    arbiter_model plain;
    int           grants_until[NUM_PAIRS];
    int           worst;
    plain             = new();
    plain.deadline_on = 0;
    plain.weight      = '{4, 1, 1, 1};
    plain.reset();
    plain.free = 1'b1;
    foreach (plain.run[p]) plain.run[p] = 1'b1;
    foreach (grants_until[p]) grants_until[p] = 0;
    worst             = 0;
    plain.valid[0][0] = 1'b1;
    plain.evaluate();
    plain.commit();
    for (int p = 1; p < NUM_PAIRS; p++) plain.valid[p][0] = 1'b1;
    for (int n = 0; n < 12; n++) begin
      plain.evaluate();
      for (int p = 1; p < NUM_PAIRS; p++) begin
        if (grants_until[p] >= 0) begin
          grants_until[p]++;
          if (plain.grant_pair == p) begin
            if (grants_until[p] > worst) worst = grants_until[p];
            grants_until[p]   = -1;
            plain.valid[p][0] = 1'b0;
          end
        end
      end
      plain.commit();
    end
    check($sformatf("plain weighted choice gave worst wait %0d, expected 6", worst), worst == 6);
    $display("r7: plain weighted round-robin would give a worst wait of %0d grants", worst);
  endtask

  // ==========================================================================
  // Test: error storm on pair 0, all eight fill slots within three cycles
  // ==========================================================================

  task automatic test_storm();
    int weights       [NUM_PAIRS] = '{1, 1, 1, 1};
    int order         [        $];
    int worst_latency;
    int victim_grants;
    set_config(weights, 8, 256);
    apply_reset(3);
    @(posedge clk);
    #(DRIVE_DELAY);
    l2_latency = 20;
    run        = '1;
    ar_free    = 1'b1;

    // Pair 0 takes a token a cycle before the storm
    take[0]    = 2'b01;
    step();

    for (int n = 0; n < 80; n++) begin
      if (n == 0) begin
        request(0, 0, RD_CLASS_REFETCH, 40'h0000_0000, SIZE_8);
        request(0, 1, RD_CLASS_DEMAND, 40'h0000_0040, SIZE_8);
      end else if (n == 1) begin
        request(1, 0, RD_CLASS_DEMAND, 40'h0001_0000, SIZE_8);
        request(1, 1, RD_CLASS_PREFETCH, 40'h0001_0040, SIZE_8);
        request(2, 0, RD_CLASS_DEMAND, 40'h0002_0000, SIZE_8);
        request(2, 1, RD_CLASS_PREFETCH, 40'h0002_0040, SIZE_8);
      end else if (n == 2) begin
        request(3, 0, RD_CLASS_DEMAND, 40'h0003_0000, SIZE_8);
        request(3, 1, RD_CLASS_PREFETCH, 40'h0003_0040, SIZE_8);
      end
      #(SAMPLE_DELAY - DRIVE_DELAY);
      sample_and_compare();
      if (model.grant_valid) order.push_back(model.grant_pair * 10 + model.grant_source);
      accept_grant();
      @(posedge clk);
      #(DRIVE_DELAY);
      after_edge();
    end

    // Grant order: pair 0 once (alone, demoted), the six victims, then
    // pair 0 again after its first read completed
    check($sformatf("storm made %0d grants, expected 8", order.size()), order.size() == 8);
    if (order.size() == 8) begin
      check("first grant is not pair 0 slot 0", order[0] == 0);
      check("last grant is not pair 0 slot 1", order[7] == 1);
      victim_grants = 0;
      for (int i = 1; i < 7; i++) if (order[i] / 10 != 0) victim_grants++;
      check("victims not granted back to back", victim_grants == 6);
    end
    check("second pair 0 read granted before its first completed",
          last_beat_cycle[0][0] >= 0 && last_beat_cycle[0][1] > last_beat_cycle[0][0] + 20);

    // Request to line valid (the cycle after the last beat) for every victim
    worst_latency = 0;
    for (int p = 1; p < NUM_PAIRS; p++) begin
      for (int s = 0; s < FILL_SLOTS; s++) begin
        int latency;
        latency = last_beat_cycle[p][s] + 1 - request_cycle[p][s];
        check($sformatf("victim pair %0d slot %0d fill took %0d cycles, limit 48", p, s, latency),
              last_beat_cycle[p][s] >= 0 && latency <= 48);
        if (latency > worst_latency) worst_latency = latency;
      end
    end
    $write("storm: grant order (pair, slot):");
    foreach (order[i]) $write(" %0d.%0d", order[i] / 10, order[i] % 10);
    $display("");
    $display("storm: worst victim fill latency %0d cycles (limit 48)", worst_latency);
  endtask

  // ==========================================================================
  // Test: one read in flight for a pair that has not proven itself
  // ==========================================================================

  task automatic run_cycles(int count);
    repeat (count) step();
  endtask

  // Both fill slots of one pair request together; returns the cycles from
  // the first grant to the second and whether the second waited for the
  // first read to end
  task automatic two_fills(int p, output int gap, output bit waited);
    request(p, RD_KIND_FILL0, RD_CLASS_DEMAND, 40'(p * 'h1_0000), SIZE_8);
    request(p, RD_KIND_FILL1, RD_CLASS_PREFETCH, 40'(p * 'h1_0000 + 'h40), SIZE_8);
    for (int n = 0; n < 60 && source_state[p][RD_KIND_FILL1] == SOURCE_REQUEST; n++) step();
    while (source_state[p][RD_KIND_FILL0] != SOURCE_IDLE ||
           source_state[p][RD_KIND_FILL1] != SOURCE_IDLE) begin
      step();
    end
    gap    = grant_cycle[p][RD_KIND_FILL1] - grant_cycle[p][RD_KIND_FILL0];
    waited = grant_cycle[p][RD_KIND_FILL1] > last_beat_cycle[p][RD_KIND_FILL0];
  endtask

  task automatic test_proven();
    int weights[NUM_PAIRS] = '{1, 1, 1, 1};
    int gap;
    bit waited;
    set_config(weights, 8, 256);
    apply_reset(3);
    @(posedge clk);
    #(DRIVE_DELAY);
    l2_latency = 6;
    run        = '1;
    ar_free    = 1'b1;

    // No pair proven yet: both reads go out back to back
    two_fills(0, gap, waited);
    check($sformatf("no pair proven: second grant %0d cycles after the first", gap), gap == 1);

    // Pair 0 is proven now. Pair 1 is held only once a fill has failed.
    failing_pairs = 4'b0010;
    two_fills(1, gap, waited);
    check("unproven pair 1 held before its first failed fill", !waited);
    two_fills(1, gap, waited);
    check("failed unproven pair 1 had two reads in flight", waited);
    two_fills(1, gap, waited);
    check("pair 1 proven by a read with an error", waited);

    // A clean read proves pair 1
    failing_pairs = '0;
    two_fills(1, gap, waited);
    check("unproven pair 1 had two reads in flight before its clean read", waited);
    two_fills(1, gap, waited);
    check($sformatf("proven pair 1: second grant %0d cycles after the first", gap), gap == 1);

    // The pair clear takes the proof and the failed fill away, so a
    // healthy pair is not held after it
    clear[1] = 1'b1;
    step();
    two_fills(1, gap, waited);
    check("pair 1 held after a pair clear with no failed fill", !waited);

    // A held pair is not waiting, so a proven pair is served meanwhile
    failing_pairs = 4'b0100;
    two_fills(2, gap, waited);
    check("pair 2 held before its first failed fill", !waited);
    reset_sources();
    request(2, RD_KIND_FILL0, RD_CLASS_DEMAND, 40'h2_0000, SIZE_8);
    request(2, RD_KIND_FILL1, RD_CLASS_DEMAND, 40'h2_0040, SIZE_8);
    step();
    request(1, RD_KIND_FILL0, RD_CLASS_DEMAND, 40'h1_8000, SIZE_8);
    request(1, RD_KIND_FILL1, RD_CLASS_DEMAND, 40'h1_8040, SIZE_8);
    run_cycles(4);
    check("proven pair 1 not served while pair 2 was held",
          grant_cycle[1][RD_KIND_FILL0] >= 0 && grant_cycle[1][RD_KIND_FILL1] >= 0);
    check("held pair 2 granted its second read", grant_cycle[2][RD_KIND_FILL1] < 0);
    run_cycles(60);
    failing_pairs = '0;
    $display("proven: hold of unproven pairs checked");
  endtask

  // ==========================================================================
  // Test: held pair at the round-robin turn
  // ==========================================================================

  task automatic test_held_turn();
    int weights[NUM_PAIRS] = '{4, 1, 1, 1};
    int turn_cycle;
    int other_grants;
    set_config(weights, 8, 256);
    apply_reset(3);
    @(posedge clk);
    #(DRIVE_DELAY);
    l2_latency = 20;
    run        = '1;
    ar_free    = 1'b1;

    // Pair 1 proven, pair 0 with a failed fill
    request(1, RD_KIND_FILL0, RD_CLASS_DEMAND, 40'h1_0000, SIZE_8);
    while (source_state[1][RD_KIND_FILL0] != SOURCE_IDLE) step();
    failing_pairs = 4'b0001;
    request(0, RD_KIND_FILL0, RD_CLASS_DEMAND, 40'h0_0000, SIZE_8);
    while (source_state[0][RD_KIND_FILL0] != SOURCE_IDLE) step();
    failing_pairs = '0;

    // Pair 0 is granted a fill and keeps the turn, then asks for a device
    // load while the fill is in flight and the other pairs request
    request(0, RD_KIND_FILL0, RD_CLASS_DEMAND, 40'h0_0040, SIZE_8);
    step();
    request(0, RD_KIND_DEV, RD_CLASS_DEVICE, 40'h8000_0000, SIZE_8);
    for (int p = 1; p < NUM_PAIRS; p++) begin
      request(p, RD_KIND_FILL0, RD_CLASS_DEMAND, 40'(p * 'h1_0000 + 'h80), SIZE_8);
    end
    check("turn not at pair 0 with grants left",
          model.pointer == 0 && model.burst < model.weight[0]);
    check("pair 0 not held with a request", model.held(0) && model.requesting(0));

    // Another pair is granted in the same cycle, and every cycle after it
    // until the other pairs are served
    turn_cycle   = cycle;
    other_grants = 0;
    repeat (NUM_PAIRS - 1) begin
      step();
      if (model.grant_valid && model.grant_pair != 0) other_grants++;
    end
    check("no other pair granted while pair 0 held the turn",
          grant_cycle[1][RD_KIND_FILL0] == turn_cycle);
    check($sformatf("%0d grants to other pairs in %0d cycles", other_grants, NUM_PAIRS - 1),
          other_grants == NUM_PAIRS - 1);
    check("held pair 0 granted its device load", grant_cycle[0][RD_KIND_DEV] < 0);
    run_cycles(80);
    check("pair 0 never granted its device load", grant_cycle[0][RD_KIND_DEV] >= 0);
    $display("held_turn: turn passed over the held pair in cycle %0d", turn_cycle);
  endtask

  // ==========================================================================
  // Test: healthy pair after a pair clear
  // ==========================================================================

  task automatic test_healthy_after_clear();
    int weights[NUM_PAIRS] = '{1, 1, 1, 1};
    int request_at;
    int others;
    set_config(weights, 8, 256);
    apply_reset(3);
    @(posedge clk);
    #(DRIVE_DELAY);
    l2_latency = 20;
    run        = '1;
    ar_free    = 1'b1;

    // Every pair proven, then pair 2 is cleared
    for (int p = 0; p < NUM_PAIRS; p++) begin
      request(p, RD_KIND_FILL0, RD_CLASS_DEMAND, 40'(p * 'h1_0000), SIZE_8);
    end
    run_cycles(60);
    clear[2] = 1'b1;
    step();

    // Pair 2's first fill goes out, then every source of the other pairs
    // requests while that fill is in flight
    request(2, RD_KIND_FILL0, RD_CLASS_DEMAND, 40'h2_0040, SIZE_8);
    while (source_state[2][RD_KIND_FILL0] == SOURCE_REQUEST) step();
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (p != 2) begin
        request(p, RD_KIND_FILL0, RD_CLASS_DEMAND, 40'(p * 'h1_0000 + 'h40), SIZE_8);
        request(p, RD_KIND_FILL1, RD_CLASS_DEMAND, 40'(p * 'h1_0000 + 'h80), SIZE_8);
        request(p, RD_KIND_DEV, RD_CLASS_DEVICE, 40'(p * 'h1_0000 + 'h8000_0000), SIZE_8);
      end
    end

    // Its second fill must wait no more than three grants to others
    request(2, RD_KIND_FILL1, RD_CLASS_DEMAND, 40'h2_0080, SIZE_8);
    request_at = cycle;
    check("pair 2 unproven with a read in flight", !model.proven[2] && model.flight[2] != 0);
    others = 0;
    while (source_state[2][RD_KIND_FILL1] == SOURCE_REQUEST) begin
      step();
      if (model.grant_valid && model.grant_pair != 2) others++;
    end
    check($sformatf("pair 2 saw %0d grants to others, bound 3", others), others <= 3);
    check("pair 2 waited for its first fill to end",
          source_state[2][RD_KIND_FILL0] == SOURCE_FLIGHT);
    run_cycles(120);
    $display("healthy_after_clear: second fill granted %0d cycles after its request, %0d others",
             grant_cycle[2][RD_KIND_FILL1] - request_at, others);
  endtask

  // ==========================================================================
  // Test: token refill timing, overdraw and clear
  // ==========================================================================

  task automatic expect_tokens(int p, int value, bit below);
    #(SAMPLE_DELAY - DRIVE_DELAY);
    check($sformatf("pair %0d tokens %0d, expected %0d", p, tokens[p], value),
          tokens[p] == 4'(value));
    check($sformatf("pair %0d demoted %0b, expected %0b", p, demoted[p], below),
          demoted[p] == below);
    sample_and_compare();
    accept_grant();
    @(posedge clk);
    #(DRIVE_DELAY);
    after_edge();
  endtask

  task automatic test_refill();
    int weights[NUM_PAIRS] = '{1, 1, 1, 1};
    set_config(weights, 4, 10);
    apply_reset(3);
    @(posedge clk);
    #(DRIVE_DELAY);
    run = '1;

    // One take: back to full exactly P cycles after the drop shows
    expect_tokens(0, 4, 0);
    take[0] = 2'b01;
    expect_tokens(0, 4, 0);
    for (int n = 0; n < 10; n++) expect_tokens(0, 3, 1);
    expect_tokens(0, 4, 0);

    // Two in one cycle, then one more while the timer runs
    take[1] = 2'b11;
    expect_tokens(1, 4, 0);
    for (int n = 0; n < 4; n++) expect_tokens(1, 2, 1);
    take[1] = 2'b10;
    expect_tokens(1, 2, 1);
    for (int n = 0; n < 5; n++) expect_tokens(1, 1, 1);
    for (int n = 0; n < 10; n++) expect_tokens(1, 2, 1);
    for (int n = 0; n < 10; n++) expect_tokens(1, 3, 1);
    expect_tokens(1, 4, 0);

    // Empty the bucket without an overdraw
    take[2] = 2'b11;
    expect_tokens(2, 4, 0);
    take[2] = 2'b11;
    expect_tokens(2, 2, 1);
    for (int n = 0; n < 8; n++) expect_tokens(2, 0, 1);
    check("overdraw before a take from the empty bucket", overdraw[2] == 1'b0);

    // A refill and a take in the same cycle cancel
    take[2] = 2'b01;
    expect_tokens(2, 0, 1);
    check("take with a token arriving counted as overdraw", overdraw[2] == 1'b0);

    // The next take overdraws, and no refill follows until the clear
    take[2] = 2'b01;
    expect_tokens(2, 0, 1);
    check("no overdraw pulse after a take from an empty bucket", overdraw[2] == 1'b1);
    expect_tokens(2, 0, 1);
    check("overdraw longer than one cycle", overdraw[2] == 1'b0);
    for (int n = 0; n < 30; n++) expect_tokens(2, 0, 1);

    // Clear refills at once
    clear[2] = 1'b1;
    expect_tokens(2, 0, 1);
    expect_tokens(2, 4, 0);

    // Refills run again after the clear
    take[2] = 2'b01;
    expect_tokens(2, 4, 0);
    for (int n = 0; n < 10; n++) expect_tokens(2, 3, 1);
    expect_tokens(2, 4, 0);

    // Period of one refills every cycle
    set_config(weights, 4, 1);
    take[3] = 2'b11;
    expect_tokens(3, 4, 0);
    expect_tokens(3, 2, 1);
    expect_tokens(3, 3, 1);
    expect_tokens(3, 4, 0);
    $display("refill: timing, overdraw and clear checked");
  endtask

  // ==========================================================================
  // Test: each weight from 1 to 4 used up while another pair waits
  // ==========================================================================

  // Pair 1 starts to ask after the first grant to pair 0, so its wait count
  // stays below the deadline and pair 0 keeps the grant for its whole weight
  task automatic test_weights();
    int weights[NUM_PAIRS];
    for (int weight = 1; weight <= 4; weight++) begin
      int pair0_run;
      int first_run;
      bit pair1_asks;

      weights = '{weight, 1, 1, 1};
      set_config(weights, 8, 256);
      apply_reset(3);
      @(posedge clk);
      #(DRIVE_DELAY);
      l2_latency   = 1;
      run          = '1;
      ar_free      = 1'b1;
      stream_pairs = 4'b0011;
      pair0_run    = 0;
      first_run    = -1;
      pair1_asks   = 1'b0;

      for (int n = 0; n < 40 && first_run < 0; n++) begin
        for (int s = 0; s < RD_SRC_N; s++) begin
          mln_rd_class_e class_value;
          class_value = (s == RD_KIND_DEV) ? RD_CLASS_DEVICE : RD_CLASS_DEMAND;
          if (source_state[0][s] == SOURCE_IDLE) request(0, s, class_value, 40'(n * 64), SIZE_8);
          if (pair1_asks && source_state[1][s] == SOURCE_IDLE) begin
            request(1, s, class_value, 40'('h10_0000 + n * 64), SIZE_8);
          end
        end
        #(SAMPLE_DELAY - DRIVE_DELAY);
        sample_and_compare();
        if (model.grant_valid) begin
          if (model.grant_pair == 0) pair0_run++;
          else first_run = pair0_run;
        end
        pair1_asks = pair0_run > 0;
        accept_grant();
        @(posedge clk);
        #(DRIVE_DELAY);
        after_edge();
      end

      check($sformatf("weight %0d: pair 0 held the grant %0d times", weight, first_run),
            first_run == weight);
      $display("weights: weight %0d gave pair 0 a run of %0d grants", weight, first_run);
    end
    stream_pairs = '0;
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    string test_name;
    errors             = 0;
    grants_total       = 0;
    grants_overridden  = 0;
    grants_demoted     = 0;
    overdraw_pulses    = 0;
    refills_seen       = 0;
    max_others_granted = 0;
    resets_done        = 0;
    stream_pairs       = '0;
    model              = new();
    cfg                = '0;
    req                = '0;
    run                = '0;
    clear              = '0;
    take               = '0;
    rd_done            = '0;
    fill_clean         = '0;
    fill_error         = '0;
    failing_pairs      = '0;
    read_error_percent = 0;
    holds_seen         = 0;
    held_turns_seen    = 0;
    ar_free            = 1'b0;
    l2_latency         = 20;
    rst_n              = 1'b1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    trace_on = $test$plusargs("trace");
    case (test_name)
      "all", "random", "reset", "r7", "storm", "refill", "weights", "proven", "held_turn",
          "healthy_after_clear": ;
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    // Reset falls after time zero so that an asynchronous reset edge is seen
    // also when the design starts from a random state
    #1 rst_n = 1'b0;
    #(DRIVE_DELAY - 1);

    if (test_name == "random" || test_name == "all") test_random(5000, 0);
    if (test_name == "reset" || test_name == "all") test_random(5000, 1);
    if (test_name == "r7" || test_name == "all") begin
      test_r7();
      test_r7_plain_model();
    end
    if (test_name == "storm" || test_name == "all") test_storm();
    if (test_name == "refill" || test_name == "all") test_refill();
    if (test_name == "weights" || test_name == "all") test_weights();
    if (test_name == "proven" || test_name == "all") test_proven();
    if (test_name == "held_turn" || test_name == "all") test_held_turn();
    if (test_name == "healthy_after_clear" || test_name == "all") test_healthy_after_clear();

    check($sformatf("a pair waited %0d grants for others, bound 3", max_others_granted),
          max_others_granted <= 3);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule

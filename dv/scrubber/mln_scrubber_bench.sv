// ============================================================================
// mln_scrubber_bench.sv : scrubber with cache and golden models and reference
// ============================================================================

module mln_scrubber_bench
  import mln_pkg::*;
#(
  parameter bit GOLDEN_EN = 1'b1
) (
  input  logic        clk_i,
  input  logic        rst_ni,
  input  logic [15:0] interval_i,
  input  logic        clear_i,
  input  logic        pause_i,
  input  int          busy_percent_i,
  input  int          urgent_percent_i,
  input  int          ready_low_percent_i,
  input  int          fault_percent_i,
  input  int          golden_busy_percent_i,
  input  int          golden_delay_i,
  output int          phase_o,
  output int          sweeps_o,
  output int          errors_o
);

  localparam int ROW_LAST           = CACHE_ROWS - 1;
  localparam int TARGET_LAST        = GOLDEN_WORDS - 1;
  localparam int GOLDEN_INIT_CYCLES = 64;
  localparam int EXTRA_CYCLES       = GOLDEN_EN ? GOLDEN_WORDS + 5 : 0;

  localparam int PHASE_ROWS   = 0;
  localparam int PHASE_DRAIN  = 1;
  localparam int PHASE_GOLDEN = 2;

  // ==========================================================================
  // DUT
  // ==========================================================================

  mln_cfg_t              cfg;
  mln_scrub_req_t        row_req;
  logic                  cache_ack;
  mln_event_t            cache_event_q;
  mln_golden_scrub_req_t golden_req;
  logic                  golden_ack;
  mln_event_t            golden_event_q;
  mln_event_t            fcu_event;
  logic                  sweep_done;

  always_comb begin
    cfg                = '0;
    cfg.scrub_interval = interval_i;
  end

  mln_scrubber #(
    .GOLDEN_EN(GOLDEN_EN)
  ) u_dut (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .cfg_i                  (cfg),
    .ctrl_scrub_clear_i     (clear_i),
    .ctrl_scrub_pause_i     (GOLDEN_EN ? pause_i : 1'b0),
    .scrub_icache_req_o     (row_req),
    .icache_scrub_ack_i     (cache_ack),
    .icache_scrub_event_i   (cache_event_q),
    .scrub_golden_req_o     (golden_req),
    .golden_scrub_ack_i     (GOLDEN_EN ? golden_ack : 1'b0),
    .golden_scrub_event_i   (GOLDEN_EN ? golden_event_q : '0),
    .scrub_fcu_event_o      (fcu_event),
    .scrub_ctrl_sweep_done_o(sweep_done)
  );

  // ==========================================================================
  // Cache and golden file models
  // ==========================================================================

  typedef struct {
    mln_event_t finding;
    longint     due;
  } timed_finding_t;

  // Array use by the fetch pipeline, a fill row that has waited, and event
  // queue room, each decided one edge ahead
  logic busy_q;
  logic urgent_q;
  logic ready_q;
  logic golden_busy_q;
  int   golden_init_q;

  // A forced read is always taken while the event queue has room
  assign cache_ack  = rst_ni && row_req.valid && ready_q && (row_req.forced || !busy_q);
  assign golden_ack = rst_ni && golden_req.valid && (golden_init_q == 0) && !golden_busy_q;

  timed_finding_t cache_queue[$];
  timed_finding_t golden_queue[$];
  int             row_faults[CACHE_ROWS];
  int             target_faults[GOLDEN_WORDS];

  function automatic bit chance(int percent);
    return int'($urandom_range(99)) < percent;
  endfunction

  function automatic void plant_random();
    foreach (row_faults[r]) if (chance(fault_percent_i)) row_faults[r] = int'($urandom_range(1, 4));
    foreach (target_faults[k]) if (chance(fault_percent_i)) target_faults[k] = int'($urandom_range(1, 2));
  endfunction

  function automatic void plant_row(int row, int ways);
    row_faults[row] = ways;
  endfunction

  function automatic void plant_target(int target, int kind);
    target_faults[target] = kind;
  endfunction

  // Findings of one read: a tag finding is one event, a data finding one per way
  function automatic void read_row(int row, longint due);
    timed_finding_t item;
    int             count;
    count = row_faults[row];
    row_faults[row] = 0;
    for (int w = 0; w < count; w++) begin
      item.finding          = '0;
      item.finding.valid    = 1'b1;
      item.finding.set      = SET_W'(row >> 1);
      item.due              = due;
      if (count == 1 && chance(50)) begin
        item.finding.kind     = EVT_SCRUB_TAG;
        item.finding.syndrome = 8'($urandom_range(1, 15));
        item.finding.addr     = ADDR_W'(row) << 5;
      end else begin
        item.finding.kind     = EVT_SCRUB_DATA;
        item.finding.way      = WAY_W'(w);
        item.finding.syndrome = 8'($urandom_range(1, 255));
        item.finding.addr     = {27'($urandom), 8'(row), 5'd0};
      end
      cache_queue.push_back(item);
    end
  endfunction

  function automatic void read_target(int target, longint due);
    timed_finding_t item;
    if (target_faults[target] != 0) begin
      item.finding          = '0;
      item.finding.valid    = 1'b1;
      item.finding.kind     = (target_faults[target] == 1) ? EVT_GOLDEN_SINGLE : EVT_GOLDEN_DOUBLE;
      item.finding.syndrome = 8'($urandom_range(1, 255));
      item.finding.set      = SET_W'(target);
      item.due              = due;
      golden_queue.push_back(item);
      target_faults[target] = 0;
    end
  endfunction

  // ==========================================================================
  // Reference
  // ==========================================================================

  longint now;
  int     phase;
  int     expected_row;
  int     expected_target;
  int     age;
  longint drain_since;
  bit     done_expected;
  longint sweep_start;
  longint slack;
  int     interval_max;
  int     interval_last;

  // Statistics read by the test
  int     sweeps;
  int     errors;
  longint last_sweep;
  longint last_bound;
  longint max_margin;
  int     forced_reads;
  int     held_reads;
  int     findings_in;
  int     findings_out;
  int     golden_paused;

  assign phase_o  = phase;
  assign sweeps_o = sweeps;
  assign errors_o = errors;

  function automatic void check(string what, bit ok);
    if (!ok) begin
      errors++;
      if (errors < 20) $display("ERROR %s bench, cycle %0d: %s", GOLDEN_EN ? "full" : "rows", now, what);
    end
  endfunction

  function automatic void restart_sweep(longint first_cycle);
    phase           = PHASE_ROWS;
    expected_row    = 0;
    expected_target = 0;
    age             = 0;
    sweep_start     = first_cycle;
    slack           = 0;
    interval_max    = interval_i;
  endfunction

  function automatic void compare_events();
    mln_event_t expected;
    check("cache and golden findings in one cycle", !(cache_event_q.valid && golden_event_q.valid));
    expected = '0;
    if (cache_event_q.valid) expected = cache_event_q;
    else if (golden_event_q.valid) expected = golden_event_q;
    check($sformatf("event %p, expected %p", fcu_event, expected), fcu_event === expected);
    findings_in += int'(cache_event_q.valid) + int'(golden_event_q.valid);
    findings_out += int'(fcu_event.valid === 1'b1);
  endfunction

  function automatic void compare_sweep_end();
    longint bound;
    check($sformatf("sweep done %b, expected %b", sweep_done, done_expected),
          sweep_done === done_expected);
    if (sweep_done === 1'b1) begin
      last_sweep = now - sweep_start;
      bound      = longint'(CACHE_ROWS) * (interval_max + 1) + EXTRA_CYCLES + slack;
      last_bound = bound;
      if (bound - last_sweep < max_margin || sweeps == 0) max_margin = bound - last_sweep;
      check($sformatf("sweep of %0d cycles, bound %0d", last_sweep, bound), last_sweep <= bound);
      sweeps++;
      sweep_start  = now;
      slack        = 0;
      interval_max = interval_i;
      plant_random();
    end
  endfunction

  function automatic void compare_requests();
    check("golden request in the build without golden file", GOLDEN_EN || golden_req.valid !== 1'b1);
    case (phase)
      PHASE_ROWS: begin
        check("row request missing", row_req.valid === 1'b1);
        check($sformatf("row %0d, expected %0d", row_req.row, expected_row),
              int'(row_req.row) == expected_row);
        check($sformatf("forced %b after %0d cycles, interval %0d", row_req.forced, age, interval_last),
              row_req.forced === (age >= interval_last));
        check("golden request while rows remain", golden_req.valid !== 1'b1);
      end
      PHASE_DRAIN: begin
        check("request while the cache drains", row_req.valid !== 1'b1 && golden_req.valid !== 1'b1);
      end
      default: begin
        check("row request during the golden scan", row_req.valid !== 1'b1);
        check($sformatf("golden request %b with pause %b", golden_req.valid, pause_i),
              golden_req.valid === !pause_i);
        if (golden_req.valid === 1'b1) begin
          check($sformatf("target %0d, expected %0d", golden_req.target, expected_target),
                int'(golden_req.target) == expected_target);
        end
      end
    endcase
  endfunction

  function automatic void advance();
    bit delay;
    delay = cache_event_q.valid || pause_i || (phase == PHASE_GOLDEN && !golden_ack);
    slack += longint'(delay);
    if (interval_i > interval_max) interval_max = interval_i;
    golden_paused += int'(phase == PHASE_GOLDEN && pause_i);

    done_expected = 1'b0;
    case (phase)
      PHASE_ROWS: begin
        if (cache_ack) begin
          if (expected_row == ROW_LAST) begin
            done_expected = !GOLDEN_EN;
            drain_since   = now;
            if (GOLDEN_EN) phase = PHASE_DRAIN;
          end
          expected_row = (expected_row + 1) % CACHE_ROWS;
          age          = 0;
        end else begin
          age++;
        end
      end
      PHASE_DRAIN: begin
        if (now - drain_since >= 5 && !cache_event_q.valid) phase = PHASE_GOLDEN;
      end
      default: begin
        if (golden_ack) begin
          if (expected_target == TARGET_LAST) begin
            done_expected   = 1'b1;
            phase           = PHASE_ROWS;
            expected_target = 0;
          end else begin
            expected_target++;
          end
        end
      end
    endcase

    if (clear_i) restart_sweep(now + 1);
  endfunction

  // ==========================================================================
  // Models at the edge
  // ==========================================================================

  function automatic void step_models();
    bit held;
    if (cache_ack) begin
      held = row_req.forced && urgent_q;
      forced_reads += int'(row_req.forced);
      held_reads += int'(held);
      read_row(row_req.row, now + (held ? 5 : 4));
    end
    if (golden_ack) read_target(golden_req.target, now + golden_delay_i);

    if (cache_queue.size() != 0 && cache_queue[0].due <= now + 1) begin
      cache_event_q <= cache_queue.pop_front().finding;
    end else begin
      cache_event_q <= '0;
    end
    if (golden_queue.size() != 0 && golden_queue[0].due <= now + 1) begin
      golden_event_q <= golden_queue.pop_front().finding;
    end else begin
      golden_event_q <= '0;
    end

    // The queue may refuse a read only in a cycle followed by one of its events
    ready_q <= !(cache_queue.size() != 0 && cache_queue[0].due <= now + 2 &&
                 chance(ready_low_percent_i));

    busy_q        <= chance(busy_percent_i);
    urgent_q      <= chance(urgent_percent_i);
    golden_busy_q <= chance(golden_busy_percent_i);
    if (clear_i) golden_init_q <= GOLDEN_INIT_CYCLES;
    else if (golden_init_q != 0) golden_init_q <= golden_init_q - 1;
  endfunction

  initial begin
    now          = 0;
    sweeps       = 0;
    errors       = 0;
    forced_reads = 0;
    held_reads   = 0;
    findings_in  = 0;
    findings_out = 0;
    max_margin   = 0;
    foreach (row_faults[r]) row_faults[r] = 0;
    foreach (target_faults[k]) target_faults[k] = 0;
  end

  // The cycle number steps at the falling edge, so it is stable at the rising one
  always @(negedge clk_i) now++;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q         <= 1'b0;
      urgent_q       <= 1'b0;
      ready_q        <= 1'b1;
      golden_busy_q  <= 1'b0;
      golden_init_q  <= GOLDEN_INIT_CYCLES;
      cache_event_q  <= '0;
      golden_event_q <= '0;
      cache_queue.delete();
      golden_queue.delete();
      done_expected = 1'b0;
      interval_last = interval_i;
      restart_sweep(now + 1);
    end else begin
      compare_events();
      compare_sweep_end();
      compare_requests();
      step_models();
      advance();
      interval_last = interval_i;
    end
  end

endmodule

// ============================================================================
// mln_scrubber_tb.sv : scrubber unit tests in both builds
// ============================================================================

module mln_scrubber_tb;

  import mln_pkg::*;

  // ==========================================================================
  // Clock, reset, watchdog
  // ==========================================================================

  localparam int     PERIOD      = 10;
  localparam int     DRIVE_DELAY = 2;
  localparam longint MAX_CYCLES  = 3000000;

  localparam int PHASE_ROWS   = 0;
  localparam int PHASE_DRAIN  = 1;
  localparam int PHASE_GOLDEN = 2;

  logic   clk;
  logic   rst_n;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > MAX_CYCLES) begin
        $display("FAIL watchdog: test still running after %0d cycles", cycle);
        $finish;
      end
    end
  end

  // ==========================================================================
  // Benches with and without the golden file
  // ==========================================================================

  logic [15:0] interval;
  logic        clear;
  logic        pause;
  int          busy_percent;
  int          urgent_percent;
  int          ready_low_percent;
  int          fault_percent;
  int          golden_busy_percent;
  int          golden_delay;
  int          full_phase;
  int          full_sweeps;
  int          full_errors;
  int          rows_phase;
  int          rows_sweeps;
  int          rows_errors;

  mln_scrubber_bench #(
    .GOLDEN_EN(1'b1)
  ) u_full (
    .clk_i                (clk),
    .rst_ni               (rst_n),
    .interval_i           (interval),
    .clear_i              (clear),
    .pause_i              (pause),
    .busy_percent_i       (busy_percent),
    .urgent_percent_i     (urgent_percent),
    .ready_low_percent_i  (ready_low_percent),
    .fault_percent_i      (fault_percent),
    .golden_busy_percent_i(golden_busy_percent),
    .golden_delay_i       (golden_delay),
    .phase_o              (full_phase),
    .sweeps_o             (full_sweeps),
    .errors_o             (full_errors)
  );

  mln_scrubber_bench #(
    .GOLDEN_EN(1'b0)
  ) u_rows (
    .clk_i                (clk),
    .rst_ni               (rst_n),
    .interval_i           (interval),
    .clear_i              (clear),
    .pause_i              (pause),
    .busy_percent_i       (busy_percent),
    .urgent_percent_i     (urgent_percent),
    .ready_low_percent_i  (ready_low_percent),
    .fault_percent_i      (fault_percent),
    .golden_busy_percent_i(golden_busy_percent),
    .golden_delay_i       (golden_delay),
    .phase_o              (rows_phase),
    .sweeps_o             (rows_sweeps),
    .errors_o             (rows_errors)
  );

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================

  int failures;

  task automatic step(int count = 1);
    repeat (count) @(posedge clk);
    #DRIVE_DELAY;
  endtask

  task automatic expect_that(string what, bit ok);
    if (!ok) begin
      failures++;
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic knobs(int busy, int urgent, int ready_low, int faults, int golden_busy, int delay);
    busy_percent        = busy;
    urgent_percent      = urgent;
    ready_low_percent   = ready_low;
    fault_percent       = faults;
    golden_busy_percent = golden_busy;
    golden_delay        = delay;
  endtask

  task automatic block_reset(int length);
    rst_n = 1'b0;
    step(length);
    rst_n = 1'b1;
  endtask

  task automatic pulse_clear();
    clear = 1'b1;
    step();
    clear = 1'b0;
  endtask

  task automatic plant_random();
    u_full.plant_random();
    u_rows.plant_random();
  endtask

  // Sweeps counted from the call, in both benches
  task automatic run_sweeps(int count);
    int full_goal;
    int rows_goal;
    full_goal = full_sweeps + count;
    rows_goal = rows_sweeps + count;
    while (full_sweeps < full_goal || rows_sweeps < rows_goal) step();
  endtask

  task automatic wait_full(int phase, int position);
    while (!(full_phase == phase &&
             ((phase == PHASE_ROWS   && u_full.expected_row >= position) ||
              (phase == PHASE_GOLDEN && u_full.expected_target >= position) ||
              (phase == PHASE_DRAIN)))) begin
      step();
    end
  endtask

  task automatic report(string name);
    $display("%s full bench: %0d sweeps, last %0d cycles (bound %0d), smallest margin %0d, forced %0d, held %0d, findings %0d in %0d out, paused %0d",
             name, u_full.sweeps, u_full.last_sweep, u_full.last_bound, u_full.max_margin,
             u_full.forced_reads, u_full.held_reads, u_full.findings_in, u_full.findings_out,
             u_full.golden_paused);
    $display("%s rows bench: %0d sweeps, last %0d cycles (bound %0d), smallest margin %0d, forced %0d, held %0d, findings %0d in %0d out",
             name, u_rows.sweeps, u_rows.last_sweep, u_rows.last_bound, u_rows.max_margin,
             u_rows.forced_reads, u_rows.held_reads, u_rows.findings_in, u_rows.findings_out);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic test_interval(int value, int busy, int sweeps);
    interval = 16'(value);
    knobs(busy, 30, 30, 3, 15, 4);
    block_reset(3);
    plant_random();
    run_sweeps(sweeps);
    expect_that("no forced read", u_full.forced_reads > 0 && u_rows.forced_reads > 0);
  endtask

  // A stretch of full load forces one read at the largest interval
  task automatic test_large_interval();
    interval = 16'hFFFF;
    knobs(90, 30, 30, 3, 15, 2);
    block_reset(3);
    plant_random();
    step(2000);
    busy_percent = 100;
    step(70000);
    busy_percent = 90;
    run_sweeps(2);
    expect_that("no forced read", u_full.forced_reads > 0 && u_rows.forced_reads > 0);
  endtask

  // Without findings, pauses or refusals the sweep takes the bound exactly
  task automatic test_busy();
    int values[2] = '{1, 64};
    knobs(100, 50, 0, 0, 0, 3);
    interval = 16'(values[0]);
    block_reset(3);
    foreach (values[i]) begin
      if (i != 0) begin
        interval = 16'(values[i]);
        pulse_clear();
      end
      run_sweeps(2);
      $display("busy port, interval %0d: full sweep %0d cycles, rows sweep %0d cycles",
               values[i], u_full.last_sweep, u_rows.last_sweep);
      expect_that($sformatf("full sweep %0d cycles", u_full.last_sweep),
                  u_full.last_sweep == CACHE_ROWS * (values[i] + 1) + GOLDEN_WORDS + 5);
      expect_that($sformatf("rows sweep %0d cycles", u_rows.last_sweep),
                  u_rows.last_sweep == CACHE_ROWS * (values[i] + 1));
    end
  endtask

  // Findings at both ends of the cache rows and of the golden words
  task automatic test_findings();
    int rows[9]    = '{0, 1, 2, 250, 251, 252, 253, 254, 255};
    int targets[6] = '{0, 1, 2, 78, 79, 80};
    interval = 16'd1;
    knobs(100, 50, 50, 10, 10, 4);
    block_reset(3);
    for (int sweep = 0; sweep < 3; sweep++) begin
      foreach (rows[i]) begin
        u_full.plant_row(rows[i], 4);
        u_rows.plant_row(rows[i], 4);
      end
      foreach (targets[i]) u_full.plant_target(targets[i], 1 + (i % 2));
      run_sweeps(1);
    end
    golden_delay = 1;
    run_sweeps(2);
    expect_that("findings lost or invented",
                u_full.findings_in == u_full.findings_out && u_rows.findings_in == u_rows.findings_out);
    expect_that("too few findings", u_full.findings_in > 100 && u_rows.findings_in > 100);
  endtask

  task automatic test_clear();
    interval = 16'd4;
    knobs(70, 30, 30, 5, 10, 3);
    block_reset(3);
    plant_random();
    wait_full(PHASE_ROWS, 100);
    pulse_clear();
    wait_full(PHASE_DRAIN, 0);
    pulse_clear();
    wait_full(PHASE_GOLDEN, 40);
    pulse_clear();
    wait_full(PHASE_GOLDEN, 80);
    pulse_clear();
    interval = 16'd2;
    wait_full(PHASE_ROWS, 7);
    pulse_clear();
    run_sweeps(2);
  endtask

  task automatic test_pause();
    interval = 16'd2;
    knobs(80, 30, 30, 10, 10, 4);
    block_reset(3);
    plant_random();
    repeat (3) begin
      int goal;
      goal = full_sweeps + 1;
      while (full_sweeps < goal) begin
        if (full_phase == PHASE_GOLDEN || $urandom_range(99) < 2) begin
          pause = 1'b1;
          step(int'($urandom_range(1, 60)));
          pause = 1'b0;
        end
        step(int'($urandom_range(1, 20)));
      end
    end
    run_sweeps(1);
    expect_that("golden scan never paused", u_full.golden_paused > 0);
  endtask

  task automatic test_reset();
    interval = 16'd3;
    knobs(70, 30, 30, 5, 10, 3);
    block_reset(3);
    plant_random();
    wait_full(PHASE_ROWS, 50);
    block_reset(1);
    wait_full(PHASE_DRAIN, 0);
    block_reset(2);
    wait_full(PHASE_GOLDEN, 20);
    block_reset(3);
    wait_full(PHASE_ROWS, 255);
    block_reset(1);
    run_sweeps(1);
  endtask

  task automatic test_random();
    int values[6] = '{1, 2, 5, 8, 64, 200};
    block_reset(3);
    repeat (40) begin
      int choice;
      interval = 16'(values[$urandom_range(5)]);
      knobs(int'($urandom_range(0, 100)), int'($urandom_range(0, 100)), int'($urandom_range(0, 60)),
            int'($urandom_range(0, 10)), int'($urandom_range(0, 30)), int'($urandom_range(1, 4)));
      choice = int'($urandom_range(3));
      if (choice == 0) block_reset(int'($urandom_range(1, 3)));
      else pulse_clear();
      plant_random();
      repeat (int'($urandom_range(1, 300))) begin
        if ($urandom_range(99) < 3) begin
          pause = 1'b1;
          step(int'($urandom_range(1, 40)));
          pause = 1'b0;
        end
        step(int'($urandom_range(1, 30)));
      end
    end
    knobs(60, 30, 30, 3, 10, 3);
    interval = 16'd4;
    pulse_clear();
    run_sweeps(1);
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    string test;
    failures = 0;
    rst_n    = 1'b0;
    clear    = 1'b0;
    pause    = 1'b0;
    interval = SCRUB_INTERVAL_RESET;
    knobs(0, 0, 0, 0, 0, 3);
    if (!$value$plusargs("TEST=%s", test)) test = "interval_1";
    step();

    case (test)
      "interval_1":     test_interval(1, 80, 3);
      "interval_64":    test_interval(64, 95, 2);
      "interval_large": test_large_interval();
      "busy":           test_busy();
      "findings":       test_findings();
      "clear":          test_clear();
      "pause":          test_pause();
      "reset":          test_reset();
      "random":         test_random();
      default: begin
        $display("FAIL unknown test %s", test);
        $finish;
      end
    endcase

    step(10);
    report(test);
    expect_that("a sweep never ended", u_full.sweeps > 0 && u_rows.sweeps > 0);
    if (failures == 0 && full_errors == 0 && rows_errors == 0) begin
      $display("PASS %s after %0d cycles", test, cycle);
    end else begin
      $display("FAIL %s: %0d test errors, %0d full bench errors, %0d rows bench errors",
               test, failures, full_errors, rows_errors);
    end
    $finish;
  end

endmodule

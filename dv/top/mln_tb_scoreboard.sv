// ============================================================================
// mln_tb_scoreboard.sv : top-level port checks and stream scoreboards
// ============================================================================

module mln_tb_scoreboard
  import mln_pkg::*;
  import mln_tb_pkg::*;
#(
    parameter bit ROLLBACK_EN = 1'b1
) (
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input mln_core_out_t [ NUM_PAIRS-1:0][NUM_ROLES-1:0] core_dcls_i,
    input mln_core_in_t  [ NUM_PAIRS-1:0][NUM_ROLES-1:0] dcls_core_i,
    input mln_retire_t   [ NUM_PAIRS-1:0]                dcls_trace_i,
    input mln_axi_ax_t                                   ar_i,
    input logic                                          ar_ready_i,
    input mln_axi_r_t                                    r_i,
    input mln_axi_ax_t                                   aw_i,
    input logic                                          aw_ready_i,
    input mln_axi_w_t                                    w_i,
    input mln_axi_b_t                                    b_i,
    input logic                                          r_ready_i,
    input logic                                          b_ready_i,
    input logic                                          apb_psel_i,
    input logic                                          apb_penable_i,
    input logic                                          apb_pwrite_i,
    input logic          [APB_ADDR_W-1:0]                apb_paddr_i,
    input logic          [APB_DATA_W-1:0]                apb_pwdata_i,
    input logic                                          apb_pready_i,
    input logic                                          apb_pslverr_i,
    input logic          [APB_DATA_W-1:0]                apb_prdata_i,
    input logic          [ NUM_PAIRS-1:0]                irq_error_i,
    input logic          [ NUM_PAIRS-1:0]                irq_fatal_i
);

  // Edges since rst_ni rose; the block leaves reset on the second one
  localparam int unsigned RESET_EDGES = 2;

  // PAIR_CTRL of pair p and its RESET bit
  localparam logic [APB_ADDR_W-1:0] PAIR_WINDOW_BASE   = 12'h100;
  localparam logic [APB_ADDR_W-1:0] PAIR_WINDOW_STRIDE = 12'h040;

  // Fence after a mismatching main output of cycle t
  localparam int unsigned FENCE_DELAY = 4;

  int unsigned           reset_age;
  mln_core_in_t          main_one_back  [NUM_PAIRS];
  mln_core_in_t          main_two_back  [NUM_PAIRS];
  logic                  main_running   [NUM_PAIRS];
  bit                    restore_done   [NUM_PAIRS];
  bit             [63:0] restore_count  [NUM_PAIRS];

  // Restore stream
  int unsigned           restore_next   [NUM_PAIRS];
  longint unsigned       restore_seen   [NUM_PAIRS];
  longint unsigned       restore_end    [NUM_PAIRS];
  bit                    reset_requested[NUM_PAIRS];

  // Restart measurement
  mln_core_out_t         out_one_back   [NUM_PAIRS];
  mln_core_out_t         out_two_back   [NUM_PAIRS];
  bit                    shadow_running [NUM_PAIRS];
  bit                    measuring      [NUM_PAIRS];
  mln_tb_restart_t       restart        [NUM_PAIRS];
  bit                    reads_open     [NUM_PAIRS] [RD_SRC_N];
  int unsigned           writes_open    [NUM_PAIRS];
  longint unsigned       store_accepts  [NUM_PAIRS] [$];

  // Core requests that a read may serve
  logic           [ADDR_W-1:0] fetch_waiting[NUM_PAIRS] [$];
  bit                          load_waiting [NUM_PAIRS];
  mln_data_req_t               load_request [NUM_PAIRS];
  bit                          ar_stalled;

  initial begin
    for (int p = 0; p < NUM_PAIRS; p++) begin
      pair_ref[p]     = new(p);
      main_running[p] = 1'b0;
    end
  end

  // ==========================================================================
  // AXI transactions from the L2 logs
  // ==========================================================================

  function automatic void drain_logs();
    while (l2_read_log.size() > 0) begin
      mln_tb_read_t read;
      int unsigned  pair;
      read = l2_read_log.pop_front();
      pair = 32'(read.ar.id[AXI_ID_W-1:AXI_KIND_W]);
      if (read.ar.id[AXI_KIND_W-1:0] == 2'(RD_KIND_DEV)) pair_ref[pair].check_device_read(read.ar);
      else pair_ref[pair].check_fill(read.ar);
    end
    while (l2_write_log.size() > 0) begin
      mln_tb_write_t write;
      write = l2_write_log.pop_front();
      pair_ref[write.aw.id[AXI_ID_W-1:AXI_KIND_W]].check_write(write);
    end
  endfunction

  // ==========================================================================
  // Read address against the core requests it serves
  // ==========================================================================

  // A read is granted only while its pair is in RUN and goes out on AR in
  // the next cycle, so the fetch or device load behind it is still waiting
  // at the end of the cycle before its first ARVALID.
  function automatic void check_device_start(int unsigned pair);
    mln_data_req_t load;
    load = load_request[pair];
    if (!load_waiting[pair]) begin
      fail($sformatf("pair %0d: device read of %h with no device load of the main core waiting",
                     pair, ar_i.addr));
    end else if (ar_i.addr !== load.addr || ar_i.size !== 3'(load.size) || ar_i.len !== 8'd0 ||
                 ar_i.burst !== AXI_BURST_INCR || ar_i.cache !== AXI_CACHE_DEVICE ||
                 ar_i.prot !== 3'b000) begin
      fail($sformatf(
           "pair %0d: device read %h size %0d len %0d burst %0d cache %b prot %b, the core waits for %h size %0d",
           pair,
           ar_i.addr,
           ar_i.size,
           ar_i.len,
           ar_i.burst,
           ar_i.cache,
           ar_i.prot,
           load.addr,
           load.size
           ));
    end
  endfunction

  // A demand fill starts at the half line of the oldest fetch waiting for
  // its line. A prefetch starts at the first half of a line that follows a
  // fetched one, and a fetch of that line may already wait for it.
  function automatic void check_fill_start(int unsigned pair);
    bit [ADDR_W-7:0] line;
    bit              prefetch;
    int              oldest;
    line     = ar_i.addr[ADDR_W-1:6];
    prefetch = ar_i.addr[5] == 1'b0 && pair_ref[pair].fetched_lines.exists(line - 1);
    oldest   = -1;
    for (int i = 0; i < fetch_waiting[pair].size(); i++) begin
      if (fetch_waiting[pair][i][ADDR_W-1:6] == line) begin
        oldest = i;
        break;
      end
    end
    if (ar_i.len !== 8'd3 || ar_i.size !== 3'd4 || ar_i.burst !== AXI_BURST_WRAP ||
        ar_i.cache !== AXI_CACHE_NORMAL || ar_i.prot !== 3'b100 || ar_i.addr[4:0] !== 5'd0) begin
      fail($sformatf(
           "pair %0d: fill %h len %0d size %0d burst %0d cache %b prot %b, expected a 32-byte aligned WRAP of 4 x 16 bytes, cache %b prot 100",
           pair,
           ar_i.addr,
           ar_i.len,
           ar_i.size,
           ar_i.burst,
           ar_i.cache,
           ar_i.prot,
           AXI_CACHE_NORMAL
           ));
    end
    if (oldest < 0 && !prefetch) begin
      fail($sformatf("pair %0d: fill of %h with no fetch of its line waiting, and no prefetch",
                     pair, ar_i.addr));
    end else if (oldest >= 0 && !prefetch && ar_i.addr[5] !== fetch_waiting[pair][oldest][5]) begin
      fail($sformatf("pair %0d: fill of %h, but the oldest fetch waiting for the line is %h", pair,
                     ar_i.addr, fetch_waiting[pair][oldest]));
    end
  endfunction

  // The payload is held until ARREADY, so its first cycle is checked.
  // Unknown bits are left to the L2's protocol check.
  function automatic void check_read_start();
    int unsigned kind;
    if (ar_i.valid !== 1'b1 || ar_stalled || $isunknown(ar_i)) return;
    kind = 32'(ar_i.id[AXI_KIND_W-1:0]);
    if (kind == RD_KIND_DEV) check_device_start(32'(ar_i.id[AXI_ID_W-1:AXI_KIND_W]));
    else if (kind != 3) check_fill_start(32'(ar_i.id[AXI_ID_W-1:AXI_KIND_W]));
    else fail($sformatf("read of %h with unused ID %h", ar_i.addr, ar_i.id));
  endfunction

  function automatic void track_core_requests(int p);
    mln_core_in_t  main_in;
    mln_core_out_t main_out;
    main_in  = dcls_core_i[p][ROLE_MAIN];
    main_out = core_dcls_i[p][ROLE_MAIN];
    if (main_in.rst_n !== 1'b1) begin
      fetch_waiting[p].delete();
      load_waiting[p] = 1'b0;
      return;
    end
    if (main_in.fetch_rsp.valid === 1'b1 && fetch_waiting[p].size() > 0) begin
      void'(fetch_waiting[p].pop_front());
    end
    if (main_out.fetch_req.valid === 1'b1 && main_in.fetch_ready === 1'b1) begin
      fetch_waiting[p].push_back(main_out.fetch_req.addr);
    end
    if (main_in.load_rsp.valid === 1'b1) load_waiting[p] = 1'b0;
    if (main_out.data_req.valid === 1'b1 && main_out.data_req.load === 1'b1 &&
        main_in.data_ready === 1'b1) begin
      load_waiting[p] = 1'b1;
      load_request[p] = main_out.data_req;
    end
  endfunction

  // ==========================================================================
  // Outputs while in reset
  // ==========================================================================

  function automatic void check_core_idle(int p, int r, bit block);
    mln_core_in_t in;
    in = dcls_core_i[p][r];
    if (in.rst_n !== 1'b0 || in.fetch_ready !== 1'b0 || in.data_ready !== 1'b0 ||
        in.fetch_rsp.valid !== 1'b0 || in.load_rsp.valid !== 1'b0 ||
        (block && in.restore.valid !== 1'b0)) begin
      fail($sformatf(
           "core %0d.%0d inputs in reset: rst_n %b fetch_ready %b data_ready %b fetch_rsp %b load_rsp %b restore %b",
           p,
           r,
           in.rst_n,
           in.fetch_ready,
           in.data_ready,
           in.fetch_rsp.valid,
           in.load_rsp.valid,
           in.restore.valid
           ));
    end
  endfunction

  function automatic void check_block_reset_outputs();
    for (int p = 0; p < NUM_PAIRS; p++) begin
      for (int r = 0; r < NUM_ROLES; r++) check_core_idle(p, r, 1'b1);
      if (dcls_trace_i[p].valid !== 1'b0)
        fail($sformatf("pair %0d: trace valid in block reset", p));
    end
    if ({ar_i.valid, aw_i.valid, w_i.valid} !== 3'b000) begin
      fail($sformatf("AXI valid in block reset: AR %b AW %b W %b", ar_i.valid, aw_i.valid, w_i.valid
           ));
    end
    if ({r_ready_i, b_ready_i} !== 2'b00) fail("RREADY or BREADY high in block reset");
    if ({apb_pready_i, apb_pslverr_i} !== 2'b00 || apb_prdata_i !== '0) begin
      fail($sformatf(
           "APB outputs in block reset: PREADY %b PSLVERR %b PRDATA %h",
           apb_pready_i,
           apb_pslverr_i,
           apb_prdata_i
           ));
    end
    if (irq_error_i !== '0 || irq_fatal_i !== '0) begin
      fail($sformatf("interrupts in block reset: error %b fatal %b", irq_error_i, irq_fatal_i));
    end
  endfunction

  // ==========================================================================
  // Restore stream and release
  // ==========================================================================

  // The 81 words come on consecutive cycles in ascending target order, the
  // last on target 80. A stream cut off by a hold or a pair reset restarts
  // at target 0.
  function automatic void take_restore_word(int p, mln_restore_t word);
    int unsigned target;
    target = 32'(word.target);
    if (!ROLLBACK_EN) begin
      fail($sformatf("pair %0d: restore word %0d in a build without rollback", p, target));
      return;
    end
    if (target == 0) begin
      restore_next[p] = 1;
    end else if (target != restore_next[p] || restore_seen[p] + 1 != cycle) begin
      fail($sformatf(
           "pair %0d: restore word %0d, expected %0d in the cycle after word %0d",
           p,
           target,
           restore_next[p],
           restore_next[p] - 1
           ));
      restore_next[p] = 0;
    end else begin
      restore_next[p]++;
    end
    restore_seen[p] = cycle;
    if (word.last === 1'b1) begin
      if (target != GOLDEN_WORDS - 1 || restore_next[p] != GOLDEN_WORDS) begin
        fail($sformatf("pair %0d: restore ends on word %0d", p, target));
      end else begin
        restore_done[p]  = 1'b1;
        restore_count[p] = word.value;
        restore_end[p]   = cycle;
      end
      restore_next[p] = 0;
    end
  endfunction

  // First cycle of RUN. The rollback build restores before every release:
  // the reset state after a block or pair reset, the golden state after a
  // mismatch, which continues the run.
  function automatic void release_pair(int p);
    int unsigned count;
    count = restore_done[p] ? int'(restore_count[p]) : 0;
    if (ROLLBACK_EN && (!restore_done[p] || restore_end[p] + 1 != cycle)) begin
      fail($sformatf("pair %0d: main core released without a restore in the cycle before", p));
    end
    if (ROLLBACK_EN && pair_ref[p].running && !reset_requested[p]) begin
      pair_ref[p].resume_run(count);
    end else begin
      if (ROLLBACK_EN && count != 0) begin
        fail($sformatf("pair %0d: restored count %0d after a reset", p, count));
      end
      pair_ref[p].end_run();
      pair_ref[p].start_run(pair_program[p], count, device_base, device_mask);
    end
    reset_requested[p] = 1'b0;
    restore_done[p]    = 1'b0;
  endfunction

  // Software pair reset: a write of PAIR_CTRL.RESET that completes
  function automatic void watch_apb();
    if (apb_psel_i !== 1'b1 || apb_penable_i !== 1'b1 || apb_pready_i !== 1'b1 ||
        apb_pwrite_i !== 1'b1 || apb_pslverr_i !== 1'b0) begin
      return;
    end
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (apb_paddr_i == PAIR_WINDOW_BASE + APB_ADDR_W'(p) * PAIR_WINDOW_STRIDE &&
          apb_pwdata_i[0] === 1'b1) begin
        reset_requested[p] = 1'b1;
      end
    end
  endfunction

  // ==========================================================================
  // Restart time
  // ==========================================================================

  // Valid bits always, the rest of a channel only while it is valid
  function automatic bit outputs_differ(mln_core_out_t main_out, mln_core_out_t shadow_out);
    if (main_out.fetch_req.valid !== shadow_out.fetch_req.valid ||
        main_out.data_req.valid !== shadow_out.data_req.valid ||
        main_out.retire.valid !== shadow_out.retire.valid) begin
      return 1'b1;
    end
    if (main_out.fetch_req.valid === 1'b1 && main_out.fetch_req !== shadow_out.fetch_req) return 1'b1;
    if (main_out.data_req.valid === 1'b1 && main_out.data_req !== shadow_out.data_req) return 1'b1;
    return main_out.retire.valid === 1'b1 && main_out.retire !== shadow_out.retire;
  endfunction

  // AXI transactions of each pair, from the first cycle of AxVALID to the
  // cycle before the last R beat or the B response
  function automatic bit bus_busy(int p);
    bit busy;
    busy = writes_open[p] != 0;
    for (int k = 0; k < RD_SRC_N; k++) busy |= reads_open[p][k];
    if (ar_i.valid === 1'b1 && 32'(ar_i.id[AXI_ID_W-1:AXI_KIND_W]) == p) busy = 1'b1;
    if (aw_i.valid === 1'b1 && 32'(aw_i.id[AXI_ID_W-1:AXI_KIND_W]) == p) busy = 1'b1;
    return busy;
  endfunction

  // A verified store is written even while its pair drains. Stores leave in
  // program order on one ID, so each B response answers the oldest store
  // still held by the pair.
  function automatic bit store_waiting(int p);
    return store_accepts[p].size() > 0 && store_accepts[p][0] < restart[p].mismatch;
  endfunction

  function automatic void track_bus();
    if (r_i.valid === 1'b1 && r_ready_i === 1'b1 && r_i.last === 1'b1) begin
      reads_open[r_i.id[AXI_ID_W-1:AXI_KIND_W]][r_i.id[AXI_KIND_W-1:0]] = 1'b0;
    end
    if (b_i.valid === 1'b1 && b_ready_i === 1'b1) begin
      if (writes_open[b_i.id[AXI_ID_W-1:AXI_KIND_W]] > 0) writes_open[b_i.id[AXI_ID_W-1:AXI_KIND_W]]--;
      if (store_accepts[b_i.id[AXI_ID_W-1:AXI_KIND_W]].size() > 0) begin
        void'(store_accepts[b_i.id[AXI_ID_W-1:AXI_KIND_W]].pop_front());
      end
    end
  endfunction

  function automatic void track_stores(int p);
    mln_core_out_t main_out;
    main_out = core_dcls_i[p][ROLE_MAIN];
    if (dcls_core_i[p][ROLE_MAIN].rst_n === 1'b1 && dcls_core_i[p][ROLE_MAIN].data_ready === 1'b1 &&
        main_out.data_req.valid === 1'b1 && main_out.data_req.load === 1'b0) begin
      store_accepts[p].push_back(cycle);
    end
  endfunction

  function automatic void open_bus();
    if (ar_i.valid === 1'b1 && ar_ready_i === 1'b1) begin
      reads_open[ar_i.id[AXI_ID_W-1:AXI_KIND_W]][ar_i.id[AXI_KIND_W-1:0]] = 1'b1;
    end
    if (aw_i.valid === 1'b1 && aw_ready_i === 1'b1) writes_open[aw_i.id[AXI_ID_W-1:AXI_KIND_W]]++;
  endfunction

  function automatic void measure_restart(int p);
    mln_core_in_t main_in;
    mln_core_in_t shadow_in;
    main_in   = dcls_core_i[p][ROLE_MAIN];
    shadow_in = dcls_core_i[p][ROLE_SHADOW];

    // First mismatching output of the run
    if (!measuring[p] && main_two_back[p].rst_n === 1'b1 && shadow_in.rst_n === 1'b1 &&
        outputs_differ(out_two_back[p], core_dcls_i[p][ROLE_SHADOW])) begin
      measuring[p]  = 1'b1;
      restart[p]    = '{default: 0};
      restart[p].pair = p;
      restart[p].mismatch = cycle - SKEW_CYCLES;
    end
    if (!measuring[p]) return;

    // A fence before t+4 comes from a software pair reset or an overdraw,
    // which the mismatch no longer decides, so nothing is measured
    if (restart[p].fence == 0 && main_in.rst_n !== 1'b1 &&
        cycle < restart[p].mismatch + FENCE_DELAY) begin
      measuring[p] = 1'b0;
      return;
    end
    if (restart[p].fence == 0 && main_in.rst_n !== 1'b1) begin
      restart[p].fence = cycle;
      if (cycle != restart[p].mismatch + FENCE_DELAY) begin
        fail($sformatf(
             "pair %0d: main output of cycle %0d mismatches, fence in cycle %0d, expected %0d",
             p,
             restart[p].mismatch,
             cycle,
             restart[p].mismatch + FENCE_DELAY
             ));
      end
    end
    if (restart[p].fence == 0 && cycle > restart[p].mismatch + FENCE_DELAY) begin
      fail($sformatf("pair %0d: main output of cycle %0d mismatches and the pair runs on", p,
                     restart[p].mismatch));
      measuring[p] = 1'b0;
      return;
    end
    if (restart[p].fence == 0) return;

    if (bus_busy(p)) restart[p].bus_wait++;
    else if (store_waiting(p)) restart[p].store_wait++;
    if (restart[p].restore_first == 0 && main_in.restore.valid === 1'b1) begin
      restart[p].restore_first = cycle;
    end
    if (restart[p].main_release == 0 && main_in.rst_n === 1'b1) restart[p].main_release = cycle;

    if (shadow_in.rst_n === 1'b1 && !shadow_running[p]) begin
      restart[p].shadow_release = cycle;
      restart[p].figure = 32'(cycle - restart[p].mismatch) - restart[p].bus_wait -
                          restart[p].store_wait;
      if (restart[p].figure > restart_worst) restart_worst = restart[p].figure;
      if (restart[p].figure + restart[p].store_wait > restart_worst_issued) begin
        restart_worst_issued = restart[p].figure + restart[p].store_wait;
      end
      restart_log.push_back(restart[p]);
      $display("%0t pair %0d restart %0d cycles: mismatch %0d, fence +%0d, restore +%0d, main +%0d, shadow +%0d, bus wait %0d, store wait %0d",
               $time, p, restart[p].figure, restart[p].mismatch,
               restart[p].fence - restart[p].mismatch,
               restart[p].restore_first == 0 ? 0 : restart[p].restore_first - restart[p].mismatch,
               restart[p].main_release - restart[p].mismatch,
               restart[p].shadow_release - restart[p].mismatch, restart[p].bus_wait,
               restart[p].store_wait);
      measuring[p] = 1'b0;
    end
  endfunction

  // ==========================================================================
  // Cycle
  // ==========================================================================

  always @(posedge clk_i) begin
    drain_logs();

    if (rst_ni !== 1'b1) begin
      reset_age = 0;
    end else if (reset_age < 1000) begin
      reset_age++;
    end

    if (reset_age <= RESET_EDGES) begin
      // ---------------------------------------------------------------------
      // Block in reset
      // ---------------------------------------------------------------------
      // From a random start state the synchronized reset may already be low,
      // so flops behind it see no falling edge and only reset at the first
      // clock edge. The outputs are checked from the second edge on.
      if (cycle > 0) check_block_reset_outputs();
      if (reset_age == 0) begin
        for (int p = 0; p < NUM_PAIRS; p++) begin
          pair_ref[p].abandon();
          main_running[p]    = 1'b0;
          shadow_running[p]  = 1'b0;
          restore_done[p]    = 1'b0;
          restore_next[p]    = 0;
          reset_requested[p] = 1'b0;
          measuring[p]       = 1'b0;
          writes_open[p]     = 0;
          store_accepts[p].delete();
          fetch_waiting[p].delete();
          load_waiting[p] = 1'b0;
          for (int k = 0; k < RD_SRC_N; k++) reads_open[p][k] = 1'b0;
        end
        ar_stalled = 1'b0;
      end
    end else begin
      watch_apb();
      track_bus();
      open_bus();
      check_read_start();
      ar_stalled = ar_i.valid === 1'b1 && ar_ready_i !== 1'b1;

      for (int p = 0; p < NUM_PAIRS; p++) begin
        mln_core_in_t main_in;
        main_in = dcls_core_i[p][ROLE_MAIN];

        // -------------------------------------------------------------------
        // Lockstep rule: the shadow sees the main inputs two cycles late
        // -------------------------------------------------------------------
        if (dcls_core_i[p][ROLE_SHADOW] !== main_two_back[p]) begin
          fail($sformatf(
               "pair %0d: shadow inputs differ from the main inputs of two cycles before (rst_n %b/%b fetch_rsp %b/%b load_rsp %b/%b restore %b %0d/%b %0d irq_defer %b/%b)",
               p,
               dcls_core_i[p][ROLE_SHADOW].rst_n,
               main_two_back[p].rst_n,
               dcls_core_i[p][ROLE_SHADOW].fetch_rsp.valid,
               main_two_back[p].fetch_rsp.valid,
               dcls_core_i[p][ROLE_SHADOW].load_rsp.valid,
               main_two_back[p].load_rsp.valid,
               dcls_core_i[p][ROLE_SHADOW].restore.valid,
               dcls_core_i[p][ROLE_SHADOW].restore.target,
               main_two_back[p].restore.valid,
               main_two_back[p].restore.target,
               dcls_core_i[p][ROLE_SHADOW].irq_defer,
               main_two_back[p].irq_defer
               ));
        end

        // -------------------------------------------------------------------
        // Core reset, restore and release
        // -------------------------------------------------------------------
        for (int r = 0; r < NUM_ROLES; r++) begin
          if (dcls_core_i[p][r].rst_n !== 1'b1) check_core_idle(p, r, 1'b0);
        end
        if (!ROLLBACK_EN && main_in.restore !== '0) begin
          fail($sformatf("pair %0d: restore port not held at zero", p));
        end

        if (reset_requested[p]) measuring[p] = 1'b0;
        measure_restart(p);

        if (main_in.rst_n !== 1'b1) begin
          if (main_running[p]) begin
            main_running[p] = 1'b0;
            restore_done[p] = 1'b0;
          end
          if (main_in.restore.valid === 1'b1) take_restore_word(p, main_in.restore);
        end else if (!main_running[p]) begin
          // First cycle of RUN: a request presented now is accepted
          if (main_in.fetch_ready !== 1'b1 || main_in.data_ready !== 1'b1) begin
            fail($sformatf(
                 "pair %0d: first cycle of RUN with fetch_ready %b data_ready %b",
                 p,
                 main_in.fetch_ready,
                 main_in.data_ready
                 ));
          end
          if (core_dcls_i[p][ROLE_MAIN].fetch_req.valid === 1'b1 && main_in.fetch_ready === 1'b1) begin
            pair_ref[p].first_fetches++;
          end
          release_pair(p);
          pair_ref[p].releases++;
          store_accepts[p].delete();
          main_running[p] = 1'b1;
        end
        shadow_running[p] = dcls_core_i[p][ROLE_SHADOW].rst_n === 1'b1;
        track_stores(p);
        track_core_requests(p);

        // -------------------------------------------------------------------
        // Interrupts deferred until a replayed load has retired
        // -------------------------------------------------------------------
        if (main_in.rst_n === 1'b1) begin
          if (!ROLLBACK_EN && main_in.irq_defer !== 1'b0) begin
            fail($sformatf("pair %0d: irq_defer %b in a build without rollback", p,
                           main_in.irq_defer));
          end
          // High until the load at the restore point, replayed or diverging,
          // commits. The verified stream shows that commit a few cycles late,
          // and the check for a low level waits for it.
          if (pair_ref[p].replay_pending && core_retired[p][ROLE_MAIN] <= pair_ref[p].replay_index &&
              main_in.irq_defer !== 1'b1) begin
            fail($sformatf("pair %0d: irq_defer %b before the replayed load %0d has retired", p,
                           main_in.irq_defer, pair_ref[p].replay_index));
          end
          if (ROLLBACK_EN && !pair_ref[p].replay_pending && main_in.irq_defer !== 1'b0) begin
            fail($sformatf("pair %0d: irq_defer %b with no load held for a replay", p,
                           main_in.irq_defer));
          end
        end

        // -------------------------------------------------------------------
        // Device load answers, the same on every replay
        // -------------------------------------------------------------------
        if (main_in.rst_n === 1'b1 && main_in.load_rsp.valid === 1'b1) begin
          pair_ref[p].check_load_answer(core_retired[p][ROLE_MAIN], main_in.load_rsp.error,
                                        main_in.load_rsp.data);
        end
        pair_ref[p].check_read_order();

        // -------------------------------------------------------------------
        // Verified retire stream and fetched lines
        // -------------------------------------------------------------------
        if (dcls_trace_i[p].valid === 1'b1) begin
          pair_ref[p].check_trace(dcls_trace_i[p]);
          last_trace_cycle = cycle;
        end else if (dcls_trace_i[p].valid !== 1'b0) begin
          fail($sformatf("pair %0d: trace valid unknown", p));
        end

        if (core_dcls_i[p][ROLE_MAIN].fetch_req.valid === 1'b1) begin
          pair_ref[p].fetched_lines[core_dcls_i[p][ROLE_MAIN].fetch_req.addr[ADDR_W-1:6]] = 1'b1;
        end

        if (irq_fatal_i[p] === 1'b1 && !fatal_ok[p])
          fail($sformatf("pair %0d: fatal interrupt", p));
      end
    end

    for (int p = 0; p < NUM_PAIRS; p++) begin
      main_two_back[p] = main_one_back[p];
      main_one_back[p] = dcls_core_i[p][ROLE_MAIN];
      out_two_back[p]  = out_one_back[p];
      out_one_back[p]  = core_dcls_i[p][ROLE_MAIN];
    end
  end

  // ==========================================================================
  // End of test
  // ==========================================================================

  function automatic bit all_complete();
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (!pair_ref[p].complete()) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void final_check();
    drain_logs();
    for (int p = 0; p < NUM_PAIRS; p++) pair_ref[p].check_complete();
  endfunction

endmodule

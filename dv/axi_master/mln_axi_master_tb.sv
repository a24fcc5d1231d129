// ============================================================================
// mln_axi_master_tb.sv : AXI master unit tests with an L2 responder
// ============================================================================

module mln_axi_master_tb;

  import mln_pkg::*;

  // ==========================================================================
  // Clock, reset, watchdog
  // ==========================================================================

  localparam int PERIOD = 10;
  localparam int DRIVE_DELAY = 2;
  localparam int SETTLE_DELAY = 1;
  localparam int SAMPLE_DELAY = 8;
  localparam int MAX_CYCLES = 200000;
  localparam int READ_IDS = 1 << AXI_ID_W;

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

  mln_rd_issue_t                 issue;
  logic                          ar_free;
  logic          [NUM_PAIRS-1:0] rd_done;
  logic          [NUM_PAIRS-1:0] fill_clean;
  logic          [NUM_PAIRS-1:0] fill_error;
  mln_rd_rsp_t   [NUM_PAIRS-1:0] rd_rsp;
  mln_wr_req_t   [NUM_PAIRS-1:0] wr_req;
  logic          [NUM_PAIRS-1:0] wr_ready;
  mln_wr_rsp_t   [NUM_PAIRS-1:0] wr_rsp;
  mln_axi_ax_t                   aw;
  logic                          aw_ready;
  mln_axi_w_t                    w;
  logic                          w_ready;
  mln_axi_b_t                    b;
  logic                          b_ready;
  mln_axi_ax_t                   ar;
  logic                          ar_ready;
  mln_axi_r_t                    r;
  logic                          r_ready;

  // The unit has no synchronizer in front of it, so the ready flop of the
  // reset wrapper is stood in for by the reset itself
  mln_axi_master u_dut (
    .clk_i              (clk),
    .rst_ni             (rst_n),
    .reset_axi_ready_i  (rst_n),
    .arb_axi_rd_i       (issue),
    .axi_arb_ar_free_o  (ar_free),
    .axi_arb_rd_done_o  (rd_done),
    .axi_arb_fill_clean_o(fill_clean),
    .axi_arb_fill_error_o(fill_error),
    .axi_pair_rd_rsp_o  (rd_rsp),
    .pair_axi_wr_req_i  (wr_req),
    .axi_pair_wr_ready_o(wr_ready),
    .axi_pair_wr_rsp_o  (wr_rsp),
    .axi_aw_o           (aw),
    .axi_aw_ready_i     (aw_ready),
    .axi_w_o            (w),
    .axi_w_ready_i      (w_ready),
    .axi_b_i            (b),
    .axi_b_ready_o      (b_ready),
    .axi_ar_o           (ar),
    .axi_ar_ready_i     (ar_ready),
    .axi_r_i            (r),
    .axi_r_ready_o      (r_ready)
  );

  // ==========================================================================
  // Scoreboard state
  // ==========================================================================

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    int                  beats_left;
    int                  ready_at;
    bit                  error_seen;
    bit                  exokay_seen;
  } mln_read_job_t;

  typedef struct {
    int              pair;
    mln_wr_req_t     store;
    logic [XLEN-1:0] value;
  } mln_store_entry_t;

  // Read as the testbench meant it, before it is spread over the offers
  typedef struct {
    logic [AXI_ID_W-1:0] id;
    mln_size_e           size;
    logic [  ADDR_W-1:0] addr;
  } mln_issued_read_t;

  typedef struct {
    int         pair;
    logic [1:0] resp;
    int         ready_at;
  } mln_write_job_t;

  // Reads
  mln_issued_read_t issued;
  bit               id_busy             [ READ_IDS];
  mln_axi_ax_t      expected_ar         [        $];
  mln_read_job_t    read_jobs           [        $];
  mln_axi_ax_t      ar_seen;
  bit               ar_waiting;
  bit               issued_before;
  bit               first_cycle_after_reset;
  int               fills_taken         [NUM_PAIRS] [2];
  int               fill_halves_taken   [2];
  int               device_loads_taken  [NUM_PAIRS] [4];
  int               resets_with_ar;
  int               reads_issued;
  int               beats_routed;
  int               reads_done;
  int               interleaved_beats;
  int               last_beat_id;
  int               clean_fills;
  int               late_ok_fills;
  int               exokay_fills;

  // Writes
  mln_store_entry_t store_queue         [NUM_PAIRS] [$];
  mln_store_entry_t offered             [NUM_PAIRS];
  mln_store_entry_t expected_aw         [        $];
  mln_store_entry_t expected_w          [        $];
  mln_store_entry_t accepted            [        $];
  mln_write_job_t   write_jobs          [        $];
  int               stores_total;
  int               aw_count;
  int               w_count;
  int               b_count;
  int               stores_sent         [NUM_PAIRS];
  int               responses_seen      [NUM_PAIRS];
  int               responses_expected  [NUM_PAIRS];
  int               others_accepted     [NUM_PAIRS];
  int               max_others_accepted;
  bit               drop_store          [NUM_PAIRS];
  mln_axi_ax_t      aw_seen;
  mln_axi_w_t       w_seen;
  bit               aw_waiting;
  bit               w_waiting;
  int               split_handshakes;
  int               resets_done;


  // Knobs
  int               ar_ready_percent;
  int               aw_ready_percent;
  int               w_ready_percent;
  int               issue_percent;
  int               store_percent;
  int               r_percent;
  int               b_percent;
  int               error_percent;
  int               exokay_percent;

  task automatic check(string what, logic ok);
    if (!ok) begin
      errors++;
      if (errors < 20) $error("cycle %0d: %s", cycle, what);
    end
  endtask

  // ==========================================================================
  // Expected channel contents, from the interface rules
  // ==========================================================================

  function automatic mln_axi_ax_t expected_read(mln_issued_read_t read);
    mln_axi_ax_t ax;
    ax       = '0;
    ax.valid = 1'b1;
    ax.id    = read.id;
    ax.addr  = read.addr;
    if (read.id[1:0] == 2'd2) begin
      ax.len   = 8'd0;
      ax.size  = 3'(read.size);
      ax.burst = 2'b01;
      ax.cache = 4'b0000;
      ax.prot  = 3'b000;
    end else begin
      ax.len   = 8'd3;
      ax.size  = 3'd4;
      ax.burst = 2'b10;
      ax.cache = 4'b1111;
      ax.prot  = 3'b100;
    end
    return ax;
  endfunction

  function automatic mln_axi_ax_t expected_write_address(mln_store_entry_t entry);
    mln_axi_ax_t ax;
    ax       = '0;
    ax.valid = 1'b1;
    ax.id    = 4'(entry.pair * 4);
    ax.addr  = entry.store.addr;
    ax.len   = 8'd0;
    ax.size  = 3'(entry.store.size);
    ax.burst = 2'b01;
    ax.cache = entry.store.device ? 4'b0000 : 4'b1111;
    ax.prot  = 3'b000;
    return ax;
  endfunction

  // Byte k of the store on lane addr[3:0] + k; both 64-bit halves equal
  // Byte k of the stored value on lane addr[3:0] + k, and the core's wdata
  // in both 64-bit halves
  task automatic check_write_data(mln_axi_w_t beat, mln_store_entry_t entry);
    int                    bytes;
    int                    first;
    logic [AXI_STRB_W-1:0] strobes;
    bytes   = 1 << int'(entry.store.size);
    first   = int'(entry.store.addr[3:0]);
    strobes = '0;
    for (int k = 0; k < bytes; k++) begin
      strobes[first+k] = 1'b1;
      check(
          $sformatf(
          "W byte %0d is %h, expected %h", first + k, beat.data[8*(first+k)+:8], entry.value[8*k+:8]
          ), beat.data[8*(first+k)+:8] === entry.value[8*k+:8]);
    end
    check($sformatf("WSTRB %h, expected %h", beat.strb, strobes), beat.strb === strobes);
    check("WDATA is not wdata in both halves", beat.data === {entry.store.data, entry.store.data});
    check("WLAST low", beat.last === 1'b1);
  endtask

  // A naturally aligned store; wdata holds the value in the lanes of addr[2:0]
  function automatic mln_store_entry_t random_store(int pair);
    mln_store_entry_t entry;
    int               bytes;
    entry.pair         = pair;
    entry.store.valid  = 1'b1;
    entry.store.device = 1'($urandom_range(0, 1));
    entry.store.size   = mln_size_e'($urandom_range(0, 3));
    bytes              = 1 << int'(entry.store.size);
    entry.store.addr   = ADDR_W'({$urandom, $urandom}) & ~ADDR_W'(bytes - 1);
    entry.value        = {$urandom, $urandom};
    entry.store.data   = '0;
    for (int k = 0; k < bytes; k++) begin
      entry.store.data[8*(int'(entry.store.addr[2:0])+k)+:8] = entry.value[8*k+:8];
    end
    if (bytes < 8) entry.value = entry.value & ((64'd1 << (8 * bytes)) - 1);
    return entry;
  endfunction

  // ==========================================================================
  // Reset of the environment (the L2 and the pairs are reset with the block)
  // ==========================================================================

  task automatic clear_environment();
    expected_ar.delete();
    read_jobs.delete();
    expected_aw.delete();
    expected_w.delete();
    write_jobs.delete();
    foreach (id_busy[i]) id_busy[i] = 1'b0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      store_queue[p].delete();
      responses_expected[p] = responses_seen[p];
      others_accepted[p]    = 0;
      drop_store[p]         = 1'b0;
    end
    accepted.delete();
    aw_count      = 0;
    w_count       = 0;
    b_count       = 0;
    ar_waiting    = 1'b0;
    issued_before = 1'b0;
    aw_waiting    = 1'b0;
    w_waiting     = 1'b0;
    issue         = '0;
    wr_req        = '0;
    r             = '0;
    b             = '0;
    ar_ready      = 1'b0;
    aw_ready      = 1'b0;
    w_ready       = 1'b0;
  endtask

  task automatic check_quiet(string when);
    check({"ARVALID high ", when}, ar.valid === 1'b0);
    check({"AWVALID high ", when}, aw.valid === 1'b0);
    check({"WVALID high ", when}, w.valid === 1'b0);
    check({"RREADY high ", when}, r_ready === 1'b0);
    check({"BREADY high ", when}, b_ready === 1'b0);
    check({"AR free ", when}, ar_free === 1'b0);
    check({"write ready ", when}, wr_ready === '0);
  endtask

  // Reset asserted between clock edges, with traffic on every channel
  task automatic apply_reset(int cycles);
    #(SETTLE_DELAY);
    resets_with_ar += int'(ar.valid === 1'b1);
    rst_n = 1'b0;
    #(SETTLE_DELAY);
    check_quiet("at reset");
    clear_environment();
    r.valid = 1'b1;
    b.valid = 1'b1;
    repeat (cycles) begin
      @(posedge clk);
      #(DRIVE_DELAY);
      check_quiet("in reset");
      check("R beat routed in reset", rd_rsp[0].valid === 1'b0 && rd_done === '0);
      check("B routed in reset", wr_rsp[0].valid === 1'b0);
    end
    r     = '0;
    b     = '0;
    rst_n = 1'b1;
  endtask

  // RREADY and BREADY are high from the first cycle after reset, which every
  // step checks. A store and a read offered from that cycle are taken in the
  // second cycle.
  task automatic leave_reset();
    int stores_before;
    int reads_before;
    load_stores(1);
    store_percent = 100;
    issue_percent = 100;
    stores_before = stores_total;
    reads_before  = reads_issued;

    first_cycle_after_reset = 1'b1;
    step();
    first_cycle_after_reset = 1'b0;
    check("store taken in the first cycle after reset", stores_total == stores_before);
    check("read issued in the first cycle after reset", reads_issued == reads_before);

    step();
    check("no store taken in the second cycle after reset", stores_total == stores_before + 1);
    check("no read issued in the second cycle after reset", reads_issued == reads_before + 1);
  endtask

  // ==========================================================================
  // Drive: everything the pairs, the arbiter and the L2 present this cycle
  // ==========================================================================

  task automatic drive();
    // Pairs drop accepted stores and present the next one
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (drop_store[p]) begin
        wr_req[p].valid = 1'b0;
        drop_store[p]   = 1'b0;
      end
      if (!wr_req[p].valid && store_queue[p].size() != 0 && $urandom_range(
              0, 99
          ) < store_percent) begin
        offered[p] = store_queue[p].pop_front();
        wr_req[p]  = offered[p].store;
      end
    end

    // L2 handshake readies
    ar_ready = $urandom_range(0, 99) < ar_ready_percent;
    aw_ready = $urandom_range(0, 99) < aw_ready_percent;
    w_ready  = $urandom_range(0, 99) < w_ready_percent;

    // R beat: any read whose data is due, picked at random
    r        = '0;
    if (read_jobs.size() != 0 && $urandom_range(0, 99) < r_percent) begin
      int due[$];
      foreach (read_jobs[i]) if (read_jobs[i].ready_at <= cycle) due.push_back(i);
      if (due.size() != 0) begin
        int pick;
        pick    = due[$urandom_range(0, due.size()-1)];
        r.valid = 1'b1;
        r.id    = read_jobs[pick].id;
        r.data  = {$urandom, $urandom, $urandom, $urandom};
        if ($urandom_range(0, 99) < error_percent) r.resp = 2'($urandom_range(2, 3));
        else if ($urandom_range(0, 99) < exokay_percent) r.resp = AXI_RESP_EXOKAY;
        else r.resp = AXI_RESP_OKAY;
        r.last  = read_jobs[pick].beats_left == 1;
      end
    end

    // B response, oldest first
    b = '0;
    if (write_jobs.size() != 0 && write_jobs[0].ready_at <= cycle && $urandom_range(
            0, 99
        ) < b_percent) begin
      b.valid = 1'b1;
      b.id    = 4'(write_jobs[0].pair * 4);
      b.resp  = write_jobs[0].resp;
    end

    // Every pair offers a read in every cycle, and the arbiter picks one only
    // while the AR register is free. Offers and pair bits of a cycle without
    // a read are random, as they are undefined then.
    #(SETTLE_DELAY);
    issue = '0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      issue.offer[p].kind = AXI_KIND_W'($urandom_range(0, 3));
      issue.offer[p].size = mln_size_e'($urandom_range(0, 3));
      issue.offer[p].addr = ADDR_W'({$urandom, $urandom});
    end
    issue.pair = NUM_PAIRS'($urandom);
    if (ar_free && $urandom_range(0, 99) < issue_percent) begin
      int free_ids[$];
      for (int id = 0; id < READ_IDS; id++) begin
        if (id % 4 != 3 && !id_busy[id]) free_ids.push_back(id);
      end
      if (free_ids.size() != 0) begin
        int id;
        id        = free_ids[$urandom_range(0, free_ids.size()-1)];
        issued.id = 4'(id);
        if (id % 4 == 2) begin
          issued.size = mln_size_e'($urandom_range(0, 3));
          issued.addr = ADDR_W'({$urandom, $urandom}) & ~ADDR_W'((1 << int'(issued.size)) - 1);
        end else begin
          // A fill's AR size is fixed, so the offered size is left random
          issued.size = mln_size_e'($urandom_range(0, 3));
          issued.addr = ADDR_W'({$urandom, $urandom}) & ~ADDR_W'(31);
        end
        issue.valid         = 1'b1;
        issue.pair          = NUM_PAIRS'(1 << (id / 4));
        issue.offer[id / 4] = '{kind: AXI_KIND_W'(id % 4), size: issued.size, addr: issued.addr};
      end
    end
  endtask

  // ==========================================================================
  // Sample: handshakes and routing, checked against the scoreboard
  // ==========================================================================

  task automatic sample ();
    // AR stability, contents and latency
    if (ar_waiting) check("AR changed while waiting", ar === ar_seen);
    if (issued_before) check("read issued in the cycle before is not on AR", ar.valid === 1'b1);
    if (first_cycle_after_reset) begin
      check("ARVALID high in the first cycle after reset", ar.valid === 1'b0);
      check("AR free in the first cycle after reset", ar_free === 1'b0);
    end
    if (ar.valid) begin
      check("AR without an issued read", expected_ar.size() != 0);
      if (expected_ar.size() != 0) begin
        check($sformatf("AR %p, expected %p", ar, expected_ar[0]), ar === expected_ar[0]);
      end
    end
    ar_waiting = ar.valid && !ar_ready;
    ar_seen    = ar;

    // AR handshake
    if (ar.valid && ar_ready && expected_ar.size() != 0) begin
      mln_read_job_t job;
      mln_axi_ax_t   taken;
      taken           = expected_ar.pop_front();
      job.id          = taken.id;
      job.beats_left  = int'(taken.len) + 1;
      job.ready_at    = cycle + $urandom_range(1, 20);
      job.error_seen  = 1'b0;
      job.exokay_seen = 1'b0;
      read_jobs.push_back(job);
      if (taken.id[1:0] == 2'(RD_KIND_DEV)) begin
        device_loads_taken[taken.id[3:2]][taken.size]++;
      end else begin
        fills_taken[taken.id[3:2]][taken.id[0]]++;
        fill_halves_taken[taken.addr[5]]++;
      end
    end

    // Read issue into the AR register, presented in the next cycle
    issued_before = issue.valid;
    if (issue.valid) begin
      check("read issued while the AR register is busy", ar_free === 1'b1);
      expected_ar.push_back(expected_read(issued));
      id_busy[issued.id] = 1'b1;
      reads_issued++;
    end

    // R routing
    check("RREADY low outside reset", r_ready === 1'b1);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      logic mine;
      logic clean;
      logic failing;
      mine  = r.valid && (int'(r.id[3:2]) == p);
      failing = mine && (r.id[1:0] != 2'(RD_KIND_DEV)) &&
                ((r.resp == AXI_RESP_SLVERR) || (r.resp == AXI_RESP_DECERR));
      clean   = mine && r.last && (r.id[1:0] != 2'(RD_KIND_DEV)) &&
                (r.resp != AXI_RESP_SLVERR) && (r.resp != AXI_RESP_DECERR);
      foreach (read_jobs[i]) begin
        if (read_jobs[i].id == r.id && read_jobs[i].error_seen) clean = 1'b0;
        if (read_jobs[i].id == r.id && clean &&
            (read_jobs[i].exokay_seen || r.resp == AXI_RESP_EXOKAY)) begin
          exokay_fills++;
        end
      end
      check($sformatf("R beat valid to pair %0d", p), rd_rsp[p].valid === mine);
      check($sformatf("read done of pair %0d", p), rd_done[p] === (mine && r.last));
      check($sformatf("clean fill of pair %0d is %b, expected %b", p, fill_clean[p], clean),
            fill_clean[p] === clean);
      check($sformatf("fill error of pair %0d is %b, expected %b", p, fill_error[p], failing),
            fill_error[p] === failing);
      clean_fills += int'(clean);
      if (mine) begin
        check("R kind", rd_rsp[p].kind === r.id[1:0]);
        check("R data", rd_rsp[p].data === r.data);
        check("R resp", rd_rsp[p].resp === r.resp);
        check("R last", rd_rsp[p].last === r.last);
      end
    end
    if (r.valid) begin
      beats_routed++;
      foreach (read_jobs[i]) begin
        if (read_jobs[i].id == r.id) begin
          if (r.last && r.resp == AXI_RESP_OKAY && read_jobs[i].error_seen && r.id[1:0] != 2'(RD_KIND_DEV)) begin
            late_ok_fills++;
          end
          read_jobs[i].error_seen  = read_jobs[i].error_seen ||
                                     (r.resp == AXI_RESP_SLVERR) || (r.resp == AXI_RESP_DECERR);
          read_jobs[i].exokay_seen = read_jobs[i].exokay_seen || (r.resp == AXI_RESP_EXOKAY);
          read_jobs[i].beats_left--;
          if (read_jobs[i].beats_left != 0 && last_beat_id >= 0 && last_beat_id != int'(r.id)) begin
            interleaved_beats++;
          end
          if (read_jobs[i].beats_left == 0) begin
            id_busy[r.id] = 1'b0;
            reads_done++;
            read_jobs.delete(i);
          end
          break;
        end
      end
      last_beat_id = int'(r.id);
    end

    // Store acceptance and round-robin bound
    check("write ready to more than one pair", $onehot0(wr_ready));
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (wr_req[p].valid && wr_ready[p]) begin
        mln_store_entry_t entry;
        entry = offered[p];
        check("store presented differs from the one offered", entry.store === wr_req[p]);
        expected_aw.push_back(entry);
        expected_w.push_back(entry);
        accepted.push_back(entry);
        stores_total++;
        drop_store[p] = 1'b1;
        stores_sent[p]++;
        for (int other = 0; other < NUM_PAIRS; other++) begin
          if (other == p || !wr_req[other].valid) others_accepted[other] = 0;
          else begin
            others_accepted[other]++;
            if (others_accepted[other] > max_others_accepted)
              max_others_accepted = others_accepted[other];
          end
        end
      end
    end

    // AW and W: stability, contents and order
    if (aw_waiting) check("AW changed while waiting", aw === aw_seen);
    if (w_waiting) check("W changed while waiting", w === w_seen);
    if (aw.valid) begin
      check("AW without an accepted store", expected_aw.size() != 0);
      if (expected_aw.size() != 0) begin
        check($sformatf("AW %p, expected %p", aw, expected_write_address(expected_aw[0])),
              aw === expected_write_address(expected_aw[0]));
      end
    end
    if (w.valid && expected_w.size() != 0) check_write_data(w, expected_w[0]);
    if (w.valid) check("W without an accepted store", expected_w.size() != 0);
    if (aw.valid && w.valid && (aw_ready != w_ready)) split_handshakes++;
    aw_waiting = aw.valid && !aw_ready;
    w_waiting  = w.valid && !w_ready;
    aw_seen    = aw;
    w_seen     = w;
    if (aw.valid && aw_ready && expected_aw.size() != 0) begin
      void'(expected_aw.pop_front());
      aw_count++;
    end
    if (w.valid && w_ready && expected_w.size() != 0) begin
      void'(expected_w.pop_front());
      w_count++;
    end

    // A store is answered once both its address and its data were taken
    while (b_count < aw_count && b_count < w_count) begin
      mln_write_job_t job;
      job.pair     = accepted[b_count].pair;
      job.resp     = ($urandom_range(0, 99) < error_percent) ? 2'b10 : 2'b00;
      job.ready_at = cycle + $urandom_range(1, 10);
      write_jobs.push_back(job);
      responses_expected[job.pair]++;
      b_count++;
    end

    // B routing
    check("BREADY low outside reset", b_ready === 1'b1);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      logic mine;
      mine = b.valid && (int'(b.id[3:2]) == p);
      check($sformatf("B valid to pair %0d", p), wr_rsp[p].valid === mine);
      if (mine) check("B resp", wr_rsp[p].resp === b.resp);
      if (mine) responses_seen[p]++;
    end
    if (b.valid) void'(write_jobs.pop_front());
  endtask

  // Ready of each pair must not change with any request valid of the cycle
  task automatic check_ready_independence();
    logic        [NUM_PAIRS-1:0] ready_before;
    mln_wr_req_t [NUM_PAIRS-1:0] saved;
    ready_before = wr_ready;
    saved        = wr_req;
    for (int p = 0; p < NUM_PAIRS; p++) wr_req[p].valid = ~wr_req[p].valid;
    #(SETTLE_DELAY);
    check("write ready follows the request valid", wr_ready === ready_before);
    wr_req = saved;
    #(SETTLE_DELAY);
  endtask

  task automatic step();
    drive();
    if ($urandom_range(0, 3) == 0) check_ready_independence();
    #(SAMPLE_DELAY - DRIVE_DELAY - 3 * SETTLE_DELAY);
    sample ();
    @(posedge clk);
    #(DRIVE_DELAY);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic set_knobs(int ready_percent, int traffic_percent);
    ar_ready_percent = ready_percent;
    aw_ready_percent = ready_percent;
    w_ready_percent  = ready_percent;
    issue_percent    = traffic_percent;
    store_percent    = traffic_percent;
    r_percent        = 75;
    b_percent        = 60;
    error_percent    = 10;
    exokay_percent   = 5;
  endtask

  task automatic load_stores(int per_pair);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      for (int n = 0; n < per_pair; n++) store_queue[p].push_back(random_store(p));
    end
  endtask

  function automatic bit environment_idle();
    bit idle;
    idle = expected_ar.size() == 0 && read_jobs.size() == 0 && expected_aw.size() == 0 &&
           expected_w.size() == 0 && write_jobs.size() == 0 && !ar.valid && !aw.valid && !w.valid;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      idle &= store_queue[p].size() == 0 && !wr_req[p].valid;
    end
    return idle;
  endfunction

  task automatic drain(int limit);
    int n;
    issue_percent = 0;
    n             = 0;
    while (!environment_idle() && n < limit) begin
      step();
      n++;
    end
    check("traffic did not drain", environment_idle());
    for (int p = 0; p < NUM_PAIRS; p++) begin
      check($sformatf(
            "pair %0d got %0d write responses, expected %0d",
            p,
            responses_seen[p],
            responses_expected[p]
            ), responses_seen[p] == responses_expected[p]);
    end
  endtask

  task automatic clear_read_counts();
    foreach (fills_taken[p, slot]) fills_taken[p][slot] = 0;
    foreach (device_loads_taken[p, size]) device_loads_taken[p][size] = 0;
    foreach (fill_halves_taken[half]) fill_halves_taken[half] = 0;
  endtask

  // Every pair must have had an AR checked for each fill slot and load size
  task automatic check_read_counts();
    int fewest_fills;
    int fewest_loads;
    fewest_fills = fills_taken[0][0];
    fewest_loads = device_loads_taken[0][0];
    for (int p = 0; p < NUM_PAIRS; p++) begin
      for (int slot = 0; slot < 2; slot++) begin
        check($sformatf("no fill AR of pair %0d slot %0d", p, slot), fills_taken[p][slot] > 0);
        if (fills_taken[p][slot] < fewest_fills) fewest_fills = fills_taken[p][slot];
      end
      for (int size = 0; size < 4; size++) begin
        check($sformatf("no device load AR of pair %0d with %0d bytes", p, 1 << size),
              device_loads_taken[p][size] > 0);
        if (device_loads_taken[p][size] < fewest_loads) fewest_loads = device_loads_taken[p][size];
      end
    end
    check("no fill AR of a lower half line", fill_halves_taken[0] > 0);
    check("no fill AR of an upper half line", fill_halves_taken[1] > 0);
    $display("reads: at least %0d fill ARs per pair and slot, %0d device load ARs per pair and size",
             fewest_fills, fewest_loads);
  endtask

  // Reads and writes with random backpressure on every channel
  task automatic test_traffic(int cycles, bit with_resets);
    reads_issued      = 0;
    beats_routed      = 0;
    interleaved_beats = 0;
    stores_total      = 0;
    split_handshakes  = 0;
    resets_done       = 0;
    resets_with_ar    = 0;
    clear_read_counts();
    set_knobs(60, 50);
    load_stores(cycles / 8);
    for (int n = 0; n < cycles; n++) begin
      // The first reset waits for a pending AR, to see it cleared at once
      if (with_resets && (resets_with_ar == 0 ? ar.valid === 1'b1 && n >= 100 :
                          $urandom_range(0, 799) == 0)) begin
        apply_reset($urandom_range(1, 4));
        leave_reset();
        load_stores(40);
        resets_done++;
        set_knobs(60, 50);
      end
      step();
    end
    drain(2000);
    check("no read beat interleaved with another read", interleaved_beats > 0);
    check("reset test made no reset", !with_resets || resets_done > 0);
    check("no reset while ARVALID was high", !with_resets || resets_with_ar > 0);
    check_read_counts();
    check("AWREADY and WREADY never split", split_handshakes > 0);
    check("no fill ended clean", clean_fills > 0);
    check("no fill ended with an OKAY beat after an error beat", late_ok_fills > 0);
    check("no fill with an EXOKAY beat ended clean", exokay_fills > 0);
    check($sformatf("a pair waited for %0d stores of others, bound 3", max_others_accepted),
          max_others_accepted <= 3);
    $display(
        "traffic: %0d reads, %0d beats, %0d interleaved, %0d stores, %0d split handshakes, %0d resets",
        reads_issued, beats_routed, interleaved_beats, stores_total, split_handshakes, resets_done);
    $display("traffic: %0d clean fills, %0d fills ending OKAY after an error beat", clean_fills,
             late_ok_fills);
    if (with_resets) $display("traffic: %0d resets with ARVALID high", resets_with_ar);
  endtask

  // Four pairs with full queues and no backpressure: one store per cycle
  task automatic test_write_rate();
    int start;
    int stores_at_start;
    set_knobs(100, 0);
    store_percent   = 100;
    stores_at_start = stores_total;
    load_stores(16);
    start = cycle;
    while (stores_total - stores_at_start < 64 && cycle - start < 200) step();
    check($sformatf("64 stores took %0d cycles, limit 66", cycle - start), cycle - start <= 66);
    check("unfair write order", max_others_accepted <= 3);
    $display("write rate: 64 stores from four pairs in %0d cycles", cycle - start);
    drain(500);
  endtask


  initial begin
    string test_name;
    errors              = 0;
    reads_issued        = 0;
    beats_routed        = 0;
    reads_done          = 0;
    interleaved_beats   = 0;
    last_beat_id        = -1;
    clean_fills         = 0;
    late_ok_fills       = 0;
    exokay_fills        = 0;
    split_handshakes    = 0;
    max_others_accepted = 0;
    stores_total        = 0;
    resets_done         = 0;
    foreach (stores_sent[p]) begin
      stores_sent[p]    = 0;
      responses_seen[p] = 0;
    end
    // Reset falls after time zero so that an asynchronous reset edge is seen
    // also when the design starts from a random state
    rst_n = 1'b1;
    clear_environment();
    set_knobs(60, 50);
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    case (test_name)
      "all", "traffic", "rate", "reset": ;
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    apply_reset(3);
    leave_reset();
    drain(500);

    if (test_name == "traffic" || test_name == "all") test_traffic(6000, 0);
    if (test_name == "rate" || test_name == "all") test_write_rate();
    if (test_name == "reset" || test_name == "all") test_traffic(6000, 1);

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule

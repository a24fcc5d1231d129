// ============================================================================
// mln_icache.sv : instruction cache with SECDED and tag parity
// ============================================================================

module mln_icache
  import mln_pkg::*;
  import mln_icache_pkg::*;
#(
    parameter int unsigned PAIR_ID = 0
) (
    input  logic                            clk_i,
    /* verilator lint_off SYNCASYNCNET */
    input  logic                            rst_ni,
    input  logic                            reset_icache_ready_i,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                            ctrl_icache_run_i,
    input  logic                            ctrl_icache_block_i,
    input  logic                            ctrl_icache_flush_i,
    input  logic                            ctrl_icache_clear_i,
    output logic                            icache_ctrl_busy_o,
    input  mln_cfg_t                        cfg_i,
    input  mln_fetch_req_t                  core_icache_req_i,
    output logic                            icache_core_ready_o,
    output mln_fetch_rsp_t                  icache_core_rsp_o,
    output mln_rd_req_t    [FILL_SLOTS-1:0] icache_arb_rd_req_o,
    input  logic           [FILL_SLOTS-1:0] arb_icache_grant_i,
    input  logic                            arb_icache_proven_i,
    input  mln_rd_rsp_t                     axi_icache_rd_rsp_i,
    output logic           [           1:0] icache_arb_token_take_o,
    input  mln_scrub_req_t                  scrub_icache_req_i,
    output logic                            icache_scrub_ack_o,
    output mln_event_t                      icache_fcu_fetch_event_o,
    output mln_event_t                      icache_fcu_fill_event_o,
    output mln_event_t                      icache_fcu_scrub_event_o
);

  if (PAIR_ID >= NUM_PAIRS) begin : g_pair_id_check
    $error("mln_icache: PAIR_ID %0d out of range", PAIR_ID);
  end

  // ==========================================================================
  // Declarations
  // ==========================================================================

  logic                                                       kill;

  // Array schedule
  logic                                                       scrub_valid;
  logic                                                       scrub_forced;
  logic                                                       scrub_held_q;
  logic                    [  ROW_IDX_W-1:0]                  scrub_held_row_q;
  logic                                                       scrub_hold;
  logic                                                       scrub_forced_read;
  logic                                                       row_pending_any;
  logic                                                       row_urgent;
  logic                                                       array_free;
  logic                                                       lookup_open;
  logic                                                       pipe_open;
  logic                                                       fetch_open;
  logic                                                       lookup_read;
  logic                                                       scrub_offer;
  logic                                                       write_go;
  logic                    [ FILL_SLOTS-1:0]                  slot_write_pick;
  logic                    [ FILL_SLOTS-1:0]                  slot_write_go;
  logic                                                       probe_go;
  logic                                                       replay_go;
  logic                                                       fetch_go;
  logic                                                       probe_read;
  logic                                                       replay_read;
  logic                                                       fetch_room;
  logic                                                       fetch_read;
  logic                                                       scrub_unforced;
  logic                                                       scrub_go;
  logic                                                       scrub_ack;
  logic                    [  ROW_IDX_W-1:0]                  scrub_row;
  logic                                                       data_read;
  logic                                                       tag_read;
  logic                    [  ROW_IDX_W-1:0]                  array_row;
  logic                    [      SET_W-1:0]                  array_set;

  // Arrays
  logic                    [ CACHE_WAYS-1:0][TAG_ENTRY_W-1:0] tag_rdata;
  logic                    [ CACHE_WAYS-1:0][   ROW_BITS-1:0] data_rdata;
  logic                    [ CACHE_SETS-1:0][ CACHE_WAYS-1:0] valid_q;
  logic                    [ CACHE_SETS-1:0][     PLRU_W-1:0] plru_q;
  mln_icache_valid_upd_t                                      valid_upd_next;
  mln_icache_valid_upd_t                                      valid_upd_q;
  mln_icache_valid_upd_t                                      scrub_upd_next;
  mln_icache_valid_upd_t                                      scrub_upd_q;
  mln_icache_valid_upd_t                                      valid_upd_copy_q;
  mln_icache_valid_upd_t                                      scrub_upd_copy_q;
  mln_icache_plru_upd_t                                       plru_upd_q;

  // Next-line probe
  logic                                                       probe_valid_q;
  logic                                                       probe_valid_next;
  logic                                                       probe_pick_q;
  logic                                                       probe_set_pick_q;
  logic                    [     LINE_W-1:0]                  probe_line_q;

  // Pipeline
  mln_icache_op_e                                             pipe_f1_op;
  logic                    [     ADDR_W-1:0]                  pipe_f1_addr;
  logic                    [TRACK_IDX_W-1:0]                  pipe_f1_idx;
  logic                    [ CACHE_WAYS-1:0]                  pipe_f1_valid;
  logic                    [      SET_W-1:0]                  pipe_f2_set;
  logic                    [ CACHE_WAYS-1:0]                  pipe_f2_fill_ways;
  logic                    [     PLRU_W-1:0]                  pipe_f2_plru_next;
  logic                                                       pipe_deliver;
  logic                                                       pipe_deliver_error;
  logic                    [       XLEN-1:0]                  pipe_deliver_data;
  logic                                                       pipe_squash;
  mln_icache_wait_e                                           pipe_wait;
  logic                    [     SLOT_W-1:0]                  pipe_wait_slot;
  logic                                                       pipe_wait_owner;
  logic                                                       pipe_mark;
  logic                                                       pipe_mark_hint_valid;
  logic                    [      WAY_W-1:0]                  pipe_mark_hint_way;
  mln_icache_alloc_t                                          pipe_alloc;
  logic                                                       pipe_token;
  mln_icache_valid_upd_t                                      pipe_valid_upd;
  mln_icache_plru_upd_t                                       pipe_plru_upd;
  logic                                                       pipe_probe;
  logic                    [     LINE_W-1:0]                  pipe_probe_line;
  mln_event_t                                                 pipe_event;
  // Observation points read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                       pipe_f2_lookup;
  logic                                                       pipe_f2_fetch;
  logic                    [ CACHE_WAYS-1:0]                  pipe_f2_match;
  logic                    [ CACHE_WAYS-1:0]                  pipe_f2_parity;
  logic                                                       pipe_f3_lookup;
  logic                                                       pipe_f3_fetch;
  logic                    [TRACK_IDX_W-1:0]                  pipe_f3_idx;
  logic                    [      SET_W-1:0]                  pipe_f3_set;
  logic                    [     ADDR_W-1:0]                  pipe_f3_addr;
  logic                                                       pipe_f3_hit;
  logic                    [ ECC_CODE_W-1:0]                  pipe_f3_code;
  logic                    [ CACHE_WAYS-1:0]                  pipe_f3_parity;
  logic                    [ CACHE_WAYS-1:0]                  pipe_f3_valid;
  logic                    [     PLRU_W-1:0]                  pipe_f3_plru;
  /* verilator lint_on UNUSEDSIGNAL */

  // Replay queue
  logic                    [TRACK_IDX_W-1:0]                  replay_tail_idx;
  logic                                                       replay_accept_ok;
  logic                                                       replay_issue_valid;
  logic                                                       replay_issue_pick;
  logic                    [TRACK_IDX_W-1:0]                  replay_issue_idx;
  logic                    [     ADDR_W-1:0]                  replay_issue_addr;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                    [TRACK_IDX_W-1:0]                  replay_head_idx;
  mln_icache_entry_t                                          replay_head_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                       fwd_valid;
  logic                                                       fwd_error;
  logic                    [       XLEN-1:0]                  fwd_data;
  /* verilator lint_off UNUSEDSIGNAL */
  mln_icache_wait_e                                           replay_wait;
  logic                    [TRACK_PTR_W-1:0]                  replay_count;
  logic                    [TRACK_PTR_W-1:0]                  replay_issued;
  /* verilator lint_on UNUSEDSIGNAL */

  // Fill slots
  logic                                                       beat_fill;
  logic                                                       beat_valid;
  logic                    [     SLOT_W-1:0]                  beat_slot;
  logic                                                       beat_error;
  mln_icache_beat_t                                           beat;
  mln_icache_slot_status_t [ FILL_SLOTS-1:0]                  slot_status;
  mln_icache_slot_state_e  [ FILL_SLOTS-1:0]                  slot_state;
  logic                    [ FILL_SLOTS-1:0]                  slot_half;
  logic                    [ FILL_SLOTS-1:0][ BEAT_CNT_W-1:0] slot_beat_count;
  mln_icache_row_write_t   [ FILL_SLOTS-1:0]                  slot_row_write;
  mln_icache_write_copy_t  [ FILL_SLOTS-1:0]                  slot_write_copy;
  logic                    [ FILL_SLOTS-1:0]                  slot_data_pick;
  logic                    [ FILL_SLOTS-1:0]                  slot_error_first;
  logic                    [ FILL_SLOTS-1:0]                  slot_busy;
  mln_icache_valid_upd_t   [ FILL_SLOTS-1:0]                  fill_valid_upd;
  mln_icache_valid_upd_t   [ FILL_SLOTS-1:0]                  fill_upd_q;

  // Scrub check
  logic                    [      SET_W-1:0]                  scrub_f2_set;
  logic                    [      SET_W-1:0]                  scrub_f3_set;
  logic                    [ CACHE_WAYS-1:0]                  scrub_f3_valid;
  logic                                                       scrub_ready;
  mln_icache_valid_upd_t                                      scrub_valid_upd;
  mln_event_t                                                 scrub_event;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                       scrub_overflow;
  /* verilator lint_on UNUSEDSIGNAL */

  // Outputs
  mln_fetch_rsp_t                                             rsp_next;
  mln_fetch_rsp_t                                             rsp_q;
  mln_event_t                                                 fetch_event_q;
  mln_event_t                                                 fill_event_q;
  mln_event_t                                                 scrub_event_q;
  logic                    [            1:0]                  token_q;

  assign kill = ctrl_icache_flush_i || ctrl_icache_clear_i;

  // ==========================================================================
  // Array schedule
  // ==========================================================================

  // Priority: forced scrub, row writes, probe, replay, new fetch, unforced scrub
  always_comb begin
    row_pending_any = 1'b0;
    row_urgent      = 1'b0;
    for (int unsigned s = 0; s < FILL_SLOTS; s++) begin
      row_pending_any |= slot_row_write[s].valid;
      row_urgent |= slot_row_write[s].valid && slot_row_write[s].waited;
    end
  end

  // The ready copy of the reset gates the handshakes, so nothing is accepted
  // during reset and a fetch presented across it is accepted in the first
  // cycle after. It is a flop of its own, so the reset net drives resets
  // only and its buffer tree stays off the array enables.
  // A scrubber read, forced or not, waits while its events would find the
  // event queue full.
  assign scrub_valid       = reset_icache_ready_i && scrub_icache_req_i.valid && scrub_ready;
  assign scrub_forced      = scrub_valid && scrub_icache_req_i.forced;

  // Held forced read
  // A forced read is always taken at once. When a row has already waited a
  // cycle, the row is written first and the read is held for one cycle, in
  // which it goes ahead of everything else. This keeps a fill within its
  // latency when forced reads come back to back, which the scrubber itself
  // never does. Such reads then stay one cycle late until a cycle without one.
  assign scrub_hold        = scrub_forced && (scrub_held_q || row_urgent);
  assign scrub_forced_read = scrub_held_q || (scrub_forced && !row_urgent);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) scrub_held_q <= 1'b0;
    else scrub_held_q <= scrub_hold;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) scrub_held_row_q <= '0;
    else if (scrub_hold) scrub_held_row_q <= scrub_icache_req_i.row;
  end

  assign write_go       = !scrub_forced_read && row_pending_any;
  assign array_free     = reset_icache_ready_i && !scrub_forced_read && !row_pending_any;
  assign lookup_open    = array_free && ctrl_icache_run_i;
  assign pipe_open      = lookup_open && !kill;
  assign probe_go       = pipe_open && probe_valid_q;
  assign replay_go      = pipe_open && !probe_valid_q && replay_issue_valid;
  assign fetch_open     = pipe_open && !probe_valid_q && replay_accept_ok;
  assign fetch_go       = icache_core_ready_o && core_icache_req_i.valid;
  assign scrub_row      = scrub_held_q ? scrub_held_row_q : scrub_icache_req_i.row;

  // Lookup reads of the arrays leave out the kill, which arrives late through
  // a wide buffer tree. A read started in a kill cycle is dropped in F2.
  assign probe_read     = lookup_open && probe_valid_q;
  assign replay_read    = lookup_open && !probe_valid_q && replay_issue_valid;
  assign fetch_room     = lookup_open && !probe_valid_q && replay_accept_ok;
  assign fetch_read     = fetch_room && !ctrl_icache_block_i && core_icache_req_i.valid;
  assign lookup_read    = probe_read || replay_read || fetch_read;

  // An unforced scrub read goes when no lookup goes, which is a lookup read
  // outside a kill cycle. It is formed from the reads and the kill, and the
  // array enables below are reduced from it by hand, so neither waits for
  // the go signals of the pipeline and their buffer trees.
  assign scrub_offer    = array_free && scrub_valid && !scrub_icache_req_i.forced;
  assign scrub_unforced = scrub_offer && (kill || !lookup_read);
  assign scrub_go       = scrub_forced_read || scrub_unforced;
  assign scrub_ack      = scrub_forced || scrub_unforced;

  // Slots filling the same way in different sets share its macros, so the row
  // that has waited goes first, else slot 0. The pick comes from flops, and
  // the schedule only decides whether it goes. The write data is picked the
  // same way from the slots' copies of their row state.
  always_comb begin
    for (int unsigned s = 0; s < FILL_SLOTS; s++) begin
      slot_write_pick[s] = slot_row_write[s].valid;
      slot_data_pick[s]  = slot_write_copy[s].valid;
    end
    if (slot_write_pick[0] && slot_write_pick[1] &&
        slot_row_write[0].way == slot_row_write[1].way) begin
      if (slot_row_write[1].waited && !slot_row_write[0].waited) slot_write_pick[0] = 1'b0;
      else slot_write_pick[1] = 1'b0;
    end
    if (slot_data_pick[0] && slot_data_pick[1] &&
        slot_write_copy[0].way == slot_write_copy[1].way) begin
      if (slot_write_copy[1].waited && !slot_write_copy[0].waited) slot_data_pick[0] = 1'b0;
      else slot_data_pick[1] = 1'b0;
    end
  end

  assign slot_write_go = slot_write_pick & {FILL_SLOTS{write_go}};

  always_comb begin
    pipe_f1_op = OP_NONE;
    if (fetch_go || replay_go) pipe_f1_op = OP_FETCH;
    else if (probe_go) pipe_f1_op = OP_PROBE;
  end

  // The F1 address is chosen from flops alone. A waiting probe or replay is
  // the only lookup that the arrays can take in its cycle, since no new
  // fetch is accepted while either waits, and without a lookup the address
  // is not used. This keeps the array schedule off the address path. The
  // select comes from copies of the probe and replay flags, so the wide mux
  // does not load the flags that drive the schedule.
  always_comb begin
    pipe_f1_addr = core_icache_req_i.addr;
    pipe_f1_idx  = replay_tail_idx;
    if (probe_pick_q) begin
      pipe_f1_addr = {probe_line_q, {LINE_OFFSET_W{1'b0}}};
    end else if (replay_issue_pick) begin
      pipe_f1_addr = replay_issue_addr;
      pipe_f1_idx  = replay_issue_idx;
    end
  end

  // A probe reads only the tags
  assign data_read = fetch_read || replay_read || scrub_forced_read
      || (scrub_offer && (kill || !probe_read));
  assign tag_read  = lookup_read || scrub_forced_read || scrub_offer;
  assign array_row = scrub_go ? scrub_row : row_of(pipe_f1_addr);
  assign array_set = array_row[ROW_IDX_W-1:1];

  // ==========================================================================
  // Arrays
  // ==========================================================================

  for (genvar w = 0; w < CACHE_WAYS; w++) begin : g_way
    localparam int unsigned WAY = w;

    logic                   row_write_go;
    logic                   tag_write_go;
    logic [  ROW_IDX_W-1:0] write_row;
    logic [TAG_ENTRY_W-1:0] write_tag_entry;
    logic [   ROW_BITS-1:0] write_data;
    logic                   data_req;
    logic                   tag_req;
    logic [  ROW_IDX_W-1:0] data_addr;
    logic [      SET_W-1:0] tag_addr;

    logic [ FILL_SLOTS-1:0] slot_picks;
    logic [ FILL_SLOTS-1:0] slot_writes;

    // At most one slot is picked for a way. The address takes the writer
    // from the highest slot and the data from the lowest slot picked by the
    // copies, so the wide data mux stays off the macro address path.
    always_comb begin
      row_write_go = 1'b0;
      tag_write_go = 1'b0;
      write_row    = slot_row_write[0].row;
      for (int unsigned s = 0; s < FILL_SLOTS; s++) begin
        slot_picks[s]  = slot_write_pick[s] && slot_row_write[s].way == WAY_W'(WAY);
        slot_writes[s] = slot_picks[s] && write_go;
        row_write_go |= slot_writes[s];
        tag_write_go |= slot_writes[s] && slot_row_write[s].tag_write;
        if (slot_picks[s]) write_row = slot_row_write[s].row;
      end
    end

    always_comb begin
      write_tag_entry = slot_row_write[FILL_SLOTS-1].tag_entry;
      write_data      = slot_row_write[FILL_SLOTS-1].data;
      for (int s = FILL_SLOTS - 2; s >= 0; s--) begin
        if (slot_data_pick[s] && slot_write_copy[s].way == WAY_W'(WAY)) begin
          write_tag_entry = slot_row_write[s].tag_entry;
          write_data      = slot_row_write[s].data;
        end
      end
    end

    assign data_req  = data_read || row_write_go;
    assign data_addr = row_write_go ? write_row : array_row;
    assign tag_req   = tag_read || tag_write_go;
    assign tag_addr  = tag_write_go ? write_row[ROW_IDX_W-1:1] : array_set;

    mln_ram_sp #(
        .DEPTH(CACHE_ROWS),
        .WIDTH(ROW_BITS)
    ) u_data_ram (
        .clk_i  (clk_i),
        .req_i  (data_req),
        .we_i   (row_write_go),
        .addr_i (data_addr),
        .wdata_i(write_data),
        .rdata_o(data_rdata[w])
    );

    mln_ram_sp #(
        .DEPTH(CACHE_SETS),
        .WIDTH(TAG_ENTRY_W)
    ) u_tag_ram (
        .clk_i  (clk_i),
        .req_i  (tag_req),
        .we_i   (tag_write_go),
        .addr_i (tag_addr),
        .wdata_i(write_tag_entry),
        .rdata_o(tag_rdata[w])
    );
  end

  // ==========================================================================
  // Valid bits and pseudo-LRU
  // ==========================================================================

  always_comb begin
    for (int unsigned s = 0; s < FILL_SLOTS; s++) begin
      fill_valid_upd[s]       = '0;
      fill_valid_upd[s].valid = slot_write_go[s] && slot_row_write[s].last;
      fill_valid_upd[s].set   = slot_row_write[s].row[ROW_IDX_W-1:1];
      fill_valid_upd[s].ways  = CACHE_WAYS'(1'b1) << slot_row_write[s].way;
    end
  end

  // The pipe and scrub updates are registered and written one cycle after
  // their F3 decisions, to keep the decode of 128 sets off the decision
  // paths. A way that a fill completes in the decision cycle is taken out
  // of the clear, as a set clear would otherwise drop the new line.
  always_comb begin
    valid_upd_next = pipe_valid_upd;
    scrub_upd_next = scrub_valid_upd;
    for (int unsigned s = 0; s < FILL_SLOTS; s++) begin
      valid_upd_next.ways &= ~upd_ways(fill_valid_upd[s], pipe_valid_upd.set);
      scrub_upd_next.ways &= ~upd_ways(fill_valid_upd[s], scrub_valid_upd.set);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_upd_q <= '0;
      scrub_upd_q <= '0;
      plru_upd_q  <= '0;
    end else begin
      valid_upd_q <= valid_upd_next;
      scrub_upd_q <= scrub_upd_next;
      plru_upd_q  <= pipe_plru_upd;
    end
  end

  // The lines that fills complete are written one cycle later too, so the
  // row write schedule stays off the set decode. A pair clear drops them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_upd_q <= '0;
    end else begin
      for (int unsigned s = 0; s < FILL_SLOTS; s++) begin
        fill_upd_q[s]       <= fill_valid_upd[s];
        fill_upd_q[s].valid <= fill_valid_upd[s].valid && !ctrl_icache_clear_i;
      end
    end
  end

  // The F2 and F3 checks take the pending clears from copies, so their
  // compares do not wait for the buffer trees of the 128-set decode
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_upd_copy_q <= '0;
      scrub_upd_copy_q <= '0;
    end else begin
      valid_upd_copy_q <= valid_upd_next;
      scrub_upd_copy_q <= scrub_upd_next;
    end
  end

  // Array clear
  // The pair clear drives every unit of the pair, so the valid and PLRU bits
  // take it from flops of their own and are cleared one cycle later. The
  // clear leaves every fill slot idle, so no line completes in that cycle,
  // and the set reads below take the pending clear into account. The arrays
  // have one copy of the clear flop for every eight sets, and the set reads
  // one more, because a single flop would drive over a thousand loads.
  localparam int unsigned CLEAR_COPIES   = 16;
  localparam int unsigned SETS_PER_CLEAR = CACHE_SETS / CLEAR_COPIES;

  logic [CLEAR_COPIES-1:0] clear_arrays_q;
  logic                    clear_reads_q;
  logic [      PLRU_W-1:0] plru_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_arrays_q <= '0;
      clear_reads_q  <= 1'b0;
    end else begin
      clear_arrays_q <= {CLEAR_COPIES{ctrl_icache_clear_i}};
      clear_reads_q  <= ctrl_icache_clear_i;
    end
  end

  assign plru_write = clear_reads_q ? '0 : plru_upd_q.bits;

  logic [CACHE_SETS-1:0]                 valid_en;
  logic [CACHE_SETS-1:0][CACHE_WAYS-1:0] valid_read;
  logic [CACHE_SETS-1:0][CACHE_WAYS-1:0] valid_next;
  logic [CACHE_SETS-1:0]                 plru_en;

  // A fill finishing its line wins over a clear of the same way. Each set
  // is also read out with its registered updates applied, which is what the
  // set reads below take.
  always_comb begin
    for (int unsigned i = 0; i < CACHE_SETS; i++) begin
      logic                  clear;
      logic [CACHE_WAYS-1:0] clear_ways;
      logic [CACHE_WAYS-1:0] set_ways;
      clear      = clear_arrays_q[i/SETS_PER_CLEAR];
      clear_ways = upd_ways(valid_upd_q, SET_W'(i)) | upd_ways(scrub_upd_q, SET_W'(i));
      set_ways   = '0;
      for (int unsigned s = 0; s < FILL_SLOTS; s++) begin
        set_ways |= upd_ways(fill_upd_q[s], SET_W'(i));
      end
      valid_read[i] = (valid_q[i] & ~clear_ways) | set_ways;
      valid_en[i] = clear || (|clear_ways) || (|set_ways);
      valid_next[i] = clear ? set_ways : valid_read[i];
      plru_en[i] = clear || (plru_upd_q.valid && plru_upd_q.set == SET_W'(i));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      plru_q  <= '0;
    end else begin
      for (int unsigned i = 0; i < CACHE_SETS; i++) begin
        if (valid_en[i]) valid_q[i] <= valid_next[i];
        if (plru_en[i]) plru_q[i] <= plru_write;
      end
    end
  end

  // Set reads
  // A set is read with the registered updates and a pending clear taken as
  // written, since they reach the arrays only at the end of the cycle. The
  // updates are applied to every set ahead of the 128-set mux, so the mux
  // is the last step behind the core's address, which comes late. The
  // lookup reads its valid bits in F1, so the F2 hit compare starts from
  // flops, and the updates decided while it is in F2 and F3 are applied from
  // their registers there. The set of a waiting probe or replay is read
  // apart and the result is chosen last. A row write never shares a cycle
  // with an F1 read, so no fill completes in the F1 cycle. The pair clear
  // itself kills the lookup.
  logic [1:0][     SET_W-1:0] f1_sets;
  logic [1:0][CACHE_WAYS-1:0] f1_reads;

  always_comb begin
    f1_sets[0] = set_of(core_icache_req_i.addr);
    f1_sets[1] = probe_set_pick_q ? line_set(probe_line_q) : set_of(replay_issue_addr);
    for (int unsigned k = 0; k < 2; k++) begin
      f1_reads[k] = valid_read[f1_sets[k]];
    end
    pipe_f1_valid = (probe_pick_q || replay_issue_pick) ? f1_reads[1] : f1_reads[0];
    if (clear_reads_q) pipe_f1_valid = '0;
  end

  always_comb begin
    pipe_f2_fill_ways = '0;
    for (int unsigned s = 0; s < FILL_SLOTS; s++) begin
      pipe_f2_fill_ways |= upd_ways(fill_valid_upd[s], pipe_f2_set);
    end
    pipe_f2_plru_next = plru_q[pipe_f2_set];
    if (plru_upd_q.valid && plru_upd_q.set == pipe_f2_set) pipe_f2_plru_next = plru_upd_q.bits;
  end

  // The scrub check reads the valid bits of its set in F2 with the fills of
  // this cycle, and takes out in F3 what the registered updates clear then.
  // This keeps the 128-set mux and the F3 decisions off the path into the
  // clear.
  logic [CACHE_WAYS-1:0] scrub_f2_valid_next;
  logic [CACHE_WAYS-1:0] scrub_f3_valid_q;

  always_comb begin
    scrub_f2_valid_next = valid_read[scrub_f2_set];
    for (int unsigned s = 0; s < FILL_SLOTS; s++) begin
      scrub_f2_valid_next |= upd_ways(fill_valid_upd[s], scrub_f2_set);
    end
    if (ctrl_icache_clear_i || clear_reads_q) scrub_f2_valid_next = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) scrub_f3_valid_q <= '0;
    else scrub_f3_valid_q <= scrub_f2_valid_next;
  end

  always_comb begin
    scrub_f3_valid = scrub_f3_valid_q & ~upd_ways(valid_upd_copy_q, scrub_f3_set);
    scrub_f3_valid &= ~upd_ways(scrub_upd_copy_q, scrub_f3_set);
  end

  // ==========================================================================
  // Next-line probe
  // ==========================================================================

  // No next line is prefetched until a fill of this pair has ended with
  // every beat OKAY, so a pair that starts into an error storm adds no
  // prefetches to the burst of fills after a reset.
  logic probe_start;

  assign probe_start = pipe_probe && arb_icache_proven_i;

  always_comb begin
    probe_valid_next = probe_valid_q;
    if (kill) probe_valid_next = 1'b0;
    else if (probe_start) probe_valid_next = 1'b1;
    else if (probe_go) probe_valid_next = 1'b0;
  end

  // One copy selects the F1 address and another the set that the waiting
  // lookup reads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_valid_q    <= 1'b0;
      probe_pick_q     <= 1'b0;
      probe_set_pick_q <= 1'b0;
    end else begin
      probe_valid_q    <= probe_valid_next;
      probe_pick_q     <= probe_valid_next;
      probe_set_pick_q <= probe_valid_next;
    end
  end

  // The line loads in every cycle without a waiting probe. A probe is
  // decided only by a fetch that misses in F3, which squashes every younger
  // fetch, and no fetch enters the pipeline while the probe waits, so the
  // waiting line is never replaced.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) probe_line_q <= '0;
    else if (!probe_valid_q) probe_line_q <= pipe_probe_line;
  end

  // ==========================================================================
  // Fetch pipeline
  // ==========================================================================

  mln_icache_pipe u_pipe (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .kill_i           (kill),
      .device_base_i    (cfg_i.device_base),
      .device_mask_i    (cfg_i.device_mask),
      .f1_op_i          (pipe_f1_op),
      .f1_addr_i        (pipe_f1_addr),
      .f1_idx_i         (pipe_f1_idx),
      .f1_valid_i       (pipe_f1_valid),
      .tag_rdata_i      (tag_rdata),
      .data_rdata_i     (data_rdata),
      .f2_set_o         (pipe_f2_set),
      .f2_fill_ways_i   (pipe_f2_fill_ways),
      .f2_plru_next_i   (pipe_f2_plru_next),
      .f3_set_o         (pipe_f3_set),
      .last_valid_upd_i (valid_upd_copy_q),
      .last_scrub_upd_i (scrub_upd_copy_q),
      .last_plru_upd_i  (plru_upd_q),
      .slot_i           (slot_status),
      .head_refetch_i   (replay_head_entry.refetch),
      .head_hint_valid_i(replay_head_entry.hint_valid),
      .head_hint_way_i  (replay_head_entry.hint_way),
      .deliver_o        (pipe_deliver),
      .deliver_error_o  (pipe_deliver_error),
      .deliver_data_o   (pipe_deliver_data),
      .squash_o         (pipe_squash),
      .wait_o           (pipe_wait),
      .wait_slot_o      (pipe_wait_slot),
      .wait_owner_o     (pipe_wait_owner),
      .mark_o           (pipe_mark),
      .mark_hint_valid_o(pipe_mark_hint_valid),
      .mark_hint_way_o  (pipe_mark_hint_way),
      .alloc_o          (pipe_alloc),
      .token_o          (pipe_token),
      .valid_upd_o      (pipe_valid_upd),
      .plru_upd_o       (pipe_plru_upd),
      .probe_o          (pipe_probe),
      .probe_line_o     (pipe_probe_line),
      .event_o          (pipe_event),
      .f2_lookup_o      (pipe_f2_lookup),
      .f2_fetch_o       (pipe_f2_fetch),
      .f2_match_o       (pipe_f2_match),
      .f2_parity_o      (pipe_f2_parity),
      .f3_lookup_o      (pipe_f3_lookup),
      .f3_fetch_o       (pipe_f3_fetch),
      .f3_idx_o         (pipe_f3_idx),
      .f3_addr_o        (pipe_f3_addr),
      .f3_hit_o         (pipe_f3_hit),
      .f3_code_o        (pipe_f3_code),
      .f3_parity_o      (pipe_f3_parity),
      .f3_valid_o       (pipe_f3_valid),
      .f3_plru_o        (pipe_f3_plru)
  );

  // ==========================================================================
  // Replay queue
  // ==========================================================================

  // Beats of the two fill kinds
  assign beat_fill  = axi_icache_rd_rsp_i.kind < AXI_KIND_W'(FILL_SLOTS);
  assign beat_valid = axi_icache_rd_rsp_i.valid && beat_fill;
  assign beat_slot  = axi_icache_rd_rsp_i.kind[SLOT_W-1:0];
  assign beat_error = axi_icache_rd_rsp_i.resp[1];

  mln_icache_replay u_replay (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (kill),
      .push_i           (fetch_go),
      .push_addr_i      (core_icache_req_i.addr),
      .tail_idx_o       (replay_tail_idx),
      .accept_ok_o      (replay_accept_ok),
      .issue_valid_o    (replay_issue_valid),
      .issue_pick_o     (replay_issue_pick),
      .issue_idx_o      (replay_issue_idx),
      .issue_addr_o     (replay_issue_addr),
      .issue_i          (replay_go),
      .head_idx_o       (replay_head_idx),
      .head_entry_o     (replay_head_entry),
      .deliver_i        (pipe_deliver),
      .squash_i         (pipe_squash),
      .wait_i           (pipe_wait),
      .wait_slot_i      (pipe_wait_slot),
      .wait_owner_i     (pipe_wait_owner),
      .mark_i           (pipe_mark),
      .mark_hint_valid_i(pipe_mark_hint_valid),
      .mark_hint_way_i  (pipe_mark_hint_way),
      .slot_state_i     (slot_state),
      .slot_half_i      (slot_half),
      .slot_beat_count_i(slot_beat_count),
      .beat_valid_i     (beat_valid),
      .beat_slot_i      (beat_slot),
      .beat_error_i     (beat_error),
      .beat_data_i      (axi_icache_rd_rsp_i.data),
      .fwd_valid_o      (fwd_valid),
      .fwd_error_o      (fwd_error),
      .fwd_data_o       (fwd_data),
      .wait_o           (replay_wait),
      .count_o          (replay_count),
      .issued_o         (replay_issued)
  );

  // ==========================================================================
  // Fill slots
  // ==========================================================================

  always_comb begin
    beat       = '0;
    beat.valid = beat_valid;
    beat.error = beat_error;
    beat.data  = axi_icache_rd_rsp_i.data;
  end

  for (genvar s = 0; s < FILL_SLOTS; s++) begin : g_slot
    localparam int unsigned SLOT = s;

    mln_icache_beat_t slot_beat;

    always_comb begin
      slot_beat       = beat;
      slot_beat.valid = beat_valid && (beat_slot == SLOT_W'(SLOT));
    end

    mln_icache_fill #(
        .SLOT(SLOT)
    ) u_fill (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .flush_i      (ctrl_icache_flush_i),
        .clear_i      (ctrl_icache_clear_i),
        .alloc_i      (pipe_alloc),
        .grant_i      (arb_icache_grant_i[s]),
        .beat_i       (slot_beat),
        .write_go_i   (slot_write_go[s]),
        .rd_req_o     (icache_arb_rd_req_o[s]),
        .status_o     (slot_status[s]),
        .row_write_o  (slot_row_write[s]),
        .write_copy_o (slot_write_copy[s]),
        .error_first_o(slot_error_first[s]),
        .busy_o       (slot_busy[s])
    );

    assign slot_state[s]      = slot_status[s].state;
    assign slot_half[s]       = slot_status[s].half;
    assign slot_beat_count[s] = slot_status[s].beat_count;
  end

  assign icache_ctrl_busy_o = |slot_busy;

  // ==========================================================================
  // Scrub check
  // ==========================================================================

  mln_icache_scrub u_scrub (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .go_i           (scrub_go),
      .row_i          (array_row),
      .hold_i         (scrub_hold),
      .tag_rdata_i    (tag_rdata),
      .data_rdata_i   (data_rdata),
      .f2_set_o       (scrub_f2_set),
      .f3_set_o       (scrub_f3_set),
      .f3_line_valid_i(scrub_f3_valid),
      .slot_i         (slot_status),
      .ready_o        (scrub_ready),
      .valid_upd_o    (scrub_valid_upd),
      .event_o        (scrub_event),
      .overflow_o     (scrub_overflow)
  );

  // ==========================================================================
  // Responses, events and tokens
  // ==========================================================================

  // The word loads in every cycle, from F3 while it holds a fetch and from
  // the forwarded beat otherwise, since a fetch is forwarded only while none
  // is in flight. Whether the word is delivered good is registered apart
  // and gates the word at the port, so the SECDED decision drives one flop.
  logic rsp_good_next;
  logic rsp_good_q;

  always_comb begin
    rsp_next      = '0;
    rsp_next.data = pipe_f3_fetch ? pipe_deliver_data : fwd_data;
    rsp_good_next = 1'b0;
    if (pipe_deliver) begin
      rsp_next.valid = 1'b1;
      rsp_next.error = pipe_deliver_error;
      rsp_good_next  = !pipe_deliver_error;
    end else if (fwd_valid) begin
      rsp_next.valid = 1'b1;
      rsp_next.error = fwd_error;
      rsp_good_next  = !fwd_error;
    end
    if (kill) rsp_next.valid = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q      <= '0;
      rsp_good_q <= 1'b0;
    end else begin
      rsp_q      <= rsp_next;
      rsp_good_q <= rsp_good_next;
    end
  end

  always_comb begin
    icache_core_rsp_o      = rsp_q;
    icache_core_rsp_o.data = rsp_q.data & {XLEN{rsp_good_q}};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_event_q <= '0;
      fill_event_q  <= '0;
      scrub_event_q <= '0;
      token_q       <= '0;
    end else begin
      fetch_event_q <= pipe_event;
      scrub_event_q <= scrub_event;
      fill_event_q  <= '0;
      token_q[0]    <= pipe_token;
      token_q[1]    <= 1'b0;
      for (int unsigned s = 0; s < FILL_SLOTS; s++) begin
        if (slot_error_first[s]) begin
          fill_event_q.valid <= 1'b1;
          fill_event_q.kind  <= EVT_FILL_ERROR;
          fill_event_q.way   <= slot_status[s].way;
          fill_event_q.set   <= line_set(slot_status[s].line);
          fill_event_q.addr  <= {slot_status[s].line, {LINE_OFFSET_W{1'b0}}};
          token_q[1]         <= (slot_status[s].cls != RD_CLASS_PREFETCH);
        end
      end
    end
  end

  assign icache_core_ready_o      = fetch_open && !ctrl_icache_block_i;
  assign icache_scrub_ack_o       = scrub_ack;
  assign icache_fcu_fetch_event_o = fetch_event_q;
  assign icache_fcu_fill_event_o  = fill_event_q;
  assign icache_fcu_scrub_event_o = scrub_event_q;
  assign icache_arb_token_take_o  = token_q;

endmodule

// ============================================================================
// mln_tb_l2.sv : AXI4 L2 memory model with protocol checks
// ============================================================================

module mln_tb_l2
  import mln_pkg::*;
  import mln_tb_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  mln_axi_ax_t ar_i,
    output logic        ar_ready_o,
    output mln_axi_r_t  r_o,
    input  logic        r_ready_i,
    input  mln_axi_ax_t aw_i,
    output logic        aw_ready_o,
    input  mln_axi_w_t  w_i,
    output logic        w_ready_o,
    output mln_axi_b_t  b_o,
    input  logic        b_ready_i
);

  localparam int unsigned WRITES_PER_ID = SB_DEPTH;

  typedef struct {
    int unsigned     serial;
    mln_axi_ax_t     ar;
    longint unsigned due;
    int unsigned     beat;
    int              error_beat;
    bit [1:0]        error_resp;
  } read_txn_t;

  typedef struct {
    bit [AXI_ID_W-1:0] id;
    bit [1:0]          resp;
    longint unsigned   due;
  } write_rsp_t;

  // ==========================================================================
  // State
  // ==========================================================================

  mln_tb_rng       rng;
  longint unsigned now;
  int unsigned     edges_out_of_reset;
  int unsigned     serial;

  read_txn_t       reads              [          $];
  mln_axi_ax_t     aw_queue           [          $];
  mln_axi_w_t      w_queue            [          $];
  write_rsp_t      write_rsps         [          $];
  int unsigned     writes_open        [1<<AXI_ID_W];

  int unsigned     r_serial_q;
  mln_axi_r_t      r_q;
  mln_axi_b_t      b_q;
  logic            ar_ready_q;
  logic            ar_hold_q;
  logic            ar_refuse_q;
  logic            ar_offered_q;
  int unsigned     ar_stretch_q;
  logic            aw_ready_q;
  logic            w_ready_q;

  // Previous cycle, for the stability checks
  mln_axi_ax_t     ar_held;
  mln_axi_ax_t     aw_held;
  mln_axi_w_t      w_held;

  // A refused first cycle needs the offer itself, so ready depends on ARVALID
  assign ar_ready_o = ar_ready_q && !ar_hold_q && ar_stretch_q == 0 &&
                      !(ar_refuse_q && ar_i.valid === 1'b1 && !ar_offered_q);
  assign aw_ready_o = aw_ready_q;
  assign w_ready_o  = w_ready_q;
  assign r_o        = r_q;
  assign b_o        = b_q;

  initial begin
    r_q          = '0;
    b_q          = '0;
    ar_ready_q   = 1'b0;
    ar_hold_q    = 1'b0;
    ar_refuse_q  = 1'b0;
    ar_offered_q = 1'b0;
    ar_stretch_q = 0;
    aw_ready_q   = 1'b0;
    w_ready_q    = 1'b0;
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic bit [ADDR_W-1:0] beat_addr(mln_axi_ax_t ax, int unsigned beat);
    int unsigned              bytes;
    int unsigned              span;
    bit          [ADDR_W-1:0] start;
    bit          [ADDR_W-1:0] base;
    bytes = 1 << ax.size;
    start = ax.addr & ~(ADDR_W'(bytes) - 1);
    if (ax.burst == AXI_BURST_WRAP) begin
      span = bytes * (32'(ax.len) + 1);
      base = ax.addr & ~(ADDR_W'(span) - 1);
      return base + ((ax.addr - base + ADDR_W'(bytes * beat)) % ADDR_W'(span));
    end
    return start + bytes * beat;
  endfunction

  function automatic bit rule_hits(mln_tb_error_rule_t rule, mln_axi_ax_t ax);
    return ((ax.id ^ rule.id) & rule.id_mask) == '0 && ((ax.addr ^ rule.addr) & rule.addr_mask) == '0;
  endfunction

  function automatic void check_address(string channel, mln_axi_ax_t ax);
    int unsigned bytes;
    bytes = 1 << ax.size;
    if (ax.size > 3'd4) fail($sformatf("L2: %s size %0d wider than the bus", channel, ax.size));
    if (ax.burst == AXI_BURST_WRAP) begin
      if (!(ax.len inside {8'd1, 8'd3, 8'd7, 8'd15}))
        fail($sformatf("L2: %s WRAP with len %0d", channel, ax.len));
      if (ax.addr % ADDR_W'(bytes) != 0)
        fail($sformatf("L2: %s WRAP address %h not aligned", channel, ax.addr));
    end else if (ax.burst == AXI_BURST_INCR) begin
      if (32'(ax.addr[11:0]) + bytes * (32'(ax.len) + 1) > 32'h1000) begin
        fail($sformatf("L2: %s INCR burst at %h crosses 4 KiB", channel, ax.addr));
      end
    end else begin
      fail($sformatf("L2: %s burst type %0d is not used by the master", channel, ax.burst));
    end
  endfunction

  function automatic void reset_state();
    reads.delete();
    aw_queue.delete();
    w_queue.delete();
    write_rsps.delete();
    for (int id = 0; id < (1 << AXI_ID_W); id++) writes_open[id] = 0;
    ar_held = '0;
    aw_held = '0;
    w_held  = '0;
  endfunction

  // ==========================================================================
  // Address channels
  // ==========================================================================

  function automatic void take_ar();
    read_txn_t txn;
    if (ar_i.id[1:0] == 2'd3) fail($sformatf("L2: read with unused kind, ID %h", ar_i.id));
    foreach (reads[i]) begin
      if (reads[i].ar.id == ar_i.id)
        fail($sformatf("L2: second read outstanding on ID %h", ar_i.id));
    end
    check_address("AR", ar_i);
    txn            = '{default: '0};
    txn.serial     = serial++;
    txn.ar         = ar_i;
    txn.due        = now + 64'(l2_read_latency);
    if (l2_read_extra_max != 0) txn.due += 64'(rng.below(l2_read_extra_max + 1));
    txn.error_beat = -1;
    foreach (l2_read_errors[i]) begin
      if (rule_hits(l2_read_errors[i], ar_i) && l2_read_errors[i].beat <= ar_i.len) begin
        txn.error_beat = l2_read_errors[i].beat;
        txn.error_resp = l2_read_errors[i].resp;
        if (l2_read_errors[i].count == 1) l2_read_errors.delete(i);
        else if (l2_read_errors[i].count > 1) l2_read_errors[i].count--;
        break;
      end
    end
    if (txn.error_beat < 0 && rng.chance(l2_read_error_pct)) begin
      txn.error_beat = rng.below(32'(ar_i.len) + 1);
      txn.error_resp = rng.chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
    end
    reads.push_back(txn);
    l2_read_log.push_back('{cycle: now, ar: ar_i});
  endfunction

  function automatic void take_aw();
    if (aw_i.id[1:0] != 2'(WR_KIND_STORE))
      fail($sformatf("L2: write with unused kind, ID %h", aw_i.id));
    if (writes_open[aw_i.id] >= WRITES_PER_ID) begin
      fail($sformatf("L2: more than %0d writes outstanding on ID %h", WRITES_PER_ID, aw_i.id));
    end
    check_address("AW", aw_i);
    writes_open[aw_i.id]++;
    aw_queue.push_back(aw_i);
  endfunction

  // A write completes once its address and every data beat have arrived
  function automatic void complete_writes();
    while (aw_queue.size() > 0 && w_queue.size() > aw_queue[0].len) begin
      mln_axi_ax_t   aw;
      mln_tb_write_t logged;
      write_rsp_t    rsp;
      aw = aw_queue.pop_front();
      for (int unsigned beat = 0; beat <= aw.len; beat++) begin
        mln_axi_w_t              w;
        bit         [ADDR_W-1:0] addr;
        bit         [      15:0] lanes;
        w     = w_queue.pop_front();
        addr  = beat_addr(aw, beat);
        lanes = strobe_of(addr, 1 << aw.size);
        if (w.last !== (beat == 32'(aw.len))) begin
          fail($sformatf(
               "L2: WLAST %b on beat %0d of a %0d-beat write to %h",
               w.last,
               beat,
               aw.len + 1,
               aw.addr
               ));
        end
        if ((w.strb & ~lanes) != '0) begin
          fail($sformatf("L2: WSTRB %h outside the lanes of a write to %h", w.strb, addr));
        end
        memory.write128(addr, w.data, w.strb);
        if (beat == 0) begin
          logged.cycle = now;
          logged.aw    = aw;
          logged.data  = w.data;
          logged.strb  = w.strb;
        end
      end
      l2_write_log.push_back(logged);
      rsp.id   = aw.id;
      rsp.resp = AXI_RESP_OKAY;
      rsp.due  = now + 64'(rng.range(1, l2_b_delay_max));
      foreach (l2_write_errors[i]) begin
        if (rule_hits(l2_write_errors[i], aw)) begin
          rsp.resp = l2_write_errors[i].resp;
          if (l2_write_errors[i].count == 1) l2_write_errors.delete(i);
          else if (l2_write_errors[i].count > 1) l2_write_errors[i].count--;
          break;
        end
      end
      if (rsp.resp == AXI_RESP_OKAY && rng.chance(l2_write_error_pct)) rsp.resp = AXI_RESP_SLVERR;
      write_rsps.push_back(rsp);
    end
  endfunction

  // ==========================================================================
  // Response channels
  // ==========================================================================

  // Oldest transaction of each ID that is due, one picked at random
  function automatic mln_axi_r_t next_beat();
    int unsigned candidates[          $];
    bit          seen      [1<<AXI_ID_W];
    mln_axi_r_t  beat;
    beat = '0;
    foreach (reads[i]) begin
      if (!seen[reads[i].ar.id]) begin
        seen[reads[i].ar.id] = 1'b1;
        if (now + 1 >= reads[i].due) candidates.push_back(i);
      end
    end
    if (candidates.size() == 0 || rng.chance(l2_r_gap_pct)) return beat;
    begin
      read_txn_t txn;
      txn        = reads[candidates[rng.below(candidates.size())]];
      r_serial_q = txn.serial;
      beat.valid = 1'b1;
      beat.id    = txn.ar.id;
      beat.data  = memory.read128(beat_addr(txn.ar, txn.beat));
      beat.resp  = (txn.error_beat == int'(txn.beat)) ? txn.error_resp : AXI_RESP_OKAY;
      beat.last  = txn.beat == 32'(txn.ar.len);
    end
    return beat;
  endfunction

  function automatic mln_axi_b_t next_response();
    mln_axi_b_t response;
    bit         seen     [1<<AXI_ID_W];
    int         pick;
    response = '0;
    pick     = -1;
    // A test may hold the responses of a pair up to a chosen cycle
    foreach (write_rsps[i]) begin
      if (!seen[write_rsps[i].id]) begin
        seen[write_rsps[i].id] = 1'b1;
        if (pick < 0 && now + 1 >= write_rsps[i].due &&
            cycle + 1 >= l2_b_hold_until[write_rsps[i].id[AXI_ID_W-1:AXI_KIND_W]]) begin
          pick = i;
        end
      end
    end
    if (pick < 0 || rng.chance(l2_b_gap_pct)) return response;
    response.valid = 1'b1;
    response.id    = write_rsps[pick].id;
    response.resp  = write_rsps[pick].resp;
    return response;
  endfunction

  // ==========================================================================
  // Cycle
  // ==========================================================================

  always @(posedge clk_i or negedge rst_ni) begin
    if (rst_ni !== 1'b1) begin
      if (rng == null) rng = new(l2_seed);
      reset_state();
      edges_out_of_reset = 0;
      r_q          <= '0;
      b_q          <= '0;
      ar_ready_q   <= 1'b0;
      ar_hold_q    <= 1'b0;
      ar_refuse_q  <= 1'b0;
      ar_offered_q <= 1'b0;
      ar_stretch_q <= 0;
      aw_ready_q   <= 1'b0;
      w_ready_q    <= 1'b0;
    end else begin
      mln_axi_r_t r_next;
      mln_axi_b_t b_next;
      now++;
      if (edges_out_of_reset < 1000) edges_out_of_reset++;

      // Ready of the block's response channels, once it is out of reset
      if (edges_out_of_reset >= 3) begin
        if (r_ready_i !== 1'b1) fail("L2: RREADY low outside reset");
        if (b_ready_i !== 1'b1) fail("L2: BREADY low outside reset");
      end

      // Valid and payload held until accepted
      if (ar_held.valid && ar_i !== ar_held) fail("L2: AR changed before ARREADY");
      if (aw_held.valid && aw_i !== aw_held) fail("L2: AW changed before AWREADY");
      if (w_held.valid && w_i !== w_held) fail("L2: W changed before WREADY");
      if ($isunknown({ar_i.valid, aw_i.valid, w_i.valid})) fail("L2: unknown valid on AR, AW or W");
      if (ar_i.valid === 1'b1 && $isunknown(ar_i)) fail($sformatf("L2: unknown AR payload %h", ar_i));

      // Responses taken
      if (r_q.valid && r_ready_i === 1'b1) begin
        foreach (reads[i]) begin
          if (reads[i].serial == r_serial_q) begin
            if (r_q.last) reads.delete(i);
            else reads[i].beat++;
            break;
          end
        end
      end
      if (b_q.valid && b_ready_i === 1'b1) begin
        foreach (write_rsps[i]) begin
          if (write_rsps[i].id == b_q.id) begin
            write_rsps.delete(i);
            break;
          end
        end
        writes_open[b_q.id]--;
      end

      // Requests
      if (ar_i.valid === 1'b1 && ar_ready_o) take_ar();
      if (aw_i.valid === 1'b1 && aw_ready_q) take_aw();
      if (w_i.valid === 1'b1 && w_ready_q) w_queue.push_back(w_i);
      complete_writes();

      ar_held = (ar_i.valid === 1'b1 && !ar_ready_o) ? ar_i : '0;
      aw_held = (aw_i.valid === 1'b1 && !aw_ready_q) ? aw_i : '0;
      w_held  = (w_i.valid === 1'b1 && !w_ready_q) ? w_i : '0;

      // Next beat and response; a presented one stays until taken
      r_next  = (r_q.valid && r_ready_i !== 1'b1) ? r_q : next_beat();
      b_next  = (b_q.valid && b_ready_i !== 1'b1) ? b_q : next_response();

      r_q        <= r_next;
      b_q        <= b_next;
      ar_ready_q <= rng.chance(l2_ar_ready_pct);

      // Test holds on ARREADY, drawn only when asked for
      ar_hold_q    <= l2_ar_hold;
      ar_offered_q <= ar_i.valid === 1'b1 && !ar_ready_o;
      if (ar_refuse_q && ar_i.valid === 1'b1 && !ar_offered_q) begin
        ar_stretch_q <= rng.below(l2_ar_stretch_max + 1);
      end else if (ar_stretch_q != 0) begin
        ar_stretch_q <= ar_stretch_q - 1;
      end
      if (l2_ar_refuse_pct != 0) ar_refuse_q <= rng.chance(l2_ar_refuse_pct);
      else ar_refuse_q <= 1'b0;
      aw_ready_q <= rng.chance(l2_aw_ready_pct);
      w_ready_q  <= rng.chance(l2_w_ready_pct);
    end
  end

endmodule

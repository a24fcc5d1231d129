// ============================================================================
// mln_axi_master_checker.sv : AXI channel and routing rules
// ============================================================================

// The checker reads only the fields that each rule needs, and samples the
// reset synchronously to check the outputs while it is asserted.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module mln_axi_master_checker
  import mln_pkg::*;
(
  input logic                          clk_i,
  input logic                          rst_ni,
  input mln_rd_issue_t                 arb_axi_rd_i,
  input logic                          axi_arb_ar_free_o,
  input logic          [NUM_PAIRS-1:0] axi_arb_rd_done_o,
  input mln_rd_rsp_t   [NUM_PAIRS-1:0] axi_pair_rd_rsp_o,
  input mln_wr_req_t   [NUM_PAIRS-1:0] pair_axi_wr_req_i,
  input logic          [NUM_PAIRS-1:0] axi_pair_wr_ready_o,
  input mln_wr_rsp_t   [NUM_PAIRS-1:0] axi_pair_wr_rsp_o,
  input mln_axi_ax_t                   axi_aw_o,
  input logic                          axi_aw_ready_i,
  input mln_axi_w_t                    axi_w_o,
  input logic                          axi_w_ready_i,
  input mln_axi_b_t                    axi_b_i,
  input logic                          axi_b_ready_o,
  input mln_axi_ax_t                   axi_ar_o,
  input logic                          axi_ar_ready_i,
  input mln_axi_r_t                    axi_r_i,
  input logic                          axi_r_ready_o
);

  // ==========================================================================
  // Expected write beat of a store
  // ==========================================================================

  function automatic logic [AXI_STRB_W-1:0] expected_strb(input mln_wr_req_t store);
    expected_strb = '0;
    for (int unsigned index = 0; index < (1 << store.size); index++) begin
      expected_strb[32'(store.addr[3:0])+index] = 1'b1;
    end
  endfunction

  // The store data already sits in the lanes of addr[2:0]; every strobed
  // lane of the beat carries the same byte of it
  function automatic logic strobed_data_match(input mln_axi_w_t beat, input mln_wr_req_t store);
    strobed_data_match = 1'b1;
    for (int unsigned lane = 0; lane < AXI_STRB_W; lane++) begin
      if (beat.strb[lane] && (beat.data[8*lane+:8] != store.data[8*(lane%8)+:8])) begin
        strobed_data_match = 1'b0;
      end
    end
  endfunction

  // ==========================================================================
  // Read chosen by the arbiter
  // ==========================================================================

  logic          [AXI_ID_W-1:0] issue_id;
  mln_rd_offer_t                issue_read;
  logic                         issue_taken;

  always_comb begin
    issue_id   = '0;
    issue_read = '0;
    for (int unsigned pair = 0; pair < NUM_PAIRS; pair++) begin
      if (arb_axi_rd_i.pair[pair]) begin
        issue_id   = {PAIR_W'(pair), arb_axi_rd_i.offer[pair].kind};
        issue_read = arb_axi_rd_i.offer[pair];
      end
    end
  end

  assign issue_taken = axi_arb_ar_free_o && arb_axi_rd_i.valid;

  // ==========================================================================
  // Stores accepted and not yet on AW or W
  // ==========================================================================

  logic                     store_accept;
  logic        [PAIR_W-1:0] store_pair;
  logic                     aw_pending_q;
  logic                     w_pending_q;
  mln_wr_req_t              store_q;
  logic        [PAIR_W-1:0] store_pair_q;
  logic                     aw_fire;
  logic                     w_fire;

  always_comb begin
    store_accept = 1'b0;
    store_pair   = '0;
    for (int unsigned pair = 0; pair < NUM_PAIRS; pair++) begin
      if (pair_axi_wr_req_i[pair].valid && axi_pair_wr_ready_o[pair]) begin
        store_accept = 1'b1;
        store_pair   = PAIR_W'(pair);
      end
    end
  end

  assign aw_fire = axi_aw_o.valid && axi_aw_ready_i;
  assign w_fire  = axi_w_o.valid && axi_w_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_pending_q <= 1'b0;
      w_pending_q  <= 1'b0;
      store_q      <= '0;
      store_pair_q <= '0;
    end else begin
      if (store_accept) begin
        store_q      <= pair_axi_wr_req_i[store_pair];
        store_pair_q <= store_pair;
      end
      if (store_accept || aw_fire) begin
        aw_pending_q <= store_accept;
      end
      if (store_accept || w_fire) begin
        w_pending_q <= store_accept;
      end
    end
  end

  // ==========================================================================
  // Reset
  // ==========================================================================

  // Skip the first edge of the run and the first edge in each reset. Flops
  // behind an asynchronous reset that saw no falling edge, as when the
  // synchronizer starts low, keep their random start values until that edge.
  logic clock_seen_q = 1'b0;

  always_ff @(posedge clk_i) begin
    clock_seen_q <= 1'b1;
  end

  a_quiet_in_reset :
  assert property (@(posedge clk_i)
    clock_seen_q && !rst_ni && $past(!rst_ni) |->
                !axi_ar_o.valid && !axi_aw_o.valid && !axi_w_o.valid &&
                !axi_r_ready_o && !axi_b_ready_o && !axi_arb_ar_free_o &&
                (axi_pair_wr_ready_o == '0))
  else $error("AXI master active in reset");

  // Sampled without disable iff, so the first cycle after reset is checked
  // too: the ready flop and the synchronized reset must rise on one edge
  a_ready_after_reset :
  assert property (@(posedge clk_i) rst_ni |-> axi_r_ready_o && axi_b_ready_o)
  else $error("RREADY or BREADY low outside reset");

  // ==========================================================================
  // Channel stability
  // ==========================================================================

  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_ar_o.valid && !axi_ar_ready_i |=> axi_ar_o.valid && $stable(
      axi_ar_o
  ))
  else $error("AR changed while waiting for ARREADY");

  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_aw_o.valid && !axi_aw_ready_i |=> axi_aw_o.valid && $stable(
      axi_aw_o
  ))
  else $error("AW changed while waiting for AWREADY");

  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_w_o.valid && !axi_w_ready_i |=> axi_w_o.valid && $stable(
      axi_w_o
  ))
  else $error("W changed while waiting for WREADY");

  // ==========================================================================
  // Reads
  // ==========================================================================

  a_issue_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    arb_axi_rd_i.valid |-> $onehot(arb_axi_rd_i.pair))
  else $error("read issued to pairs %b", arb_axi_rd_i.pair);

  a_ar_from_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_taken |=>
      axi_ar_o.valid && (axi_ar_o.id == $past(
      issue_id
  )) && (axi_ar_o.addr == $past(
      issue_read.addr
  )))
  else $error("AR differs from the read issued");

  a_ar_load_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_taken && (issue_read.kind == AXI_KIND_W'(RD_KIND_DEV)) |=>
      (axi_ar_o.size == {1'b0, $past(
      issue_read.size
  )}))
  else $error("AR size differs from the device load issued");

  a_ar_only_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !issue_taken |=> !$rose(
      axi_ar_o.valid
  ))
  else $error("AR without an issued read");

  a_ar_attributes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_ar_o.valid |->
      ((axi_ar_o.id[AXI_KIND_W-1:0] == AXI_KIND_W'(RD_KIND_DEV)) ?
        ((axi_ar_o.len == '0) && (axi_ar_o.burst == AXI_BURST_INCR) &&
         (axi_ar_o.cache == AXI_CACHE_DEVICE) && (axi_ar_o.prot == 3'b000) &&
         (axi_ar_o.size <= 3'd3)) :
        ((axi_ar_o.len == AXI_LEN_W'(FILL_BEATS - 1)) && (axi_ar_o.burst == AXI_BURST_WRAP) &&
         (axi_ar_o.cache == AXI_CACHE_NORMAL) && (axi_ar_o.prot == 3'b100) &&
         (axi_ar_o.size == 3'd4) && (axi_ar_o.addr[4:0] == '0))))
  else $error("AR attributes do not fit the read kind");

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_route
    localparam logic [PAIR_W-1:0] PAIR_INDEX = PAIR_W'(p);

    a_r_route :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (axi_pair_rd_rsp_o[p].valid ==
        (axi_r_i.valid && axi_r_ready_o && (axi_r_i.id[AXI_ID_W-1:AXI_KIND_W] == PAIR_INDEX))) &&
      (!axi_pair_rd_rsp_o[p].valid ||
        ((axi_pair_rd_rsp_o[p].kind == axi_r_i.id[AXI_KIND_W-1:0]) &&
         (axi_pair_rd_rsp_o[p].data == axi_r_i.data) &&
         (axi_pair_rd_rsp_o[p].resp == axi_r_i.resp) &&
         (axi_pair_rd_rsp_o[p].last == axi_r_i.last))))
    else $error("R beat misrouted for pair %0d", p);

    a_rd_done :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_arb_rd_done_o[p] == (axi_pair_rd_rsp_o[p].valid && axi_pair_rd_rsp_o[p].last))
    else $error("read done of pair %0d differs from its last beat", p);

    a_b_route :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (axi_pair_wr_rsp_o[p].valid ==
        (axi_b_i.valid && axi_b_ready_o && (axi_b_i.id[AXI_ID_W-1:AXI_KIND_W] == PAIR_INDEX))) &&
      (!axi_pair_wr_rsp_o[p].valid || (axi_pair_wr_rsp_o[p].resp == axi_b_i.resp)))
    else $error("B response misrouted for pair %0d", p);
  end

  // ==========================================================================
  // Writes
  // ==========================================================================

  a_wr_ready_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(axi_pair_wr_ready_o))
  else $error("write ready to more than one pair");

  a_store_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    store_accept |-> (!aw_pending_q || aw_fire) && (!w_pending_q || w_fire))
  else $error("store accepted while the previous one is still held");

  a_aw_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_aw_o.valid |->
      aw_pending_q &&
      (axi_aw_o.id == {store_pair_q, AXI_KIND_W'(WR_KIND_STORE)}) &&
      (axi_aw_o.addr == store_q.addr) && (axi_aw_o.len == '0) &&
      (axi_aw_o.size == {1'b0, store_q.size}) && (axi_aw_o.burst == AXI_BURST_INCR) &&
      (axi_aw_o.cache == (store_q.device ? AXI_CACHE_DEVICE : AXI_CACHE_NORMAL)) &&
      (axi_aw_o.prot == 3'b000))
  else $error("AW does not carry the store that was offered");

  a_w_follows_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_w_o.valid |->
      w_pending_q && axi_w_o.last && (axi_w_o.strb == expected_strb(
      store_q
  )) && strobed_data_match(
      axi_w_o, store_q
  ))
  else $error("W beat does not belong to the store of the last AW");

  a_aw_w_together :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    store_accept |=> axi_aw_o.valid && axi_w_o.valid)
  else $error("AW and W of one store not offered together");

endmodule

bind mln_axi_master mln_axi_master_checker u_axi_master_checker (
  .clk_i              (clk_i),
  .rst_ni             (rst_ni),
  .arb_axi_rd_i       (arb_axi_rd_i),
  .axi_arb_ar_free_o  (axi_arb_ar_free_o),
  .axi_arb_rd_done_o  (axi_arb_rd_done_o),
  .axi_pair_rd_rsp_o  (axi_pair_rd_rsp_o),
  .pair_axi_wr_req_i  (pair_axi_wr_req_i),
  .axi_pair_wr_ready_o(axi_pair_wr_ready_o),
  .axi_pair_wr_rsp_o  (axi_pair_wr_rsp_o),
  .axi_aw_o           (axi_aw_o),
  .axi_aw_ready_i     (axi_aw_ready_i),
  .axi_w_o            (axi_w_o),
  .axi_w_ready_i      (axi_w_ready_i),
  .axi_b_i            (axi_b_i),
  .axi_b_ready_o      (axi_b_ready_o),
  .axi_ar_o           (axi_ar_o),
  .axi_ar_ready_i     (axi_ar_ready_i),
  .axi_r_i            (axi_r_i),
  .axi_r_ready_o      (axi_r_ready_o)
);

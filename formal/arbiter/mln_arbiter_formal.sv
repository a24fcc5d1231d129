// ============================================================================
// mln_arbiter_formal.sv : proof harness for the arbiter and master
// ============================================================================

module mln_arbiter_formal
  import mln_pkg::*;
(
  input logic                                      clk_i,
  input logic                                      rst_ni,
  input mln_cfg_t                                  cfg_i,
  input logic        [NUM_PAIRS-1:0]               pair_arb_run_i,
  input logic        [NUM_PAIRS-1:0]               pair_arb_clear_i,
  input mln_rd_req_t [NUM_PAIRS-1:0][RD_SRC_N-1:0] pair_arb_rd_req_i,
  input logic        [NUM_PAIRS-1:0][         1:0] pair_arb_token_take_i,
  input mln_wr_req_t [NUM_PAIRS-1:0]               pair_axi_wr_req_i,
  input logic                                      axi_aw_ready_i,
  input logic                                      axi_w_ready_i,
  input mln_axi_b_t                                axi_b_i,
  input logic                                      axi_ar_ready_i,
  input mln_axi_r_t                                axi_r_i
);

  localparam int unsigned READ_IDS = NUM_PAIRS * (1 << AXI_KIND_W);

  // ==========================================================================
  // Design
  // ==========================================================================

  logic          [NUM_PAIRS-1:0][RD_SRC_N-1:0] arb_pair_grant;
  logic          [NUM_PAIRS-1:0]               arb_pair_proven;
  mln_rd_issue_t                               arb_axi_rd;
  logic                                        axi_arb_ar_free;
  logic          [NUM_PAIRS-1:0]               axi_arb_rd_done;
  logic          [NUM_PAIRS-1:0]               axi_arb_fill_clean;
  logic          [NUM_PAIRS-1:0]               axi_arb_fill_error;
  logic          [NUM_PAIRS-1:0]               arb_pair_overdraw;
  logic          [NUM_PAIRS-1:0]               arb_regs_demoted;
  logic          [NUM_PAIRS-1:0][         3:0] arb_regs_tokens;
  mln_rd_rsp_t   [NUM_PAIRS-1:0]               axi_pair_rd_rsp;
  logic          [NUM_PAIRS-1:0]               axi_pair_wr_ready;
  mln_wr_rsp_t   [NUM_PAIRS-1:0]               axi_pair_wr_rsp;
  mln_axi_ax_t                                 axi_aw;
  mln_axi_w_t                                  axi_w;
  logic                                        axi_b_ready;
  mln_axi_ax_t                                 axi_ar;
  logic                                        axi_r_ready;

  mln_fill_arbiter u_fill_arbiter (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .cfg_i                (cfg_i),
    .pair_arb_run_i       (pair_arb_run_i),
    .pair_arb_clear_i     (pair_arb_clear_i),
    .pair_arb_rd_req_i    (pair_arb_rd_req_i),
    .arb_pair_grant_o     (arb_pair_grant),
    .arb_pair_proven_o    (arb_pair_proven),
    .arb_axi_rd_o         (arb_axi_rd),
    .axi_arb_ar_free_i    (axi_arb_ar_free),
    .axi_arb_rd_done_i    (axi_arb_rd_done),
    .axi_arb_fill_clean_i (axi_arb_fill_clean),
    .axi_arb_fill_error_i (axi_arb_fill_error),
    .pair_arb_token_take_i(pair_arb_token_take_i),
    .arb_pair_overdraw_o  (arb_pair_overdraw),
    .arb_regs_demoted_o   (arb_regs_demoted),
    .arb_regs_tokens_o    (arb_regs_tokens)
  );

  mln_axi_master u_axi_master (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .reset_axi_ready_i  (rst_ni),
    .arb_axi_rd_i       (arb_axi_rd),
    .axi_arb_ar_free_o  (axi_arb_ar_free),
    .axi_arb_rd_done_o  (axi_arb_rd_done),
    .axi_arb_fill_clean_o(axi_arb_fill_clean),
    .axi_arb_fill_error_o(axi_arb_fill_error),
    .axi_pair_rd_rsp_o  (axi_pair_rd_rsp),
    .pair_axi_wr_req_i  (pair_axi_wr_req_i),
    .axi_pair_wr_ready_o(axi_pair_wr_ready),
    .axi_pair_wr_rsp_o  (axi_pair_wr_rsp),
    .axi_aw_o           (axi_aw),
    .axi_aw_ready_i     (axi_aw_ready_i),
    .axi_w_o            (axi_w),
    .axi_w_ready_i      (axi_w_ready_i),
    .axi_b_i            (axi_b_i),
    .axi_b_ready_o      (axi_b_ready),
    .axi_ar_o           (axi_ar),
    .axi_ar_ready_i     (axi_ar_ready_i),
    .axi_r_i            (axi_r_i),
    .axi_r_ready_o      (axi_r_ready)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================

  // Reads granted and not yet completed, by ID
  logic [READ_IDS-1:0] outstanding_q;
  logic [AXI_ID_W-1:0] issue_id;
  logic                started_q = 1'b0;

  always_comb begin
    issue_id = '0;
    for (int unsigned pair = 0; pair < NUM_PAIRS; pair++) begin
      if (arb_axi_rd.pair[pair]) begin
        issue_id = {PAIR_W'(pair), arb_axi_rd.offer[pair].kind};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // The arbiter takes the weights one cycle late
  logic [NUM_PAIRS-1:0][2:0] weight_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      weight_prev_q <= '0;
    end else begin
      weight_prev_q <= cfg_i.weight;
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end

    // Legal register values
    for (int unsigned pair = 0; pair < NUM_PAIRS; pair++) begin
      assume ((cfg_i.weight[pair] >= 3'd1) && (cfg_i.weight[pair] <= 3'd4));
    end
    assume (cfg_i.bucket_depth != '0);
    assume (cfg_i.refill_period != '0);

    // A source does not request while its own read is outstanding, and the
    // L2 answers only reads that were issued
    for (int unsigned pair = 0; pair < NUM_PAIRS; pair++) begin
      for (int unsigned source = 0; source < RD_SRC_N; source++) begin
        if (outstanding_q[pair*4+source]) begin
          assume (!pair_arb_rd_req_i[pair][source].valid);
        end
      end
    end
    if (axi_r_i.valid) begin
      assume (outstanding_q[axi_r_i.id]);
    end

    // Stores are naturally aligned
    for (int unsigned pair = 0; pair < NUM_PAIRS; pair++) begin
      assume ((pair_axi_wr_req_i[pair].addr[2:0] & ((3'd1 << pair_axi_wr_req_i[pair].size) - 3'd1)) == '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      for (int unsigned id = 0; id < READ_IDS; id++) begin
        if (arb_axi_rd.valid && (issue_id == AXI_ID_W'(id))) begin
          outstanding_q[id] <= 1'b1;
        end else if (axi_r_i.valid && axi_r_ready && axi_r_i.last && (axi_r_i.id == AXI_ID_W'(id))) begin
          outstanding_q[id] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Monitors
  // ==========================================================================

  // Error beat seen on each read ID, pairs with a fill ended without one,
  // and pairs with an error beat on a fill. EXOKAY is no error.
  logic [READ_IDS-1:0]  error_seen_q;
  logic [NUM_PAIRS-1:0] proven_q;
  logic [NUM_PAIRS-1:0] failed_q;
  logic                 beat;
  logic                 fill_beat;
  logic                 beat_error;
  logic [PAIR_W-1:0]    beat_pair;

  assign beat       = axi_r_i.valid && axi_r_ready;
  assign fill_beat  = beat && (axi_r_i.id[AXI_KIND_W-1:0] != AXI_KIND_W'(RD_KIND_DEV));
  assign beat_error = (axi_r_i.resp == AXI_RESP_SLVERR) || (axi_r_i.resp == AXI_RESP_DECERR);
  assign beat_pair  = axi_r_i.id[AXI_ID_W-1:AXI_KIND_W];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_seen_q <= '0;
      proven_q     <= '0;
      failed_q     <= '0;
    end else begin
      if (beat) begin
        error_seen_q[axi_r_i.id] <= !axi_r_i.last && (error_seen_q[axi_r_i.id] || beat_error);
      end
      for (int unsigned pair = 0; pair < NUM_PAIRS; pair++) begin
        if (pair_arb_clear_i[pair]) begin
          proven_q[pair] <= 1'b0;
          failed_q[pair] <= 1'b0;
        end else if (fill_beat && (beat_pair == PAIR_W'(pair))) begin
          if (axi_r_i.last && !beat_error && !error_seen_q[axi_r_i.id]) begin
            proven_q[pair] <= 1'b1;
          end
          if (beat_error) begin
            failed_q[pair] <= 1'b1;
          end
        end
      end
    end
  end

  logic [NUM_PAIRS-1:0]      requesting;
  logic [NUM_PAIRS-1:0]      waiting;
  logic [NUM_PAIRS-1:0]      granted;
  logic                      grant_any;
  logic [NUM_PAIRS-1:0][2:0] others_granted_q;
  logic [NUM_PAIRS-1:0][1:0] flight;
  logic [NUM_PAIRS-1:0]      held;
  logic [NUM_PAIRS-1:0]      grantable;

  always_comb begin
    for (int unsigned pair = 0; pair < NUM_PAIRS; pair++) begin
      requesting[pair] = pair_arb_run_i[pair] && (pair_arb_rd_req_i[pair][0].valid ||
                                                  pair_arb_rd_req_i[pair][1].valid ||
                                                  pair_arb_rd_req_i[pair][2].valid);
      flight[pair]  = 2'(outstanding_q[pair*4]) + 2'(outstanding_q[pair*4+1]) +
                      2'(outstanding_q[pair*4+2]);
      held[pair]      = (proven_q != '0) && !proven_q[pair] && failed_q[pair] &&
                        (flight[pair] != '0);
      waiting[pair]   = requesting[pair] && !u_fill_arbiter.demoted[pair] && !held[pair];
      grantable[pair] = waiting[pair] ||
                        (requesting[pair] && u_fill_arbiter.demoted[pair] && (flight[pair] == '0));
      granted[pair]   = arb_pair_grant[pair] != '0;
    end
    grant_any = granted != '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      others_granted_q <= '0;
    end else begin
      for (int unsigned pair = 0; pair < NUM_PAIRS; pair++) begin
        if (!waiting[pair] || granted[pair]) begin
          others_granted_q[pair] <= '0;
        end else if (grant_any && (others_granted_q[pair] != 3'd7)) begin
          others_granted_q[pair] <= others_granted_q[pair] + 3'd1;
        end
      end
    end
  end

  // Store accepted and still owed on AW or W
  logic                     store_accept;
  logic        [PAIR_W-1:0] store_pair;
  logic                     aw_owed_q;
  logic                     w_owed_q;
  mln_wr_req_t              store_q;
  logic        [PAIR_W-1:0] store_pair_q;

  always_comb begin
    store_accept = 1'b0;
    store_pair   = '0;
    for (int unsigned pair = 0; pair < NUM_PAIRS; pair++) begin
      if (pair_axi_wr_req_i[pair].valid && axi_pair_wr_ready[pair]) begin
        store_accept = 1'b1;
        store_pair   = PAIR_W'(pair);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_owed_q    <= 1'b0;
      w_owed_q     <= 1'b0;
      store_q      <= '0;
      store_pair_q <= '0;
    end else begin
      if (store_accept) begin
        store_q      <= pair_axi_wr_req_i[store_pair];
        store_pair_q <= store_pair;
      end
      if (store_accept || (axi_aw.valid && axi_aw_ready_i)) begin
        aw_owed_q <= store_accept;
      end
      if (store_accept || (axi_w.valid && axi_w_ready_i)) begin
        w_owed_q <= store_accept;
      end
    end
  end

  // AR register loads only from a grant; remember the pair state at the grant
  logic                 ar_from_grant_q;
  logic [NUM_PAIRS-1:0] run_at_grant_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_from_grant_q <= 1'b0;
      run_at_grant_q  <= '0;
    end else if (grant_any) begin
      ar_from_grant_q <= 1'b1;
      run_at_grant_q  <= pair_arb_run_i;
    end else if (axi_ar.valid && axi_ar_ready_i) begin
      ar_from_grant_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (rst_ni) begin
      // Grants
      assert ((arb_pair_grant & (arb_pair_grant - 1'b1)) == '0);
      assert (!grant_any || axi_arb_ar_free);
      assert (!(axi_arb_ar_free && (grantable != '0)) || grant_any);
      assert (!arb_axi_rd.valid || (arb_axi_rd.pair == granted));
      for (int unsigned pair = 0; pair < NUM_PAIRS; pair++) begin
        assert (!granted[pair] || pair_arb_run_i[pair]);
        assert (!(grant_any && waiting[pair] && !granted[pair]) || (others_granted_q[pair] < 3'd3));
        assert (!(granted[pair] && u_fill_arbiter.demoted[pair]) || (flight[pair] == '0));
        assert (!(granted[pair] && u_fill_arbiter.demoted[pair]) || (waiting == '0));
        assert (!(granted[pair] && (proven_q != '0) && !proven_q[pair] && failed_q[pair]) ||
                (flight[pair] == '0));
      end

      // AR only for a read granted to a pair in RUN
      if (axi_ar.valid) begin
        assert (ar_from_grant_q);
        assert (run_at_grant_q[axi_ar.id[AXI_ID_W-1:AXI_KIND_W]]);
      end

      // AW and W only for the store that was offered, in the same order
      if (axi_aw.valid) begin
        assert (aw_owed_q);
        assert (axi_aw.id == {store_pair_q, AXI_KIND_W'(WR_KIND_STORE)});
        assert (axi_aw.addr == store_q.addr);
        assert (axi_aw.size == {1'b0, store_q.size});
        assert (axi_aw.len == '0);
      end
      if (axi_w.valid) begin
        assert (w_owed_q);
        assert (axi_w.last);
        for (int unsigned lane = 0; lane < AXI_STRB_W; lane++) begin
          if (axi_w.strb[lane]) begin
            assert (lane >= 32'(store_q.addr[3:0]));
            assert (lane < 32'(store_q.addr[3:0]) + (32'd1 << store_q.size));
            assert (axi_w.data[8*lane+:8] == store_q.data[8*(lane%8)+:8]);
          end else begin
            assert (!((lane >= 32'(store_q.addr[3:0])) &&
                      (lane < 32'(store_q.addr[3:0]) + (32'd1 << store_q.size))));
          end
        end
      end
      if (store_accept) begin
        assert (!aw_owed_q || (axi_aw.valid && axi_aw_ready_i));
        assert (!w_owed_q || (axi_w.valid && axi_w_ready_i));
      end

      // Inductive strengthening
      for (int unsigned pair = 0; pair < NUM_PAIRS; pair++) begin
        assert (32'(u_fill_arbiter.wait_q[pair]) == 32'(others_granted_q[pair]));
        assert (u_fill_arbiter.flight_q[pair] == flight[pair]);
        assert (!outstanding_q[pair*4+3]);
        assert (arb_pair_proven[pair] == proven_q[pair]);
        assert (u_fill_arbiter.failed_q[pair] == failed_q[pair]);
        for (int unsigned slot = 0; slot < FILL_SLOTS; slot++) begin
          assert (u_axi_master.fill_error_q[pair][slot] == error_seen_q[pair*4+slot]);
        end
      end
      assert ((u_fill_arbiter.pointer_onehot_q != '0) &&
              ((u_fill_arbiter.pointer_onehot_q & (u_fill_arbiter.pointer_onehot_q - 1'b1)) == '0));
      for (int unsigned level = 0; level < 3; level++) begin
        for (int unsigned pair = 0; pair < NUM_PAIRS; pair++) begin
          assert (u_fill_arbiter.slack_level_q[level][pair]
                  == (u_fill_arbiter.wait_q[pair] >= 2'd3 - 2'(level)));
        end
      end
      for (int unsigned pair = 0; pair < NUM_PAIRS; pair++) begin
        if (u_fill_arbiter.pointer_onehot_q[pair]) begin
          if (u_fill_arbiter.burst_q < weight_prev_q[pair]) begin
            assert (u_fill_arbiter.weighted_order_q
                    == u_fill_arbiter.turn_order(u_fill_arbiter.pair_before(u_fill_arbiter.pointer_onehot_q)));
          end else begin
            assert (u_fill_arbiter.weighted_order_q == u_fill_arbiter.current_turn);
          end
        end
      end
      assert (aw_owed_q == axi_aw.valid);
      assert (w_owed_q == axi_w.valid);
      assert (ar_from_grant_q == axi_ar.valid);
      assert (u_axi_master.ar_free_valid_q == u_axi_master.ar_q.valid);
      assert (!u_axi_master.ar_q.valid ||
              ((u_axi_master.ar_q.pair != '0) &&
               ((u_axi_master.ar_q.pair & (u_axi_master.ar_q.pair - 1'b1)) == '0)));
      assert ((u_fill_arbiter.wait_q[0] == 2'd3) + (u_fill_arbiter.wait_q[1] == 2'd3) +
              (u_fill_arbiter.wait_q[2] == 2'd3) + (u_fill_arbiter.wait_q[3] == 2'd3) <= 1);
      assert ((u_fill_arbiter.wait_q[0] >= 2'd2) + (u_fill_arbiter.wait_q[1] >= 2'd2) +
              (u_fill_arbiter.wait_q[2] >= 2'd2) + (u_fill_arbiter.wait_q[3] >= 2'd2) <= 2);
      assert ((u_fill_arbiter.wait_q[0] >= 2'd1) + (u_fill_arbiter.wait_q[1] >= 2'd1) +
              (u_fill_arbiter.wait_q[2] >= 2'd1) + (u_fill_arbiter.wait_q[3] >= 2'd1) <= 3);
    end
  end

endmodule

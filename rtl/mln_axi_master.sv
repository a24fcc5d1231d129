// ============================================================================
// mln_axi_master.sv : shared AXI4 read and write master
// ============================================================================

module mln_axi_master
  import mln_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic reset_axi_ready_i,

  // Reads from the fill arbiter
  input  mln_rd_issue_t                 arb_axi_rd_i,
  output logic                          axi_arb_ar_free_o,
  output logic          [NUM_PAIRS-1:0] axi_arb_rd_done_o,
  output logic          [NUM_PAIRS-1:0] axi_arb_fill_clean_o,
  output logic          [NUM_PAIRS-1:0] axi_arb_fill_error_o,
  output mln_rd_rsp_t   [NUM_PAIRS-1:0] axi_pair_rd_rsp_o,

  // Stores from the pairs
  input  mln_wr_req_t [NUM_PAIRS-1:0] pair_axi_wr_req_i,
  output logic        [NUM_PAIRS-1:0] axi_pair_wr_ready_o,
  output mln_wr_rsp_t [NUM_PAIRS-1:0] axi_pair_wr_rsp_o,

  // AXI4
  output mln_axi_ax_t axi_aw_o,
  input  logic        axi_aw_ready_i,
  output mln_axi_w_t  axi_w_o,
  input  logic        axi_w_ready_i,
  input  mln_axi_b_t  axi_b_i,
  output logic        axi_b_ready_o,
  output mln_axi_ax_t axi_ar_o,
  input  logic        axi_ar_ready_i,
  input  mln_axi_r_t  axi_r_i,
  output logic        axi_r_ready_o
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  // verilog_format: off
  localparam logic [AXI_LEN_W-1:0]  LEN_FILL   = AXI_LEN_W'(FILL_BEATS - 1);
  localparam logic [AXI_LEN_W-1:0]  LEN_SINGLE = '0;
  localparam logic [2:0]            SIZE_BEAT  = 3'($clog2(AXI_STRB_W));
  localparam logic [2:0]            PROT_INSTR = 3'b100;
  localparam logic [2:0]            PROT_DATA  = 3'b000;
  localparam int unsigned           LANE_W     = $clog2(AXI_STRB_W);

  // Byte strobes of one store before the shift to its address
  localparam logic [AXI_STRB_W-1:0] MASK_1     = AXI_STRB_W'('h01);
  localparam logic [AXI_STRB_W-1:0] MASK_2     = AXI_STRB_W'('h03);
  localparam logic [AXI_STRB_W-1:0] MASK_4     = AXI_STRB_W'('h0F);
  localparam logic [AXI_STRB_W-1:0] MASK_8     = AXI_STRB_W'('hFF);
  // verilog_format: on

  // ==========================================================================
  // Out of reset
  // ==========================================================================

  // RREADY and BREADY come from the copy of the synchronizer's last stage,
  // so they are high in the first cycle after reset. The grant and write
  // paths are gated by a local flop that opens one cycle later, which no
  // pair can see because every pair is still in its own reset then.
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign axi_r_ready_o = reset_axi_ready_i;
  assign axi_b_ready_o = reset_axi_ready_i;

  // ==========================================================================
  // AR register
  // ==========================================================================

  mln_rd_issue_t ar_q;
  mln_rd_issue_t ar_d;
  logic          ar_load;
  logic          ar_en;
  logic          ar_is_fill;

  // The register loads whenever it is free, with or without a read, so the
  // grant reaches only the payload and not the enable. The payload of an
  // empty register is not defined. The enable also opens before the master
  // is active, which keeps it a different gate from the free flag, so AR
  // ready reaches the grant without passing the buffer tree of the enable.
  assign axi_arb_ar_free_o = active_q && (!ar_q.valid || axi_ar_ready_i);
  assign ar_load           = axi_arb_ar_free_o && arb_axi_rd_i.valid;
  assign ar_en             = !active_q || !ar_q.valid || axi_ar_ready_i;

  always_comb begin
    ar_d       = arb_axi_rd_i;
    ar_d.valid = ar_load;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_q <= '0;
    end else if (ar_en) begin
      ar_q <= ar_d;
    end
  end

  // The read issue arrives late in the cycle, so the register holds it as it
  // came and the burst attributes are decoded from the registered kind on
  // the way to the port.
  assign ar_is_fill = ar_q.id[AXI_KIND_W-1:0] != AXI_KIND_W'(RD_KIND_DEV);

  always_comb begin
    axi_ar_o       = '0;
    axi_ar_o.valid = ar_q.valid;
    axi_ar_o.id    = ar_q.id;
    axi_ar_o.addr  = ar_q.addr;
    if (ar_is_fill) begin
      axi_ar_o.len   = LEN_FILL;
      axi_ar_o.size  = SIZE_BEAT;
      axi_ar_o.burst = AXI_BURST_WRAP;
      axi_ar_o.cache = AXI_CACHE_NORMAL;
      axi_ar_o.prot  = PROT_INSTR;
    end else begin
      axi_ar_o.len   = LEN_SINGLE;
      axi_ar_o.size  = {1'b0, ar_q.size};
      axi_ar_o.burst = AXI_BURST_INCR;
      axi_ar_o.cache = AXI_CACHE_DEVICE;
      axi_ar_o.prot  = PROT_DATA;
    end
  end

  // ==========================================================================
  // R routing
  // ==========================================================================

  // Beats go to the pairs unregistered: the fill latency budget counts the
  // line valid in the cycle after its last beat.
  logic              r_accept;
  logic [PAIR_W-1:0] r_pair;

  assign r_accept = axi_r_i.valid && axi_r_ready_o;
  assign r_pair   = axi_r_i.id[AXI_ID_W-1:AXI_KIND_W];

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_rd_rsp
    localparam logic [PAIR_W-1:0] PAIR_INDEX = PAIR_W'(p);

    assign axi_pair_rd_rsp_o[p].valid = r_accept && (r_pair == PAIR_INDEX);
    assign axi_pair_rd_rsp_o[p].kind  = axi_r_i.id[AXI_KIND_W-1:0];
    assign axi_pair_rd_rsp_o[p].data  = axi_r_i.data;
    assign axi_pair_rd_rsp_o[p].resp  = axi_r_i.resp;
    assign axi_pair_rd_rsp_o[p].last  = axi_r_i.last;
    assign axi_arb_rd_done_o[p]       = axi_pair_rd_rsp_o[p].valid && axi_r_i.last;
  end

  // ==========================================================================
  // Clean fills
  // ==========================================================================

  // An error beat is kept per fill ID until the last beat of its burst, so
  // the arbiter hears of a fill that ended without SLVERR or DECERR. EXOKAY
  // counts as OKAY here, as it does for the line itself.
  logic [NUM_PAIRS-1:0][FILL_SLOTS-1:0] fill_error_q;

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_fill_clean
    logic                  fill_beat;
    logic                  beat_error;
    logic [FILL_SLOTS-1:0] slot_beat;
    logic [FILL_SLOTS-1:0] fill_error_d;

    assign fill_beat  = axi_pair_rd_rsp_o[p].valid &&
                        (axi_pair_rd_rsp_o[p].kind != AXI_KIND_W'(RD_KIND_DEV));
    assign beat_error = (axi_r_i.resp == AXI_RESP_SLVERR) || (axi_r_i.resp == AXI_RESP_DECERR);

    for (genvar s = 0; s < FILL_SLOTS; s++) begin : g_slot
      localparam logic [AXI_KIND_W-1:0] SLOT_KIND = AXI_KIND_W'(s);

      assign slot_beat[s]    = fill_beat && (axi_pair_rd_rsp_o[p].kind == SLOT_KIND);
      assign fill_error_d[s] = (fill_error_q[p][s] || beat_error) && !axi_r_i.last;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          fill_error_q[p][s] <= 1'b0;
        end else if (slot_beat[s]) begin
          fill_error_q[p][s] <= fill_error_d[s];
        end
      end
    end

    assign axi_arb_fill_clean_o[p] = fill_beat && axi_r_i.last && !beat_error &&
                                     ((slot_beat & fill_error_q[p]) == '0);
    assign axi_arb_fill_error_o[p] = fill_beat && beat_error;
  end

  // ==========================================================================
  // Write round-robin
  // ==========================================================================

  // The owner is chosen a cycle ahead, so a pair's ready never looks at a
  // request valid of the same cycle.
  logic        [   PAIR_W-1:0] owner_q;
  logic        [   PAIR_W-1:0] owner_d;
  logic                        owner_en;
  logic        [NUM_PAIRS-1:0] wr_pending;
  logic                        wr_can_accept;
  logic                        wr_accept;
  mln_wr_req_t                 wr_store;

  assign wr_can_accept = active_q && (!axi_aw_o.valid || axi_aw_ready_i) &&
                         (!axi_w_o.valid || axi_w_ready_i);

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_wr_ready
    localparam logic [PAIR_W-1:0] PAIR_INDEX = PAIR_W'(p);

    assign axi_pair_wr_ready_o[p] = wr_can_accept && (owner_q == PAIR_INDEX);
    assign wr_pending[p]          = pair_axi_wr_req_i[p].valid;
  end

  assign wr_store  = pair_axi_wr_req_i[owner_q];
  assign wr_accept = wr_can_accept && wr_store.valid;

  // The owner keeps its turn until served; afterwards the next pending pair
  // in round-robin order takes it, the owner itself last.
  always_comb begin
    owner_d = owner_q;
    if (wr_accept || !wr_pending[owner_q]) begin
      for (int unsigned step = NUM_PAIRS; step >= 1; step--) begin
        if (wr_pending[owner_q+PAIR_W'(step)]) begin
          owner_d = owner_q + PAIR_W'(step);
        end
      end
    end
  end

  assign owner_en = owner_d != owner_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q <= '0;
    end else if (owner_en) begin
      owner_q <= owner_d;
    end
  end

  // ==========================================================================
  // AW and W registers
  // ==========================================================================

  mln_axi_ax_t                  aw_q;
  mln_axi_ax_t                  aw_d;
  logic                         aw_en;
  mln_axi_w_t                   w_q;
  mln_axi_w_t                   w_d;
  logic                         w_en;
  logic        [AXI_STRB_W-1:0] store_mask;

  always_comb begin
    case (wr_store.size)
      SIZE_1:  store_mask = MASK_1;
      SIZE_2:  store_mask = MASK_2;
      SIZE_4:  store_mask = MASK_4;
      SIZE_8:  store_mask = MASK_8;
      default: store_mask = MASK_8;
    endcase
  end

  always_comb begin
    aw_d       = '0;
    aw_d.valid = wr_accept;
    aw_d.id    = {owner_q, AXI_KIND_W'(WR_KIND_STORE)};
    aw_d.addr  = wr_store.addr;
    aw_d.len   = LEN_SINGLE;
    aw_d.size  = {1'b0, wr_store.size};
    aw_d.burst = AXI_BURST_INCR;
    aw_d.cache = wr_store.device ? AXI_CACHE_DEVICE : AXI_CACHE_NORMAL;
    aw_d.prot  = PROT_DATA;

    w_d        = '0;
    w_d.valid  = wr_accept;
    w_d.data   = {wr_store.data, wr_store.data};
    w_d.strb   = store_mask << wr_store.addr[LANE_W-1:0];
    w_d.last   = 1'b1;
  end

  // As for AR, both registers load whenever they are free, so the accept
  // drives only their valid bits
  assign aw_en = !aw_q.valid || axi_aw_ready_i;
  assign w_en  = !w_q.valid || axi_w_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_q <= '0;
    end else if (aw_en) begin
      aw_q <= aw_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_q <= '0;
    end else if (w_en) begin
      w_q <= w_d;
    end
  end

  assign axi_aw_o = aw_q;
  assign axi_w_o  = w_q;

  // ==========================================================================
  // B routing
  // ==========================================================================

  logic              b_accept;
  logic [PAIR_W-1:0] b_pair;

  assign b_accept = axi_b_i.valid && axi_b_ready_o;
  assign b_pair   = axi_b_i.id[AXI_ID_W-1:AXI_KIND_W];

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_wr_rsp
    localparam logic [PAIR_W-1:0] PAIR_INDEX = PAIR_W'(p);

    assign axi_pair_wr_rsp_o[p].valid = b_accept && (b_pair == PAIR_INDEX);
    assign axi_pair_wr_rsp_o[p].resp  = axi_b_i.resp;
  end

endmodule

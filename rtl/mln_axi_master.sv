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
  logic          ar_free_valid_q;

  // The register loads whenever it is free, with or without a read, so the
  // grant reaches only the payload and not the enable. The payload of an
  // empty register is not defined. The enable also opens before the master
  // is active.
  //
  // The free flag is taken from a copy of the valid bit. From the valid bit
  // itself, synthesis builds it as the enable ANDed with active, behind the
  // buffer tree of the whole register, and AR ready reaches the grant late.
  assign axi_arb_ar_free_o = active_q && (!ar_free_valid_q || axi_ar_ready_i);
  assign ar_load           = axi_arb_ar_free_o && arb_axi_rd_i.valid;
  assign ar_en             = !active_q || !ar_q.valid || axi_ar_ready_i;

  always_comb begin
    ar_d       = arb_axi_rd_i;
    ar_d.valid = ar_load;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_q            <= '0;
      ar_free_valid_q <= 1'b0;
    end else if (ar_en) begin
      ar_q            <= ar_d;
      ar_free_valid_q <= ar_load;
    end
  end

  // The register holds the offers of all pairs, so the arbiter's choice
  // reaches only its one-hot pair bits. The chosen read is selected by them
  // and its burst attributes are decoded from its kind on the way to the
  // port.
  mln_rd_offer_t     ar_read;
  logic [PAIR_W-1:0] ar_pair;

  always_comb begin
    ar_read = '0;
    ar_pair = '0;
    for (int unsigned pair = 0; pair < NUM_PAIRS; pair++) begin
      if (ar_q.pair[pair]) begin
        ar_read = ar_read | ar_q.offer[pair];
        ar_pair = ar_pair | PAIR_W'(pair);
      end
    end
  end

  assign ar_is_fill = ar_read.kind != AXI_KIND_W'(RD_KIND_DEV);

  always_comb begin
    axi_ar_o       = '0;
    axi_ar_o.valid = ar_q.valid;
    axi_ar_o.id    = {ar_pair, ar_read.kind};
    axi_ar_o.addr  = ar_read.addr;
    if (ar_is_fill) begin
      axi_ar_o.len   = LEN_FILL;
      axi_ar_o.size  = SIZE_BEAT;
      axi_ar_o.burst = AXI_BURST_WRAP;
      axi_ar_o.cache = AXI_CACHE_NORMAL;
      axi_ar_o.prot  = PROT_INSTR;
    end else begin
      axi_ar_o.len   = LEN_SINGLE;
      axi_ar_o.size  = {1'b0, ar_read.size};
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

  // The device flag is taken from every pair for the AW register
  /* verilator lint_off UNUSEDSIGNAL */
  mln_wr_req_t                 wr_store;
  /* verilator lint_on UNUSEDSIGNAL */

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

  // AW and W as each copy below holds them. The device flag, size and low
  // address bits of a store come late from the pairs, so the cache
  // attribute of every pair is kept and selected by the owner after the
  // register, and the strobes are decoded after it. The last bit is set
  // from the first load on and gates the strobes, which are zero before it.
  typedef struct packed {
    logic                 valid;
    logic [AXI_ID_W-1:0]  id;
    logic [ADDR_W-1:0]    addr;
    logic [AXI_LEN_W-1:0] len;
    logic [2:0]           size;
    logic [1:0]           burst;
    logic [NUM_PAIRS-1:0] normal;
    logic [2:0]           prot;
  } mln_aw_copy_t;

  typedef struct packed {
    logic                valid;
    logic [XLEN-1:0]     data;
    mln_size_e           size;
    logic [LANE_W-1:0]   lane;
    logic                last;
  } mln_w_copy_t;

  mln_axi_ax_t                  aw_q;
  mln_aw_copy_t                 aw_d;
  mln_aw_copy_t                 aw_held;
  logic                         aw_en;
  mln_axi_w_t                   w_q;
  mln_w_copy_t                  w_d;
  mln_w_copy_t                  w_held;
  logic                         w_en;
  logic        [AXI_STRB_W-1:0] store_mask;

  always_comb begin
    aw_d        = '0;
    aw_d.valid  = wr_accept;
    aw_d.id     = {owner_q, AXI_KIND_W'(WR_KIND_STORE)};
    aw_d.addr   = wr_store.addr;
    aw_d.len    = LEN_SINGLE;
    aw_d.size   = {1'b0, wr_store.size};
    aw_d.burst  = AXI_BURST_INCR;
    for (int unsigned pair = 0; pair < NUM_PAIRS; pair++) begin
      aw_d.normal[pair] = !pair_axi_wr_req_i[pair].device;
    end
    aw_d.prot   = PROT_DATA;

    w_d         = '0;
    w_d.valid   = wr_accept;
    w_d.data    = wr_store.data;
    w_d.size    = wr_store.size;
    w_d.lane    = wr_store.addr[LANE_W-1:0];
    w_d.last    = 1'b1;
  end

  // As for AR, both registers load whenever they are free, so the accept
  // drives only their valid bits
  assign aw_en = !aw_q.valid || axi_aw_ready_i;
  assign w_en  = !w_q.valid || axi_w_ready_i;

  // Each register is built from two copies. The copy that is not on the
  // port takes the store in every cycle, and a load only swaps the copies.
  // The readies come late from the port, so they only toggle the side
  // flops. As enables of the payloads, synthesis would merge them into the
  // selects of the owner mux, four times as many loads.
  //
  // The side flop is kept once for every byte of a copy, and each one
  // selects and enables its own byte. A single side flop would reach the
  // output mux through a buffer tree several inverters deep.
  localparam int unsigned SIDE_BITS = 8;
  localparam int unsigned AW_BITS   = $bits(mln_aw_copy_t);
  localparam int unsigned W_BITS    = $bits(mln_w_copy_t);
  localparam int unsigned AW_SIDES  = (AW_BITS + SIDE_BITS - 1) / SIDE_BITS;
  localparam int unsigned W_SIDES   = (W_BITS + SIDE_BITS - 1) / SIDE_BITS;

  logic [1:0][AW_BITS-1:0] aw_copy_q;
  logic [1:0][ W_BITS-1:0] w_copy_q;
  logic [ AW_SIDES-1:0]    aw_side_q;
  logic [  W_SIDES-1:0]    w_side_q;

  for (genvar c = 0; c < 2; c++) begin : g_copy
    localparam logic COPY = 1'(c);

    for (genvar b = 0; b < AW_BITS; b++) begin : g_aw_bit
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          aw_copy_q[c][b] <= 1'b0;
        end else if (aw_side_q[b/SIDE_BITS] != COPY) begin
          aw_copy_q[c][b] <= aw_d[b];
        end
      end
    end

    for (genvar b = 0; b < W_BITS; b++) begin : g_w_bit
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          w_copy_q[c][b] <= 1'b0;
        end else if (w_side_q[b/SIDE_BITS] != COPY) begin
          w_copy_q[c][b] <= w_d[b];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_side_q <= '0;
    end else if (aw_en) begin
      aw_side_q <= ~aw_side_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_side_q <= '0;
    end else if (w_en) begin
      w_side_q <= ~w_side_q;
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < AW_BITS; b++) begin
      aw_held[b] = aw_copy_q[aw_side_q[b/SIDE_BITS]][b];
    end
    for (int unsigned b = 0; b < W_BITS; b++) begin
      w_held[b] = w_copy_q[w_side_q[b/SIDE_BITS]][b];
    end
  end

  always_comb begin
    aw_q.valid = aw_held.valid;
    aw_q.id    = aw_held.id;
    aw_q.addr  = aw_held.addr;
    aw_q.len   = aw_held.len;
    aw_q.size  = aw_held.size;
    aw_q.burst = aw_held.burst;
    aw_q.cache = aw_held.normal[aw_held.id[AXI_ID_W-1:AXI_KIND_W]] ? AXI_CACHE_NORMAL
                                                                  : AXI_CACHE_DEVICE;
    aw_q.prot  = aw_held.prot;
  end

  always_comb begin
    case (w_held.size)
      SIZE_1:  store_mask = MASK_1;
      SIZE_2:  store_mask = MASK_2;
      SIZE_4:  store_mask = MASK_4;
      SIZE_8:  store_mask = MASK_8;
      default: store_mask = MASK_8;
    endcase
    w_q.valid = w_held.valid;
    w_q.data  = {w_held.data, w_held.data};
    w_q.strb  = w_held.last ? store_mask << w_held.lane : '0;
    w_q.last  = w_held.last;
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

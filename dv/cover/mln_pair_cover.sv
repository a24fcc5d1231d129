// ============================================================================
// mln_pair_cover.sv : store, fence and pair reset cover points
// ============================================================================

// The cover module reads only the fields that each point needs
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module mln_pair_cover
  import mln_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input mln_core_out_t    [NUM_ROLES-1:0] core_pair_i,
    input mln_core_in_t     [NUM_ROLES-1:0] pair_core_o,
    input mln_pair_ctrl_t                   regs_pair_ctrl_i,
    input mln_pair_status_t                 pair_regs_status_o,
    input logic                             pair_arb_clear_o,
    input mln_rd_req_t      [ RD_SRC_N-1:0] pair_arb_rd_req_o,
    input logic             [ RD_SRC_N-1:0] arb_pair_grant_i,
    input mln_rd_rsp_t                      axi_pair_rd_rsp_i,
    input mln_wr_rsp_t                      axi_pair_wr_rsp_i
);

  // A load is compared three cycles after its acceptance
  // verilog_format: off
  localparam int unsigned COUNT_W       = 8;
  localparam int unsigned AGE_W         = 4;
  localparam int unsigned RECENT_CYCLES = 5;
  localparam int unsigned LOAD_VERIFIED = 4;
  // verilog_format: on

  mln_core_out_t   main_out;
  mln_core_in_t    main_in;
  mln_pair_state_e state;
  mln_pair_state_e state_q;
  logic            run;
  logic            fence;
  logic            release_cores;

  assign main_out      = core_pair_i[ROLE_MAIN];
  assign main_in       = pair_core_o[ROLE_MAIN];
  assign state         = pair_regs_status_o.state;
  assign run           = state == PAIR_RUN;
  assign fence         = (state == PAIR_DRAIN) && (state_q != PAIR_DRAIN);
  assign release_cores = run && (state_q != PAIR_RUN);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= PAIR_RESET;
    end else begin
      state_q <= state;
    end
  end

  // ==========================================================================
  // Traffic of the pair
  // ==========================================================================

  logic fetch_accept;
  logic data_accept;
  logic store_accept;
  logic load_accept;
  logic load_answer;

  // verilog_format: off
  assign fetch_accept = main_out.fetch_req.valid && main_in.fetch_ready;
  assign data_accept  = main_out.data_req.valid && main_in.data_ready;
  assign store_accept = data_accept && !main_out.data_req.load;
  assign load_accept  = data_accept && main_out.data_req.load;
  assign load_answer  = axi_pair_rd_rsp_i.valid &&
      (axi_pair_rd_rsp_i.kind == AXI_KIND_W'(RD_KIND_DEV));
  // verilog_format: on

  // Stores accepted in the last five cycles before a fence may be
  // uncompared, whether a mismatch or an overdraw caused it. Older stores
  // still without a write response are verified.
  logic [      COUNT_W-1:0] buffer_count_q;
  logic [      COUNT_W-1:0] stores_open_q;
  logic [RECENT_CYCLES-1:0] store_recent_q;
  logic [      COUNT_W-1:0] stores_recent;
  logic [      COUNT_W-1:0] fetches_open_q;

  always_comb begin
    stores_recent = '0;
    for (int unsigned index = 0; index < RECENT_CYCLES; index++) begin
      stores_recent += COUNT_W'(store_recent_q[index]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_count_q <= '0;
      stores_open_q  <= '0;
      store_recent_q <= '0;
      fetches_open_q <= '0;
    end else begin
      if (pair_arb_clear_o) begin
        buffer_count_q <= '0;
        stores_open_q  <= '0;
      end else begin
        buffer_count_q <= buffer_count_q + COUNT_W'(data_accept)
            - COUNT_W'(axi_pair_wr_rsp_i.valid) - COUNT_W'(load_answer);
        stores_open_q <= stores_open_q + COUNT_W'(store_accept) - COUNT_W'(axi_pair_wr_rsp_i.valid);
      end
      store_recent_q <= {store_recent_q[RECENT_CYCLES-2:0], store_accept};
      if (!run) begin
        fetches_open_q <= '0;
      end else begin
        fetches_open_q <= fetches_open_q + COUNT_W'(fetch_accept)
            - COUNT_W'(main_in.fetch_rsp.valid && (fetches_open_q != '0));
      end
    end
  end

  // Reads granted and not finished, per source
  logic [RD_SRC_N-1:0] flight_q;

  for (genvar s = 0; s < RD_SRC_N; s++) begin : g_flight
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        flight_q[s] <= 1'b0;
      end else if (pair_arb_clear_o) begin
        flight_q[s] <= 1'b0;
      end else if (pair_arb_rd_req_o[s].valid && arb_pair_grant_i[s]) begin
        flight_q[s] <= 1'b1;
      end else if (axi_pair_rd_rsp_i.valid && axi_pair_rd_rsp_i.last &&
                   (axi_pair_rd_rsp_i.kind == AXI_KIND_W'(s))) begin
        flight_q[s] <= 1'b0;
      end
    end
  end

  // Fill requests left without a grant into the fence cycle
  logic [FILL_SLOTS-1:0] request_ungranted_q;
  logic [FILL_SLOTS-1:0] fill_waiting;

  for (genvar k = 0; k < FILL_SLOTS; k++) begin : g_waiting
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        request_ungranted_q[k] <= 1'b0;
      end else begin
        request_ungranted_q[k] <= pair_arb_rd_req_o[k].valid && !arb_pair_grant_i[k];
      end
    end

    assign fill_waiting[k] = request_ungranted_q[k] && !arb_pair_grant_i[k];
  end

  // Device load accepted and not yet granted, with its age
  logic             load_waiting_q;
  logic [AGE_W-1:0] load_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_waiting_q <= 1'b0;
      load_age_q     <= '0;
    end else if (pair_arb_clear_o) begin
      load_waiting_q <= 1'b0;
    end else if (load_accept) begin
      load_waiting_q <= 1'b1;
      load_age_q     <= '0;
    end else if (arb_pair_grant_i[RD_KIND_DEV]) begin
      load_waiting_q <= 1'b0;
    end else if (load_age_q != '1) begin
      load_age_q <= load_age_q + 1'b1;
    end
  end

  // What brought the cores out of reset last
  logic block_reset_q;
  logic software_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_reset_q    <= 1'b1;
      software_reset_q <= 1'b0;
    end else if (release_cores) begin
      block_reset_q    <= 1'b0;
      software_reset_q <= 1'b0;
    end else if (regs_pair_ctrl_i.reset_req) begin
      software_reset_q <= 1'b1;
    end
  end

  // ==========================================================================
  // C7 store buffer full, device load behind a store
  // ==========================================================================

  // verilog_format: off
  c7_store_waits_buffer_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    run && main_out.data_req.valid && !main_out.data_req.load && !main_in.data_ready &&
    (buffer_count_q == COUNT_W'(SB_DEPTH)));

  c7_load_waits_store_response :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    run && load_waiting_q && (load_age_q >= AGE_W'(LOAD_VERIFIED)) &&
    (stores_open_q == COUNT_W'(1)) && axi_pair_wr_rsp_i.valid ##[1:3]
    $rose(pair_arb_rd_req_o[RD_KIND_DEV].valid));

  // ==========================================================================
  // C9 work outstanding at the fence
  // ==========================================================================

  c9_fence_fill_waiting_grant :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fence && (fill_waiting != '0));

  c9_fence_fill_granted :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    fence && (flight_q[RD_KIND_FILL0] || flight_q[RD_KIND_FILL1]));

  c9_fence_load_issued :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fence && flight_q[RD_KIND_DEV]);

  c9_fence_load_unissued :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    fence && load_waiting_q && !arb_pair_grant_i[RD_KIND_DEV]);

  c9_fence_store_verified :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    fence && (stores_open_q > stores_recent));

  // ==========================================================================
  // C16 pair reset in traffic, access in the first cycle of RUN
  // ==========================================================================

  c16_pair_reset_in_traffic :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    run && regs_pair_ctrl_i.reset_req &&
    ((flight_q != '0) || (stores_open_q != '0) || (fetches_open_q != '0)));

  c16_access_after_block_reset :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    release_cores && block_reset_q && (fetch_accept || data_accept));

  c16_access_after_pair_reset :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    release_cores && !block_reset_q && software_reset_q && (fetch_accept || data_accept));
  // verilog_format: on

endmodule

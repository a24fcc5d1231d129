// ============================================================================
// mln_fill_arbiter_cover.sv : grant and token bucket cover points
// ============================================================================

// The cover module reads only the fields that each point needs
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module mln_fill_arbiter_cover
  import mln_pkg::*;
(
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input mln_cfg_t                                  cfg_i,
    input logic        [NUM_PAIRS-1:0]               pair_arb_run_i,
    input logic        [NUM_PAIRS-1:0]               pair_arb_clear_i,
    input mln_rd_req_t [NUM_PAIRS-1:0][RD_SRC_N-1:0] pair_arb_rd_req_i,
    input logic        [NUM_PAIRS-1:0][RD_SRC_N-1:0] arb_pair_grant_o,
    input logic        [NUM_PAIRS-1:0][         1:0] pair_arb_token_take_i,
    input logic        [NUM_PAIRS-1:0]               arb_regs_demoted_o
);

  localparam int unsigned RUN_W = 4;

  // ==========================================================================
  // Runs of consecutive grants to one pair
  // ==========================================================================

  logic [NUM_PAIRS-1:0] requesting;
  logic [NUM_PAIRS-1:0] granted;
  logic [NUM_PAIRS-1:0] double_take;
  logic [   PAIR_W-1:0] granted_pair;

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_pair
    logic [RD_SRC_N-1:0] source_valid;

    for (genvar s = 0; s < RD_SRC_N; s++) begin : g_source
      assign source_valid[s] = pair_arb_rd_req_i[p][s].valid;
    end

    assign requesting[p]  = pair_arb_run_i[p] && (source_valid != '0);
    assign granted[p]     = arb_pair_grant_o[p] != '0;
    assign double_take[p] = pair_arb_token_take_i[p] == 2'b11;
  end

  always_comb begin
    granted_pair = '0;
    for (int unsigned p = 0; p < NUM_PAIRS; p++) begin
      if (granted[p]) granted_pair = PAIR_W'(p);
    end
  end

  // The holder of the last grant and its run length. The run is known only
  // when the holder asked in every cycle since its first grant of the run.
  logic [PAIR_W-1:0] holder_q;
  logic              holder_valid_q;
  logic [ RUN_W-1:0] run_length_q;
  logic              run_known_q;
  logic              holder_asking_q;
  logic              holder_asking;
  logic              holder_eligible;
  logic [       2:0] holder_weight;
  logic              new_run;
  logic              handover;

  // verilog_format: off
  assign holder_asking   = run_known_q && holder_asking_q && requesting[holder_q];
  assign holder_eligible = holder_asking && !arb_regs_demoted_o[holder_q] &&
      (pair_arb_token_take_i[holder_q] == '0);
  assign holder_weight   = cfg_i.weight[holder_q];
  assign new_run         = (granted != '0) && (!holder_valid_q || (granted_pair != holder_q));
  assign handover        = new_run && holder_valid_q;
  // verilog_format: on

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      holder_q        <= '0;
      holder_valid_q  <= 1'b0;
      run_length_q    <= '0;
      run_known_q     <= 1'b0;
      holder_asking_q <= 1'b0;
    end else if (new_run) begin
      holder_q        <= granted_pair;
      holder_valid_q  <= 1'b1;
      run_length_q    <= RUN_W'(1);
      run_known_q     <= 1'b1;
      holder_asking_q <= 1'b1;
    end else if (granted != '0) begin
      run_length_q    <= run_length_q + RUN_W'(run_length_q != '1);
      run_known_q     <= run_known_q && holder_asking_q;
      holder_asking_q <= 1'b1;
    end else begin
      holder_asking_q <= holder_asking_q && requesting[holder_q];
    end
  end

  // ==========================================================================
  // C11 token takes, demotion and promotion
  // ==========================================================================

  // verilog_format: off
  c11_two_takes_one_cycle :
  cover property (@(posedge clk_i) disable iff (!rst_ni) double_take != '0);

  c11_demotion :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (arb_regs_demoted_o & ~$past(arb_regs_demoted_o)) != '0);

  c11_promotion_by_refill :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (~arb_regs_demoted_o & $past(arb_regs_demoted_o) & ~pair_arb_clear_i &
     ~$past(pair_arb_clear_i)) != '0);

  // ==========================================================================
  // C12 deadline override and weights
  // ==========================================================================

  // The holder still asks and has weight left, yet another pair is granted
  c12_override_taken :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    handover && holder_eligible && (RUN_W'(holder_weight) > run_length_q));

  c12_weight_1_used :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    handover && holder_asking && (holder_weight == 3'd1) && (run_length_q == RUN_W'(1)));

  c12_weight_2_used :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    handover && holder_asking && (holder_weight == 3'd2) && (run_length_q == RUN_W'(2)));

  c12_weight_3_used :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    handover && holder_asking && (holder_weight == 3'd3) && (run_length_q == RUN_W'(3)));

  c12_weight_4_used :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    handover && holder_asking && (holder_weight == 3'd4) && (run_length_q == RUN_W'(4)));
  // verilog_format: on

endmodule

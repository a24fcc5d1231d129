// ============================================================================
// mln_fill_arbiter.sv : weighted read arbiter with deadline override
// ============================================================================

module mln_fill_arbiter
  import mln_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Only the weights and the bucket settings are used here
  /* verilator lint_off UNUSEDSIGNAL */
  input mln_cfg_t cfg_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // Pair state
  input logic [NUM_PAIRS-1:0] pair_arb_run_i,
  input logic [NUM_PAIRS-1:0] pair_arb_clear_i,

  // Read requests and grants
  input  mln_rd_req_t [NUM_PAIRS-1:0][RD_SRC_N-1:0] pair_arb_rd_req_i,
  output logic        [NUM_PAIRS-1:0][RD_SRC_N-1:0] arb_pair_grant_o,
  output logic        [NUM_PAIRS-1:0]               arb_pair_proven_o,

  // AR register of the master
  output mln_rd_issue_t                 arb_axi_rd_o,
  input  logic                          axi_arb_ar_free_i,
  input  logic          [NUM_PAIRS-1:0] axi_arb_rd_done_i,
  input  logic          [NUM_PAIRS-1:0] axi_arb_fill_clean_i,
  input  logic          [NUM_PAIRS-1:0] axi_arb_fill_error_i,

  // Token buckets
  input  logic [NUM_PAIRS-1:0][1:0] pair_arb_token_take_i,
  output logic [NUM_PAIRS-1:0]      arb_pair_overdraw_o,
  output logic [NUM_PAIRS-1:0]      arb_regs_demoted_o,
  output logic [NUM_PAIRS-1:0][3:0] arb_regs_tokens_o
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  // verilog_format: off
  localparam int unsigned       SRC_W        = 2;
  localparam int unsigned       WAIT_W       = 2;
  localparam int unsigned       FLIGHT_W     = $clog2(RD_SRC_N + 1);
  localparam int unsigned       BURST_W      = 3;
  localparam int unsigned       BUCKET_W     = 4;

  // A waiting pair must be granted once this many others were granted
  localparam logic [WAIT_W-1:0] WAIT_LIMIT   = 2'd3;
  localparam int unsigned       SLACK_LEVELS = 4;
  // verilog_format: on

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic logic [NUM_PAIRS-1:0] lowest_set(input logic [NUM_PAIRS-1:0] mask);
    logic seen;
    seen = 1'b0;
    for (int unsigned pair = 0; pair < NUM_PAIRS; pair++) begin
      lowest_set[pair] = mask[pair] && !seen;
      seen             = seen || mask[pair];
    end
  endfunction

  // First set bit of mask in round-robin order after the pointer, the pointer
  // last, as a one-hot vector (zero when mask is empty). The pointer is given
  // as the pairs above it, so only the mask is late.
  function automatic logic [NUM_PAIRS-1:0] first_after(input logic [NUM_PAIRS-1:0] mask,
                                                       input logic [NUM_PAIRS-1:0] above);
    if ((mask & above) != '0) begin
      first_after = lowest_set(mask & above);
    end else begin
      first_after = lowest_set(mask);
    end
  endfunction

  function automatic logic [2:0] count_ones(input logic [NUM_PAIRS-1:0] mask);
    count_ones = '0;
    for (int unsigned pair = 0; pair < NUM_PAIRS; pair++) begin
      count_ones = count_ones + 3'(mask[pair]);
    end
  endfunction

  // Issue fields of the pair in onehot, all zero when onehot is empty
  function automatic mln_rd_issue_t issue_of(input logic [NUM_PAIRS-1:0] onehot,
                                             input logic [NUM_PAIRS-1:0][SRC_W-1:0] source,
                                             input mln_rd_req_t [NUM_PAIRS-1:0] choice);
    mln_rd_issue_t candidate;
    issue_of = '0;
    for (int unsigned pair = 0; pair < NUM_PAIRS; pair++) begin
      candidate      = '0;
      candidate.id   = {PAIR_W'(pair), source[pair]};
      candidate.size = choice[pair].size;
      candidate.addr = choice[pair].addr;
      if (onehot[pair]) begin
        issue_of = issue_of | candidate;
      end
    end
  endfunction

  // ==========================================================================
  // Source choice inside each pair
  // ==========================================================================

  // Device load first, then the fill slots by class, slot 0 on a tie
  logic        [NUM_PAIRS-1:0]               pair_request;
  logic        [NUM_PAIRS-1:0][   SRC_W-1:0] pair_source;
  logic        [NUM_PAIRS-1:0][RD_SRC_N-1:0] pair_source_onehot;
  mln_rd_req_t [NUM_PAIRS-1:0]               pair_choice;

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_source
    logic          fill0_valid;
    logic          fill1_valid;
    logic          device_valid;
    mln_rd_class_e fill0_class;
    mln_rd_class_e fill1_class;
    logic          fill1_first;

    assign fill0_valid  = pair_arb_rd_req_i[p][RD_KIND_FILL0].valid;
    assign fill1_valid  = pair_arb_rd_req_i[p][RD_KIND_FILL1].valid;
    assign device_valid = pair_arb_rd_req_i[p][RD_KIND_DEV].valid;
    assign fill0_class  = pair_arb_rd_req_i[p][RD_KIND_FILL0].cls;
    assign fill1_class  = pair_arb_rd_req_i[p][RD_KIND_FILL1].cls;
    assign fill1_first  = fill1_valid && (!fill0_valid || (fill1_class < fill0_class));

    always_comb begin
      pair_source_onehot[p] = '0;
      if (device_valid) begin
        pair_source[p] = SRC_W'(RD_KIND_DEV);
        pair_choice[p] = pair_arb_rd_req_i[p][RD_KIND_DEV];
      end else if (fill1_first) begin
        pair_source[p] = SRC_W'(RD_KIND_FILL1);
        pair_choice[p] = pair_arb_rd_req_i[p][RD_KIND_FILL1];
      end else begin
        pair_source[p] = SRC_W'(RD_KIND_FILL0);
        pair_choice[p] = pair_arb_rd_req_i[p][RD_KIND_FILL0];
      end
      pair_source_onehot[p][pair_source[p]] = 1'b1;
    end

    assign pair_request[p] = pair_arb_run_i[p] && (fill0_valid || fill1_valid || device_valid);
  end

  // ==========================================================================
  // Token buckets
  // ==========================================================================

  logic [NUM_PAIRS-1:0] bucket_below;

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_bucket
    mln_token_bucket #(
      .BUCKET_W(BUCKET_W),
      .PERIOD_W($bits(cfg_i.refill_period))
    ) u_bucket (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (pair_arb_clear_i[p]),
      .depth_i   (cfg_i.bucket_depth),
      .period_i  (cfg_i.refill_period),
      .take_i    (pair_arb_token_take_i[p]),
      .tokens_o  (arb_regs_tokens_o[p]),
      .below_o   (bucket_below[p]),
      .overdraw_o(arb_pair_overdraw_o[p])
    );
  end

  assign arb_regs_demoted_o = bucket_below;

  // A take demotes the pair in its own cycle, so the refetch that follows it
  // never goes out at normal priority.
  logic [NUM_PAIRS-1:0] demoted;

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_demoted
    assign demoted[p] = bucket_below[p] || (pair_arb_token_take_i[p] != '0);
  end

  // ==========================================================================
  // Reads in flight per pair
  // ==========================================================================

  logic [NUM_PAIRS-1:0][FLIGHT_W-1:0] flight_q;
  logic [NUM_PAIRS-1:0][FLIGHT_W-1:0] flight_d;
  logic [NUM_PAIRS-1:0]               flight_en;
  logic [NUM_PAIRS-1:0]               grant_pair_onehot;

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_flight
    assign flight_en[p] = grant_pair_onehot[p] ^ axi_arb_rd_done_i[p];
    assign flight_d[p]  = grant_pair_onehot[p] ? flight_q[p] + 1'b1 : flight_q[p] - 1'b1;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        flight_q[p] <= '0;
      end else if (flight_en[p]) begin
        flight_q[p] <= flight_d[p];
      end
    end
  end

  // ==========================================================================
  // Proven pairs
  // ==========================================================================

  // A pair is proven by its first fill without an error beat after a block
  // or pair reset, from the cycle after that fill's last beat. While some
  // pair is proven, a pair that is not, and that has had an error beat on a
  // fill since its reset, is held to one read in flight. A read counts as in
  // flight up to and including the cycle of its last beat.
  logic [NUM_PAIRS-1:0] proven_q;
  logic [NUM_PAIRS-1:0] failed_q;
  logic                 any_proven;
  logic [NUM_PAIRS-1:0] held;

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_proven
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        proven_q[p] <= 1'b0;
      end else if (pair_arb_clear_i[p]) begin
        proven_q[p] <= 1'b0;
      end else if (axi_arb_fill_clean_i[p]) begin
        proven_q[p] <= 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        failed_q[p] <= 1'b0;
      end else if (pair_arb_clear_i[p]) begin
        failed_q[p] <= 1'b0;
      end else if (axi_arb_fill_error_i[p]) begin
        failed_q[p] <= 1'b1;
      end
    end
  end

  assign any_proven        = proven_q != '0;
  assign arb_pair_proven_o = proven_q;

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_held
    assign held[p] = any_proven && !proven_q[p] && failed_q[p] && (flight_q[p] != '0);
  end

  // ==========================================================================
  // Candidates
  // ==========================================================================

  // Held requests and demoted requests with a read in flight are no
  // requests here, so the turn passes over them and a read goes out in
  // every cycle in which AR is free and some pair may be granted.
  logic [NUM_PAIRS-1:0] normal_request;
  logic [NUM_PAIRS-1:0] demoted_request;
  logic                 any_normal;
  logic                 any_demoted;

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_candidate
    assign normal_request[p]  = pair_request[p] && !demoted[p] && !held[p];
    assign demoted_request[p] = pair_request[p] && demoted[p] && (flight_q[p] == '0);
  end

  assign any_normal  = normal_request != '0;
  assign any_demoted = demoted_request != '0;

  // ==========================================================================
  // Weighted round-robin state
  // ==========================================================================

  // The pointer is kept one-hot, with the pairs above it beside it, so no
  // decode sits in front of the choice.
  logic [NUM_PAIRS-1:0]               pointer_onehot_q;
  logic [NUM_PAIRS-1:0]               pointer_above_q;
  logic [  BURST_W-1:0]               burst_q;
  logic [NUM_PAIRS-1:0]               burst_open;
  logic                               burst_left;
  logic [NUM_PAIRS-1:0][  WAIT_W-1:0] wait_q;
  logic [NUM_PAIRS-1:0][  WAIT_W-1:0] wait_d;

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_burst
    assign burst_open[p] = burst_q < cfg_i.weight[p];
  end

  assign burst_left = (burst_open & pointer_onehot_q) != '0;

  // ==========================================================================
  // Choice among pairs that are not demoted
  // ==========================================================================

  // Weighted round-robin with the deadline override for one set of
  // requesting pairs. Level k holds the pairs with slack k or less, which
  // is a wait count of 3 - k or more.
  function automatic logic [NUM_PAIRS-1:0] normal_choice(
      input logic [NUM_PAIRS-1:0] mask, input logic [NUM_PAIRS-1:0] at_pointer,
      input logic [NUM_PAIRS-1:0] after_pointer, input logic keep_pointer,
      input logic [NUM_PAIRS-1:0][WAIT_W-1:0] waits);
    logic [SLACK_LEVELS-1:0][NUM_PAIRS-1:0] slack_level;
    logic [   NUM_PAIRS-1:0]                others;
    logic [   NUM_PAIRS-1:0]                weighted;
    logic                                   feasible;

    for (int unsigned level = 0; level < SLACK_LEVELS; level++) begin
      for (int unsigned pair = 0; pair < NUM_PAIRS; pair++) begin
        slack_level[level][pair] = mask[pair] &&
                                   (waits[pair] >= WAIT_LIMIT - WAIT_W'(level));
      end
    end

    if (((mask & at_pointer) != '0) && keep_pointer) begin
      weighted = at_pointer;
    end else begin
      weighted = first_after(mask, after_pointer);
    end

    others   = mask & ~weighted;
    feasible = ((slack_level[0] & others) == '0) &&
               (count_ones(slack_level[1] & others) <= 3'd1) &&
               (count_ones(slack_level[2] & others) <= 3'd2);

    if (feasible) begin
      normal_choice = weighted;
    end else if (slack_level[0] != '0) begin
      normal_choice = first_after(slack_level[0], after_pointer);
    end else if (slack_level[1] != '0) begin
      normal_choice = first_after(slack_level[1], after_pointer);
    end else if (slack_level[2] != '0) begin
      normal_choice = first_after(slack_level[2], after_pointer);
    end else begin
      normal_choice = first_after(slack_level[3], after_pointer);
    end
  endfunction

  // The requests arrive late in the cycle, so the choice is worked out from
  // the arbiter state for each of the 16 sets of requesting pairs, with the
  // burst of the pointer pair left or used up. The requests and the burst
  // compare only select a finished result.
  logic [1:0][(1 << NUM_PAIRS)-1:0][NUM_PAIRS-1:0] choice_table;
  logic [           NUM_PAIRS-1:0]                 normal_onehot;

  always_comb begin
    for (int unsigned open = 0; open < 2; open++) begin
      for (int unsigned pattern = 0; pattern < (1 << NUM_PAIRS); pattern++) begin
        choice_table[open][pattern] = normal_choice(NUM_PAIRS'(pattern), pointer_onehot_q,
                                                    pointer_above_q, open != 0, wait_q);
      end
    end
  end

  assign normal_onehot = choice_table[burst_left][normal_request];

  // ==========================================================================
  // Grant
  // ==========================================================================

  logic                 grant_valid;
  logic [NUM_PAIRS-1:0] demoted_onehot;
  logic [NUM_PAIRS-1:0] choice_onehot;

  assign grant_valid       = axi_arb_ar_free_i && (any_normal || any_demoted);
  assign demoted_onehot    = first_after(demoted_request, pointer_above_q);
  assign choice_onehot     = any_normal ? normal_onehot : demoted_onehot;
  assign grant_pair_onehot = grant_valid ? choice_onehot : '0;

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_grant
    assign arb_pair_grant_o[p] = grant_pair_onehot[p] ? pair_source_onehot[p] : '0;
  end

  always_comb begin
    arb_axi_rd_o       = issue_of(choice_onehot, pair_source, pair_choice);
    arb_axi_rd_o.valid = grant_valid;
  end

  // ==========================================================================
  // Pointer and burst
  // ==========================================================================

  logic                 pointer_en;
  logic [NUM_PAIRS-1:0] pointer_above_d;
  logic [  BURST_W-1:0] burst_d;

  assign pointer_en = grant_valid;

  always_comb begin
    for (int unsigned pair = 0; pair < NUM_PAIRS; pair++) begin
      pointer_above_d[pair] = 1'b0;
      for (int unsigned below = 0; below < pair; below++) begin
        pointer_above_d[pair] = pointer_above_d[pair] || choice_onehot[below];
      end
    end
  end

  always_comb begin
    if ((choice_onehot & pointer_onehot_q) == '0) begin
      burst_d = BURST_W'(1);
    end else if (burst_q != '1) begin
      burst_d = burst_q + 1'b1;
    end else begin
      burst_d = burst_q;
    end
  end

  // Reset leaves the burst exhausted so the first grant starts at pair 0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_onehot_q <= NUM_PAIRS'(1) << (NUM_PAIRS - 1);
      pointer_above_q  <= '0;
      burst_q          <= '1;
    end else if (pointer_en) begin
      pointer_onehot_q <= choice_onehot;
      pointer_above_q  <= pointer_above_d;
      burst_q          <= burst_d;
    end
  end

  // ==========================================================================
  // Wait counts
  // ==========================================================================

  // A pair outside RUN is not waiting, so its count is already zero when the
  // pair clear arrives.
  logic [NUM_PAIRS-1:0] wait_en;

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_wait
    always_comb begin
      wait_en[p] = 1'b1;
      if (!normal_request[p] || grant_pair_onehot[p]) begin
        wait_d[p] = '0;
      end else if (grant_valid && (wait_q[p] != WAIT_LIMIT)) begin
        wait_d[p] = wait_q[p] + 1'b1;
      end else begin
        wait_d[p]  = wait_q[p];
        wait_en[p] = 1'b0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q[p] <= '0;
      end else if (wait_en[p]) begin
        wait_q[p] <= wait_d[p];
      end
    end
  end

endmodule

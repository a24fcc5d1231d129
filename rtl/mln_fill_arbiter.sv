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

  // First set bit of mask in the given order, as a one-hot vector (zero when
  // mask is empty). order[p][q] is set when p comes before q.
  function automatic logic [NUM_PAIRS-1:0] first_in_order(
      input logic [NUM_PAIRS-1:0] mask, input logic [NUM_PAIRS-1:0][NUM_PAIRS-1:0] order);
    for (int unsigned pair = 0; pair < NUM_PAIRS; pair++) begin
      first_in_order[pair] = mask[pair];
      for (int unsigned other = 0; other < NUM_PAIRS; other++) begin
        if ((other != pair) && mask[other] && !order[pair][other]) begin
          first_in_order[pair] = 1'b0;
        end
      end
    end
  endfunction

  // Round-robin order that starts after the pointer pair and ends with it
  function automatic logic [NUM_PAIRS-1:0][NUM_PAIRS-1:0] turn_order(
      input logic [NUM_PAIRS-1:0] pointer_onehot);
    logic [PAIR_W-1:0] pair_distance;
    logic [PAIR_W-1:0] other_distance;
    turn_order = '0;
    for (int unsigned pointer = 0; pointer < NUM_PAIRS; pointer++) begin
      for (int unsigned pair = 0; pair < NUM_PAIRS; pair++) begin
        for (int unsigned other = 0; other < NUM_PAIRS; other++) begin
          pair_distance  = PAIR_W'(pair - pointer - 1);
          other_distance = PAIR_W'(other - pointer - 1);
          if (pointer_onehot[pointer] && (pair_distance < other_distance)) begin
            turn_order[pair][other] = 1'b1;
          end
        end
      end
    end
  endfunction

  // The pair before each pair in round-robin order, as a one-hot vector
  function automatic logic [NUM_PAIRS-1:0] pair_before(input logic [NUM_PAIRS-1:0] onehot);
    for (int unsigned pair = 0; pair < NUM_PAIRS; pair++) begin
      pair_before[pair] = onehot[(pair+1)%NUM_PAIRS];
    end
  endfunction

  // Least slack first, which is the longest wait, ties in round-robin order.
  // Level k holds the pairs with a wait count of 3 - k or more, so a pair
  // has waited longer than another when some level holds it and not the
  // other.
  function automatic logic [NUM_PAIRS-1:0][NUM_PAIRS-1:0] slack_order(
      input logic [SLACK_LEVELS-2:0][NUM_PAIRS-1:0] levels,
      input logic [NUM_PAIRS-1:0][NUM_PAIRS-1:0] turn);
    logic [NUM_PAIRS-1:0][NUM_PAIRS-1:0] longer;
    longer = '0;
    for (int unsigned pair = 0; pair < NUM_PAIRS; pair++) begin
      for (int unsigned other = 0; other < NUM_PAIRS; other++) begin
        for (int unsigned level = 0; level < SLACK_LEVELS - 1; level++) begin
          longer[pair][other] = longer[pair][other] || (levels[level][pair] && !levels[level][other]);
        end
      end
    end
    for (int unsigned pair = 0; pair < NUM_PAIRS; pair++) begin
      for (int unsigned other = 0; other < NUM_PAIRS; other++) begin
        slack_order[pair][other] = longer[pair][other] || (!longer[other][pair] && turn[pair][other]);
      end
    end
  endfunction

  // More than one or more than two bits of mask set, written as sums of
  // products so that no adder sits in the choice
  function automatic logic over_one(input logic [NUM_PAIRS-1:0] mask);
    over_one = 1'b0;
    for (int unsigned first = 0; first < NUM_PAIRS; first++) begin
      for (int unsigned second = first + 1; second < NUM_PAIRS; second++) begin
        over_one = over_one || (mask[first] && mask[second]);
      end
    end
  endfunction

  function automatic logic over_two(input logic [NUM_PAIRS-1:0] mask);
    over_two = 1'b0;
    for (int unsigned first = 0; first < NUM_PAIRS; first++) begin
      for (int unsigned second = first + 1; second < NUM_PAIRS; second++) begin
        for (int unsigned third = second + 1; third < NUM_PAIRS; third++) begin
          over_two = over_two || (mask[first] && mask[second] && mask[third]);
        end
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

  // AR ready reaches the grant late, so each count is worked out for a grant
  // to its pair and for none, and the grant only selects.
  logic [NUM_PAIRS-1:0][FLIGHT_W-1:0] flight_q;
  logic [NUM_PAIRS-1:0][FLIGHT_W-1:0] flight_granted;
  logic [NUM_PAIRS-1:0][FLIGHT_W-1:0] flight_idle;
  logic [NUM_PAIRS-1:0]               grant_pair_onehot;

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_flight
    assign flight_granted[p] = axi_arb_rd_done_i[p] ? flight_q[p] : flight_q[p] + 1'b1;
    assign flight_idle[p]    = axi_arb_rd_done_i[p] ? flight_q[p] - 1'b1 : flight_q[p];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        flight_q[p] <= '0;
      end else begin
        flight_q[p] <= grant_pair_onehot[p] ? flight_granted[p] : flight_idle[p];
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

  // Beside the pointer and the wait counts, flops hold the order of the
  // weighted choice and the slack levels for the next cycle, so the choice
  // starts from flops with no compare in front. The turn order and the
  // slack order are worked out from the pointer and the levels in a few
  // gates. Flops for them would load the late choice with each of their
  // bits.
  localparam logic [NUM_PAIRS-1:0] POINTER_RESET = NUM_PAIRS'(1) << (NUM_PAIRS - 1);

  logic [    NUM_PAIRS-1:0]                 pointer_onehot_q;
  logic [      BURST_W-1:0]                 burst_q;
  logic [    NUM_PAIRS-1:0][    WAIT_W-1:0] wait_q;
  logic [    NUM_PAIRS-1:0][    WAIT_W-1:0] wait_d;
  logic [    NUM_PAIRS-1:0][ NUM_PAIRS-1:0] weighted_order_q;
  logic [SLACK_LEVELS-2:0][ NUM_PAIRS-1:0] slack_level_q;
  logic [    NUM_PAIRS-1:0][ NUM_PAIRS-1:0] current_turn;
  logic [    NUM_PAIRS-1:0][ NUM_PAIRS-1:0] urgent_order;

  assign current_turn = turn_order(pointer_onehot_q);
  assign urgent_order = slack_order(slack_level_q, current_turn);

  // ==========================================================================
  // Choice among pairs that are not demoted
  // ==========================================================================

  // Weighted round-robin with the deadline override for one set of
  // requesting pairs. Level k of the slack levels holds the pairs with slack
  // k or less, which is a wait count of 3 - k or more.
  function automatic logic [NUM_PAIRS-1:0] normal_choice(
      input logic [NUM_PAIRS-1:0] mask, input logic [NUM_PAIRS-1:0][NUM_PAIRS-1:0] preferred,
      input logic [NUM_PAIRS-1:0][NUM_PAIRS-1:0] urgency,
      input logic [SLACK_LEVELS-2:0][NUM_PAIRS-1:0] levels);
    logic [NUM_PAIRS-1:0] others;
    logic [NUM_PAIRS-1:0] weighted;
    logic                 feasible;

    weighted = first_in_order(mask, preferred);
    others   = mask & ~weighted;
    feasible = ((levels[0] & others) == '0) &&
               !over_one(levels[1] & others) &&
               !over_two(levels[2] & others);

    normal_choice = feasible ? weighted : first_in_order(mask, urgency);
  endfunction

  // The requests arrive late in the cycle, so the choice is worked out from
  // the arbiter state for every set of requesting pairs. Each pair looks up
  // its own bit by the requests of the three others, which keeps the fan-out
  // of a request low, and its own request only gates the result.
  localparam int unsigned OTHERS_N = 1 << (NUM_PAIRS - 1);

  logic [NUM_PAIRS-1:0][ OTHERS_N-1:0] choice_table;
  logic [NUM_PAIRS-1:0][NUM_PAIRS-2:0] others_request;
  logic [NUM_PAIRS-1:0]                normal_onehot;

  always_comb begin
    logic [NUM_PAIRS-1:0] pattern;
    logic [NUM_PAIRS-1:0] result;
    for (int unsigned pair = 0; pair < NUM_PAIRS; pair++) begin
      for (int unsigned others = 0; others < OTHERS_N; others++) begin
        pattern = NUM_PAIRS'(((others >> pair) << (pair + 1)) | (1 << pair)
                             | (others & ((1 << pair) - 1)));
        result  = normal_choice(pattern, weighted_order_q, urgent_order, slack_level_q);
        choice_table[pair][others] = result[pair];
      end
    end
  end

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_lookup
    localparam logic [NUM_PAIRS-1:0] BELOW = NUM_PAIRS'((1 << p) - 1);

    // The other pairs' requests, in order, with this pair's bit taken out
    assign others_request[p] = (NUM_PAIRS - 1)'((({1'b0, normal_request} >> 1) & ~{1'b0, BELOW})
                                                | {1'b0, normal_request & BELOW});
    assign normal_onehot[p] = normal_request[p] && choice_table[p][others_request[p]];
  end

  // ==========================================================================
  // Grant
  // ==========================================================================

  logic                 grant_valid;
  logic [NUM_PAIRS-1:0] demoted_onehot;
  logic [NUM_PAIRS-1:0] choice_onehot;

  // The choice is empty when no pair may be granted, so the free AR
  // register alone gates the grants. The grant valid then drives only the
  // pointer, the weighted order and the issue.
  assign grant_valid       = axi_arb_ar_free_i && (any_normal || any_demoted);
  assign demoted_onehot    = first_in_order(demoted_request, current_turn);
  assign choice_onehot     = any_normal ? normal_onehot : demoted_onehot;
  assign grant_pair_onehot = axi_arb_ar_free_i ? choice_onehot : '0;

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_grant
    assign arb_pair_grant_o[p] = grant_pair_onehot[p] ? pair_source_onehot[p] : '0;
  end

  // The master's AR register takes every pair's offer and the choice, so
  // the choice reaches only a few flops and not the address bits
  always_comb begin
    arb_axi_rd_o.valid = grant_valid;
    arb_axi_rd_o.pair  = choice_onehot;
    for (int unsigned pair = 0; pair < NUM_PAIRS; pair++) begin
      arb_axi_rd_o.offer[pair].kind = pair_source[pair];
      arb_axi_rd_o.offer[pair].size = pair_choice[pair].size;
      arb_axi_rd_o.offer[pair].addr = pair_choice[pair].addr;
    end
  end

  // ==========================================================================
  // Pointer and burst
  // ==========================================================================

  logic                 pointer_en;
  logic [  BURST_W-1:0] burst_d;
  logic [  BURST_W-1:0] burst_more;
  logic [NUM_PAIRS-1:0] left_granted;
  logic                 left_idle;

  assign pointer_en = grant_valid;
  assign burst_more = (burst_q != '1) ? burst_q + 1'b1 : burst_q;

  always_comb begin
    if ((choice_onehot & pointer_onehot_q) == '0) begin
      burst_d = BURST_W'(1);
    end else begin
      burst_d = burst_more;
    end
  end

  // The weighted order starts at the pointer pair while it has burst left,
  // and after it otherwise, so it is the turn order after the pair it ends
  // with. That pair is worked out for each pair that can be chosen, and the
  // choice selects one of four. The order takes the weights of this cycle,
  // so a new weight acts one cycle after it reaches the arbiter.
  logic [NUM_PAIRS-1:0] last_granted;
  logic [NUM_PAIRS-1:0] last_idle;

  always_comb begin
    left_idle = 1'b0;
    for (int unsigned pair = 0; pair < NUM_PAIRS; pair++) begin
      if (pointer_onehot_q[pair]) begin
        left_granted[pair] = burst_more < cfg_i.weight[pair];
        left_idle          = burst_q < cfg_i.weight[pair];
      end else begin
        left_granted[pair] = BURST_W'(1'b1) < cfg_i.weight[pair];
      end
    end
  end

  always_comb begin
    last_granted = '0;
    for (int unsigned chosen = 0; chosen < NUM_PAIRS; chosen++) begin
      if (choice_onehot[chosen]) begin
        last_granted = last_granted | (left_granted[chosen] ? pair_before(NUM_PAIRS'(1'b1) << chosen)
                                                            : NUM_PAIRS'(1'b1) << chosen);
      end
    end
  end

  assign last_idle = left_idle ? pair_before(pointer_onehot_q) : pointer_onehot_q;

  // Reset leaves the burst exhausted so the first grant starts at pair 0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_onehot_q <= POINTER_RESET;
      burst_q          <= '1;
    end else if (pointer_en) begin
      pointer_onehot_q <= choice_onehot;
      burst_q          <= burst_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      weighted_order_q <= turn_order(POINTER_RESET);
    end else begin
      weighted_order_q <= turn_order(grant_valid ? last_granted : last_idle);
    end
  end

  // ==========================================================================
  // Wait counts
  // ==========================================================================

  // A pair outside RUN is not waiting, so its count is already zero when the
  // pair clear arrives. As for the flight counts, the counts and the slack
  // levels of the next cycle are worked out with and without a grant.
  logic [NUM_PAIRS-1:0][WAIT_W-1:0] wait_granted;
  logic [NUM_PAIRS-1:0][WAIT_W-1:0] wait_idle;

  // A waiting pair is chosen when its normal bit is set, which keeps the
  // choice between normal and demoted pairs off these paths. A pair that is
  // not waiting counts zero with or without a grant, so the counts are
  // selected by the free AR register and not by the grant valid.
  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_wait
    always_comb begin
      if (!normal_request[p] || normal_onehot[p]) begin
        wait_granted[p] = '0;
      end else if (wait_q[p] != WAIT_LIMIT) begin
        wait_granted[p] = wait_q[p] + 1'b1;
      end else begin
        wait_granted[p] = wait_q[p];
      end
      wait_idle[p] = normal_request[p] ? wait_q[p] : '0;
    end
  end

  assign wait_d = axi_arb_ar_free_i ? wait_granted : wait_idle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      wait_q <= wait_d;
    end
  end

  // Slack levels of the next cycle
  logic [SLACK_LEVELS-2:0][NUM_PAIRS-1:0] level_granted;
  logic [SLACK_LEVELS-2:0][NUM_PAIRS-1:0] level_idle;

  always_comb begin
    for (int unsigned level = 0; level < SLACK_LEVELS - 1; level++) begin
      for (int unsigned pair = 0; pair < NUM_PAIRS; pair++) begin
        level_granted[level][pair] = wait_granted[pair] >= WAIT_LIMIT - WAIT_W'(level);
        level_idle[level][pair]    = wait_idle[pair] >= WAIT_LIMIT - WAIT_W'(level);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slack_level_q <= '0;
    end else if (axi_arb_ar_free_i) begin
      slack_level_q <= level_granted;
    end else begin
      slack_level_q <= level_idle;
    end
  end

endmodule

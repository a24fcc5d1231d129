// ============================================================================
// mln_fill_arbiter_checker.sv : grant rules of the fill arbiter
// ============================================================================

// The assertions sample the reset synchronously through disable iff
/* verilator lint_off SYNCASYNCNET */
module mln_fill_arbiter_checker
  import mln_pkg::*;
#(
  parameter int unsigned FLIGHT_W = 2
) (
  input logic                                        clk_i,
  input logic                                        rst_ni,
  input logic          [NUM_PAIRS-1:0]               pair_arb_run_i,
  input mln_rd_req_t   [NUM_PAIRS-1:0][RD_SRC_N-1:0] pair_arb_rd_req_i,
  input logic          [NUM_PAIRS-1:0][RD_SRC_N-1:0] arb_pair_grant_o,
  input mln_rd_issue_t                               arb_axi_rd_o,
  input logic                                        axi_arb_ar_free_i,
  input logic          [NUM_PAIRS-1:0]               pair_arb_clear_i,
  input logic          [NUM_PAIRS-1:0]               axi_arb_rd_done_i,
  input logic          [NUM_PAIRS-1:0]               axi_arb_fill_clean_i,
  input logic          [NUM_PAIRS-1:0]               axi_arb_fill_error_i,
  input logic          [NUM_PAIRS-1:0]               demoted_i,
  input logic          [NUM_PAIRS-1:0][FLIGHT_W-1:0] flight_i
);

  localparam int unsigned          MONITOR_W  = 3;
  localparam logic [MONITOR_W-1:0] WAIT_BOUND = 3'd3;
  localparam logic [FLIGHT_W-1:0]  FLIGHT_MAX = FLIGHT_W'(RD_SRC_N);

  // ==========================================================================
  // Observed grants
  // ==========================================================================

  logic [NUM_PAIRS-1:0] requesting;
  logic [NUM_PAIRS-1:0] waiting;
  logic [NUM_PAIRS-1:0] granted;
  logic                 grant_any;
  logic [NUM_PAIRS-1:0] proven_q;
  logic [NUM_PAIRS-1:0] failed_q;
  logic [NUM_PAIRS-1:0] unproven_limit;
  logic [NUM_PAIRS-1:0] held;
  logic [NUM_PAIRS-1:0] grantable;

  logic [NUM_PAIRS-1:0][MONITOR_W-1:0] others_granted_q;
  logic [NUM_PAIRS-1:0][MONITOR_W-1:0] flight_q;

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

    assign unproven_limit[p] = (proven_q != '0) && !proven_q[p] && failed_q[p];
    assign held[p]           = unproven_limit[p] && (flight_q[p] != '0);
  end

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_observe
    logic [RD_SRC_N-1:0] source_valid;

    for (genvar s = 0; s < RD_SRC_N; s++) begin : g_source
      assign source_valid[s] = pair_arb_rd_req_i[p][s].valid;
    end

    assign requesting[p] = pair_arb_run_i[p] && (source_valid != '0);
    assign waiting[p]    = requesting[p] && !demoted_i[p] && !held[p];
    assign granted[p]    = arb_pair_grant_o[p] != '0;
    assign grantable[p]  = waiting[p] || (requesting[p] && demoted_i[p] && (flight_q[p] == '0));
  end

  assign grant_any = granted != '0;

  // ==========================================================================
  // Grants to others while waiting, and reads in flight
  // ==========================================================================

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_monitor
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        others_granted_q[p] <= '0;
      end else if (!waiting[p] || granted[p]) begin
        others_granted_q[p] <= '0;
      end else if (grant_any && (others_granted_q[p] != '1)) begin
        others_granted_q[p] <= others_granted_q[p] + 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        flight_q[p] <= '0;
      end else if (granted[p] && !axi_arb_rd_done_i[p]) begin
        flight_q[p] <= flight_q[p] + 1'b1;
      end else if (!granted[p] && axi_arb_rd_done_i[p]) begin
        flight_q[p] <= flight_q[p] - 1'b1;
      end
    end
  end

  // ==========================================================================
  // Grant shape
  // ==========================================================================

  a_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(arb_pair_grant_o))
  else $error("grant is not one-hot");

  a_grant_needs_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_any |-> axi_arb_ar_free_i)
  else $error("grant while the AR register is busy");

  a_issue_matches_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arb_axi_rd_o.valid == grant_any)
  else $error("issue valid differs from the grant");

  a_work_conserving :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (axi_arb_ar_free_i && (grantable != '0)) |-> grant_any)
  else $error("no grant while AR is free and pairs %b may be granted", grantable);

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_pair_rules
    for (genvar s = 0; s < RD_SRC_N; s++) begin : g_source_rules
      a_grant_needs_request :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        arb_pair_grant_o[p][s] |-> pair_arb_rd_req_i[p][s].valid)
      else $error("grant to pair %0d source %0d without a request", p, s);

      a_issue_fields :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        arb_pair_grant_o[p][s] |->
          (arb_axi_rd_o.pair == NUM_PAIRS'(1 << p)) &&
          (arb_axi_rd_o.offer[p].kind == AXI_KIND_W'(s)) &&
          (arb_axi_rd_o.offer[p].addr == pair_arb_rd_req_i[p][s].addr) &&
          (arb_axi_rd_o.offer[p].size == pair_arb_rd_req_i[p][s].size))
      else $error("issue fields differ from the request of pair %0d source %0d", p, s);
    end

    // Device load first, then the fill slots by class
    a_device_first :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (granted[p] && pair_arb_rd_req_i[p][RD_KIND_DEV].valid) |->
        arb_pair_grant_o[p][RD_KIND_DEV])
    else $error("pair %0d: fill granted ahead of its device load", p);

    a_class_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (arb_pair_grant_o[p][RD_KIND_FILL1] && pair_arb_rd_req_i[p][RD_KIND_FILL0].valid) |->
        (pair_arb_rd_req_i[p][RD_KIND_FILL1].cls < pair_arb_rd_req_i[p][RD_KIND_FILL0].cls))
    else $error("pair %0d: fill slot 1 granted ahead of a more urgent slot 0", p);

    a_run_only :
    assert property (@(posedge clk_i) disable iff (!rst_ni) granted[p] |-> pair_arb_run_i[p])
    else $error("grant to pair %0d, which is not in RUN", p);

    a_four_grant_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (grant_any && waiting[p] && !granted[p]) |-> (others_granted_q[p] < WAIT_BOUND))
    else $error("pair %0d waits past four grants", p);

    a_demoted_one_in_flight :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (granted[p] && demoted_i[p]) |-> (flight_q[p] == '0))
    else $error("demoted pair %0d granted with a read in flight", p);

    a_demoted_last :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (granted[p] && demoted_i[p]) |-> (waiting == '0))
    else $error("demoted pair %0d granted ahead of a waiting pair", p);

    a_done_in_flight :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_arb_rd_done_i[p] |-> (flight_q[p] != '0))
    else $error("read done for pair %0d with nothing in flight", p);

    a_unproven_one_in_flight :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (granted[p] && unproven_limit[p]) |-> (flight_q[p] == '0))
    else $error("failed unproven pair %0d granted a second read while another pair is proven", p);

    // The counter of the arbiter itself
    a_flight_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (granted[p] && !axi_arb_rd_done_i[p]) |-> (flight_i[p] < FLIGHT_MAX))
    else $error("pair %0d read counter overflows", p);

    a_flight_underflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (axi_arb_rd_done_i[p] && !granted[p]) |-> (flight_i[p] != '0))
    else $error("pair %0d read counter underflows", p);

    a_flight_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (MONITOR_W'(flight_i[p]) == flight_q[p]) && (flight_i[p] <= FLIGHT_MAX))
    else $error("pair %0d read counter %0d, %0d reads in flight", p, flight_i[p], flight_q[p]);

    c_wait_limit :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
      grant_any && granted[p] && (others_granted_q[p] == WAIT_BOUND));

    c_demoted_grant :
    cover property (@(posedge clk_i) disable iff (!rst_ni) granted[p] && demoted_i[p]);

    c_unproven_held :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
      requesting[p] && held[p] && !demoted_i[p]);
  end

endmodule

bind mln_fill_arbiter mln_fill_arbiter_checker #(
  .FLIGHT_W(FLIGHT_W)
) u_fill_arbiter_checker (
  .clk_i               (clk_i),
  .rst_ni              (rst_ni),
  .pair_arb_run_i      (pair_arb_run_i),
  .pair_arb_rd_req_i   (pair_arb_rd_req_i),
  .arb_pair_grant_o    (arb_pair_grant_o),
  .arb_axi_rd_o        (arb_axi_rd_o),
  .axi_arb_ar_free_i   (axi_arb_ar_free_i),
  .pair_arb_clear_i    (pair_arb_clear_i),
  .axi_arb_rd_done_i   (axi_arb_rd_done_i),
  .axi_arb_fill_clean_i(axi_arb_fill_clean_i),
  .axi_arb_fill_error_i(axi_arb_fill_error_i),
  .demoted_i           (demoted),
  .flight_i            (flight_q)
);

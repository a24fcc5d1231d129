// ============================================================================
// mln_pair_checker.sv : pair ports, lockstep skew and core contract
// ============================================================================

// The checker reads only the fields that each rule needs, and its properties
// sample the reset synchronously through disable iff.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module mln_pair_checker
  import mln_pkg::*;
#(
  parameter bit ROLLBACK_EN = 1'b0
) (
  input logic                          clk_i,
  input logic                          rst_ni,
  input mln_core_out_t [NUM_ROLES-1:0] core_pair_i,
  input mln_core_in_t  [NUM_ROLES-1:0] pair_core_o,
  input mln_rd_req_t   [ RD_SRC_N-1:0] pair_arb_rd_req_o,
  input mln_wr_req_t                   pair_axi_wr_req_o,
  input mln_pair_status_t              pair_regs_status_o,
  input logic                          ctrl_run,
  input logic                          ctrl_read_run,
  input logic                          ctrl_restore,
  input logic                          ctrl_fence,
  input logic                          cmp_mismatch,
  input logic                          cmp_block,
  input mln_retire_t                   cmp_retire,
  input logic                          cmp_data_verified
);

  // Properties are laid out by hand
  // verilog_format: off

  mln_core_out_t main_out;
  mln_core_in_t  main_in;
  mln_core_in_t  shadow_in;

  assign main_out  = core_pair_i[ROLE_MAIN];
  assign main_in   = pair_core_o[ROLE_MAIN];
  assign shadow_in = pair_core_o[ROLE_SHADOW];

  logic [1:0] since_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_reset_q <= '0;
    end else if (since_reset_q != 2'd2) begin
      since_reset_q <= since_reset_q + 1'b1;
    end
  end

  // ==========================================================================
  // Lockstep skew
  // ==========================================================================

  // The copy of the RUN flop that the read requests use
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ctrl_read_run == ctrl_run)
  else $error("copy of the RUN flop differs from RUN");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (since_reset_q == 2'd2) |-> shadow_in == $past(main_in, SKEW_CYCLES))
  else $error("shadow inputs differ from the main inputs two cycles back");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (since_reset_q != 2'd2) |-> !shadow_in.rst_n && !shadow_in.fetch_ready && !shadow_in.data_ready)
  else $error("shadow core released too early after the block reset");

  // ==========================================================================
  // Pair out of RUN
  // ==========================================================================

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    main_in.rst_n == ctrl_run)
  else $error("main core reset differs from the pair state");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !ctrl_run |-> !main_in.fetch_ready && !main_in.data_ready && !main_in.fetch_rsp.valid
        && !main_in.load_rsp.valid)
  else $error("main core port active while the pair is in reset");

  // Restore words reach the core only in RESTORE, and the final one is
  // followed by the release unless a software pair reset cuts it
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    main_in.restore.valid |-> ROLLBACK_EN && ctrl_restore && !main_in.rst_n)
  else $error("restore word outside RESTORE");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    main_in.restore.valid && main_in.restore.last |=> main_in.rst_n || ctrl_fence)
  else $error("main core not released in the cycle after the final restore word");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !ROLLBACK_EN |-> !main_in.irq_defer)
  else $error("interrupts deferred without rollback");

  for (genvar source = 0; source < RD_SRC_N; source++) begin : g_read
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      pair_arb_rd_req_o[source].valid |-> ctrl_run)
    else $error("read request %0d outside RUN", source);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      pair_arb_rd_req_o[source].valid |-> !cmp_block)
    else $error("read request %0d offered after a mismatch latched", source);
  end

  // A held or fenced pair writes nothing, and both its cores stay in reset
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pair_regs_status_o.state inside {PAIR_HELD, PAIR_FENCED}
        |-> !pair_axi_wr_req_o.valid && !main_in.rst_n && !shadow_in.rst_n)
  else $error("pair in %s writes or runs a core", pair_regs_status_o.state.name());

  // Ports close in the cycle of the mismatch and stay closed until RUN
  logic mismatch_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mismatch_seen_q <= 1'b0;
    end else if (!ctrl_run) begin
      mismatch_seen_q <= 1'b0;
    end else if (cmp_mismatch) begin
      mismatch_seen_q <= 1'b1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmp_mismatch || mismatch_seen_q |-> !main_in.fetch_ready && !main_in.data_ready)
  else $error("core port accepting after a mismatch");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (cmp_retire.valid || cmp_data_verified) |-> ctrl_run && !cmp_block)
  else $error("record committed or store verified after a mismatch");

  // ==========================================================================
  // Core contract on the main port
  // ==========================================================================

  logic data_accept;
  logic load_out_q;
  logic [1:0] open_records_q;

  assign data_accept = main_out.data_req.valid && main_in.data_ready;

  // A store and its final record go together
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    main_in.rst_n && main_out.data_req.valid && !main_out.data_req.load && !main_in.data_ready
        |-> !main_out.retire.valid)
  else $error("retire record while a store waits");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    main_in.rst_n && data_accept && !main_out.data_req.load
        |-> main_out.retire.valid && main_out.retire.last)
  else $error("store accepted without its final retire record");

  // Nothing retires or asks for data between a device load and its answer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_out_q <= 1'b0;
    end else if (!main_in.rst_n || main_in.load_rsp.valid) begin
      load_out_q <= 1'b0;
    end else if (data_accept && main_out.data_req.load) begin
      load_out_q <= 1'b1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    main_in.rst_n && load_out_q && !main_in.load_rsp.valid
        |-> !main_out.retire.valid && !main_out.data_req.valid)
  else $error("retire record or data request while a device load is unanswered");

  // At most four records per instruction, the final one marked last
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_records_q <= '0;
    end else if (!main_in.rst_n) begin
      open_records_q <= '0;
    end else if (main_out.retire.valid) begin
      open_records_q <= main_out.retire.last ? 2'd0 : open_records_q + 1'b1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    main_in.rst_n && main_out.retire.valid && (open_records_q == 2'd3) |-> main_out.retire.last)
  else $error("instruction with more than four retire records");

  // verilog_format: on

endmodule

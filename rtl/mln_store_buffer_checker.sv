// ============================================================================
// mln_store_buffer_checker.sv : store buffer order and release rules
// ============================================================================

// The checker reads only the fields that each rule needs, and its properties
// sample the reset synchronously through disable iff.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module mln_store_buffer_checker
  import mln_pkg::*;
#(
  parameter bit ROLLBACK_EN = 1'b0
) (
  input logic                         clk_i,
  input logic                         rst_ni,
  input logic                         ctrl_sb_run_i,
  input logic                         ctrl_sb_fence_i,
  input logic                         ctrl_sb_clear_i,
  input logic                         ctrl_sb_restore_i,
  input logic                         cmp_sb_block_i,
  input mln_data_req_t                core_sb_req_i,
  input logic                         sb_core_ready_o,
  input mln_load_rsp_t                sb_core_load_rsp_o,
  input logic                         cmp_sb_verify_i,
  input mln_wr_req_t                  sb_axi_wr_req_o,
  input logic                         axi_sb_wr_ready_i,
  input mln_wr_rsp_t                  axi_sb_wr_rsp_i,
  input mln_rd_req_t                  sb_arb_rd_req_o,
  input logic                         arb_sb_grant_i,
  input mln_sb_entry_t [SB_DEPTH-1:0] entry_q,
  input logic          [  SB_IDX_W:0] head_q,
  input logic          [  SB_IDX_W:0] issue_q,
  input logic          [  SB_IDX_W:0] verify_q,
  input logic          [  SB_IDX_W:0] tail_q,
  input logic                         load_busy_q,
  input logic                         store_done,
  input logic                         load_done,
  input mln_retire_t                  cmp_sb_retire_i,
  input logic                         replay_valid,
  input logic                         replay_pc_known,
  input logic          [    XLEN-1:0] replay_pc,
  input logic                         replay_restart_q,
  input logic                         replay_answered_q,
  input logic                         replay_hit,
  input logic                         replay_diverge,
  input logic                         sb_core_irq_defer_o,
  input logic          [         3:0] load_offset_q,
  input mln_size_e                    load_lane_size_q,
  input logic                         sb_ctrl_replay_fault_o,
  input mln_event_t                   sb_fcu_event_o
);

  // Properties are laid out by hand
  // verilog_format: off

  // ==========================================================================
  // Pointers and entry states
  // ==========================================================================

  logic [SB_IDX_W:0] issued;
  logic [SB_IDX_W:0] through_verify;
  logic [SB_IDX_W:0] count;

  assign issued         = issue_q - head_q;
  assign through_verify = verify_q - head_q;
  assign count          = tail_q - head_q;

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (count <= (SB_IDX_W + 1)'(SB_DEPTH)) && (through_verify <= count) && (issued <= through_verify))
  else $error("store buffer pointers out of order or count above %0d", SB_DEPTH);

  // Every entry's state follows from its place between the pointers
  mln_sb_state_e expected_state[SB_DEPTH];

  always_comb begin
    for (int unsigned index = 0; index < SB_DEPTH; index++) begin
      logic [SB_IDX_W:0] offset;
      offset = {1'b0, 3'(SB_IDX_W'(index) - head_q[SB_IDX_W-1:0])};
      if (offset >= count) begin
        expected_state[index] = SB_FREE;
      end else if (offset < issued) begin
        expected_state[index] = SB_ISSUED;
      end else if (offset < through_verify) begin
        expected_state[index] = SB_VERIFIED;
      end else begin
        expected_state[index] = SB_UNCOMPARED;
      end
    end
  end

  for (genvar index = 0; index < SB_DEPTH; index++) begin : g_entry
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_q[index].state == expected_state[index])
    else $error("entry %0d state disagrees with the pointers", index);

    // Verified only by a verify pulse, and unchanged from then until freed
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (entry_q[index].state == SB_VERIFIED) && ($past(entry_q[index].state) != SB_VERIFIED)
          |-> $past(cmp_sb_verify_i) && ($past(entry_q[index].state) == SB_UNCOMPARED))
    else $error("entry %0d verified without a clean compare", index);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ($past(entry_q[index].state) inside {SB_VERIFIED, SB_ISSUED})
          && (entry_q[index].state inside {SB_VERIFIED, SB_ISSUED})
          |-> $stable(entry_q[index].load) && $stable(entry_q[index].size)
              && $stable(entry_q[index].addr) && $stable(entry_q[index].data))
    else $error("entry %0d changed after it was verified", index);

    // A load leaves only from the head
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (entry_q[index].state == SB_ISSUED) && entry_q[index].load
          |-> (3'(index) == head_q[SB_IDX_W-1:0]) && load_busy_q)
    else $error("device load entry %0d issued away from the head", index);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_busy_q == ((issued != '0) && entry_q[head_q[SB_IDX_W-1:0]].load))
  else $error("device load flag disagrees with the issued entries");

  // ==========================================================================
  // Release
  // ==========================================================================

  logic [SB_IDX_W-1:0] issue_idx;

  assign issue_idx = issue_q[SB_IDX_W-1:0];

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sb_axi_wr_req_o.valid |-> (entry_q[issue_idx].state == SB_VERIFIED) && !entry_q[issue_idx].load)
  else $error("unverified store offered on the write port");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sb_axi_wr_req_o.valid && !axi_sb_wr_ready_i |=> sb_axi_wr_req_o.valid && $stable(sb_axi_wr_req_o))
  else $error("store withdrawn or changed before it was accepted");

  // The store request is registered too, so check it against the entry in
  // both ways
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (issue_q != verify_q) && !entry_q[issue_idx].load && !load_busy_q |-> sb_axi_wr_req_o.valid)
  else $error("verified store at the issue pointer not offered");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sb_axi_wr_req_o.valid |-> (sb_axi_wr_req_o.size == entry_q[issue_idx].size)
        && (sb_axi_wr_req_o.addr == entry_q[issue_idx].addr)
        && (sb_axi_wr_req_o.data == entry_q[issue_idx].data))
  else $error("store request differs from its entry");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sb_arb_rd_req_o.valid |-> ctrl_sb_run_i && !cmp_sb_block_i && (issue_q == head_q)
        && (entry_q[issue_idx].state == SB_VERIFIED) && entry_q[issue_idx].load)
  else $error("device load requested outside RUN, after a mismatch, unverified or ahead of a store");

  // The request is registered, so check it against the entry in both ways.
  // With rollback a held replay slot answers the load or holds it back.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ctrl_sb_run_i && !cmp_sb_block_i && (issue_q == head_q) && (issue_q != verify_q)
        && entry_q[issue_idx].load && !(ROLLBACK_EN && replay_valid) |-> sb_arb_rd_req_o.valid)
  else $error("verified device load at the head not requested");

  // Outside RUN a verified load at the head is dropped at once
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !ctrl_sb_run_i && !ctrl_sb_clear_i && (issue_q == head_q) && (issue_q != verify_q)
        && entry_q[issue_idx].load |=> (head_q == $past(head_q) + 1'b1) && (issue_q == head_q))
  else $error("verified device load left in the buffer outside RUN");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_done |-> !$isunknown(entry_q[head_q[SB_IDX_W-1:0]].size))
  else $error("device load answered with an unknown size");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_done |-> (load_offset_q == entry_q[head_q[SB_IDX_W-1:0]].addr[3:0])
        && (load_lane_size_q == entry_q[head_q[SB_IDX_W-1:0]].size))
  else $error("device load beat placed with another entry's offset or size");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sb_arb_rd_req_o.valid |-> (sb_arb_rd_req_o.addr == entry_q[issue_idx].addr)
        && (sb_arb_rd_req_o.size == entry_q[issue_idx].size))
  else $error("device load request differs from its entry");

  // Store order: each store leaves with a younger allocation number than the
  // store before it. Numbers wrap at 256, so only the forward distance counts.
  logic [7:0] alloc_number_q;
  logic [7:0] entry_number_q [SB_DEPTH];
  logic [7:0] last_issued_q;
  logic       issued_any_q;
  logic [7:0] issue_number;

  assign issue_number = entry_number_q[issue_idx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_number_q <= '0;
      last_issued_q  <= '0;
      issued_any_q   <= 1'b0;
    end else if (ctrl_sb_clear_i) begin
      issued_any_q <= 1'b0;
    end else begin
      if (core_sb_req_i.valid) begin
        alloc_number_q                            <= alloc_number_q + 1'b1;
        entry_number_q[tail_q[SB_IDX_W-1:0]] <= alloc_number_q;
      end
      if (sb_axi_wr_req_o.valid && axi_sb_wr_ready_i) begin
        last_issued_q <= issue_number;
        issued_any_q  <= 1'b1;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sb_axi_wr_req_o.valid && issued_any_q |-> (8'(issue_number - last_issued_q) != '0)
        && !(8'(issue_number - last_issued_q) >= 8'd128))
  else $error("store issued out of program order");

  // ==========================================================================
  // Inputs
  // ==========================================================================

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_sb_req_i.valid |-> sb_core_ready_o)
  else $error("entry allocated while the buffer is full");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(ctrl_sb_fence_i && (cmp_sb_verify_i || core_sb_req_i.valid)))
  else $error("verify or allocation in the fence cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ctrl_sb_clear_i |-> (count == '0))
  else $error("pair clear with stores still in the buffer");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_sb_wr_rsp_i.valid |-> store_done)
  else $error("write response with no store outstanding");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(store_done && load_done))
  else $error("write response and device load beat in one cycle");

  // A core presents no data request while its device load is unanswered, so
  // a load is always the youngest entry. Tests that break this contract on
  // purpose switch these two rules off by their labels.
  logic load_held;
  logic load_not_youngest;

  always_comb begin
    load_held         = 1'b0;
    load_not_youngest = 1'b0;
    for (int unsigned index = 0; index < SB_DEPTH; index++) begin
      if ((entry_q[index].state != SB_FREE) && entry_q[index].load) begin
        load_held = 1'b1;
        if (SB_IDX_W'(SB_IDX_W'(index) - head_q[SB_IDX_W-1:0]) != SB_IDX_W'(count - 1'b1)) begin
          load_not_youngest = 1'b1;
        end
      end
    end
  end

  a_request_behind_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_sb_req_i.valid |-> !load_held)
  else $error("data request accepted behind a device load");

  a_load_youngest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !load_not_youngest)
  else $error("device load entry is not the youngest");

  // ==========================================================================
  // Replay slot
  // ==========================================================================

  logic commit_final;

  assign commit_final = cmp_sb_retire_i.valid && cmp_sb_retire_i.last;

  // Freed only by its own instruction, a diverging load or the pair clear
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $past(replay_valid) && !replay_valid |-> $past(ctrl_sb_clear_i) || $past(replay_diverge)
        || ($past(commit_final) && (!$past(replay_pc_known) || ($past(cmp_sb_retire_i.pc) == $past(replay_pc)))))
  else $error("replay slot freed by another instruction");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sb_ctrl_replay_fault_o |-> ROLLBACK_EN && replay_restart_q && !replay_answered_q && commit_final)
  else $error("replay fault outside a restart");

  if (ROLLBACK_EN) begin : g_replay
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sb_arb_rd_req_o.valid |-> !replay_valid)
    else $error("device load requested while the replay slot holds a load");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      replay_hit || replay_diverge |-> ctrl_sb_run_i && !cmp_sb_block_i && (issue_q == head_q)
          && (issue_q != verify_q) && entry_q[issue_idx].load && !load_busy_q && replay_restart_q)
    else $error("replay slot checked against an entry that is not a verified load at the head");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      replay_hit |-> !arb_sb_grant_i)
    else $error("device load granted while the replay slot answers it");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      replay_restart_q |-> replay_valid)
    else $error("replay slot armed while empty");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      replay_answered_q |-> replay_restart_q)
    else $error("replay answer flag outside a restart");

    // The last device load read on AR is held until its instruction commits,
    // after a rollback only once the restarted load was answered, until a
    // restarted load that differs from it raises its event, or until the
    // pair clear. While it is held no device load is read, itself included.
    logic              load_issue;
    logic              commit_pc_known_q;
    logic [XLEN-1:0]   commit_next_pc_q;
    logic              held_q;
    logic [ADDR_W-1:0] held_addr_q;
    mln_size_e         held_size_q;
    logic              held_pc_known_q;
    logic [XLEN-1:0]   held_pc_q;
    logic              rolled_back_q;
    logic              answered_q;
    logic              first_seen_q;
    logic              first_differs_q;
    logic              own_commit;
    logic              diverged;
    logic              released;

    assign load_issue = sb_arb_rd_req_o.valid && arb_sb_grant_i;
    assign own_commit = commit_final && (!held_pc_known_q || (cmp_sb_retire_i.pc == held_pc_q))
        && (!rolled_back_q || answered_q || sb_core_load_rsp_o.valid);
    assign diverged   = sb_fcu_event_o.valid && (sb_fcu_event_o.kind == EVT_REPLAY_DIVERGE)
        && first_differs_q;
    assign released   = ctrl_sb_clear_i || own_commit || diverged;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        commit_pc_known_q <= 1'b0;
        commit_next_pc_q  <= '0;
      end else if (ctrl_sb_clear_i) begin
        commit_pc_known_q <= 1'b0;
      end else if (commit_final) begin
        commit_pc_known_q <= 1'b1;
        commit_next_pc_q  <= cmp_sb_retire_i.next_pc;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q          <= 1'b0;
        held_addr_q     <= '0;
        held_size_q     <= SIZE_1;
        held_pc_known_q <= 1'b0;
        held_pc_q       <= '0;
        rolled_back_q   <= 1'b0;
        answered_q      <= 1'b0;
        first_seen_q    <= 1'b0;
        first_differs_q <= 1'b0;
      end else if (load_issue) begin
        held_q          <= 1'b1;
        held_addr_q     <= sb_arb_rd_req_o.addr;
        held_size_q     <= sb_arb_rd_req_o.size;
        held_pc_known_q <= commit_pc_known_q;
        held_pc_q       <= commit_next_pc_q;
        rolled_back_q   <= 1'b0;
        answered_q      <= 1'b0;
        first_seen_q    <= 1'b0;
        first_differs_q <= 1'b0;
      end else begin
        if (released) begin
          held_q <= 1'b0;
        end
        if (ctrl_sb_restore_i) begin
          rolled_back_q   <= 1'b1;
          answered_q      <= 1'b0;
          first_seen_q    <= 1'b0;
          first_differs_q <= 1'b0;
        end else begin
          if (sb_core_load_rsp_o.valid) begin
            answered_q <= 1'b1;
          end
          if (core_sb_req_i.valid && core_sb_req_i.load && !first_seen_q) begin
            first_seen_q    <= 1'b1;
            first_differs_q <= (core_sb_req_i.addr != held_addr_q)
                || (core_sb_req_i.size != held_size_q);
          end
        end
      end
    end

    a_device_load_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_q && !released |-> !(load_issue && (sb_arb_rd_req_o.addr == held_addr_q)
          && (sb_arb_rd_req_o.size == held_size_q)))
    else $error("device load at %h read again on AR after a rollback", held_addr_q);

    a_device_load_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_q && !released |-> !sb_arb_rd_req_o.valid)
    else $error("device load requested while the issued load at %h is held", held_addr_q);
  end else begin : g_no_replay
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !sb_core_irq_defer_o && !replay_hit && !replay_diverge && !replay_restart_q)
    else $error("replay slot active without rollback");
  end

  // ==========================================================================
  // Events
  // ==========================================================================

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !sb_fcu_event_o.valid |-> (sb_fcu_event_o == '0))
  else $error("event fields set without an event");

  // verilog_format: on

endmodule

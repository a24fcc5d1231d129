// ============================================================================
// mln_replay_formal.sv : device load read once across rollbacks
// ============================================================================

module mln_replay_formal
  import mln_pkg::*;
(
  input logic          clk_i,
  input logic          rst_ni,
  input mln_cfg_t      cfg_i,
  input logic          ctrl_sb_run_i,
  input logic          ctrl_sb_fence_i,
  input logic          ctrl_sb_clear_i,
  input logic          ctrl_sb_restore_i,
  input logic          cmp_sb_block_i,
  input mln_data_req_t core_sb_req_i,
  input logic          cmp_sb_verify_i,
  input mln_retire_t   cmp_sb_retire_i,
  input logic          axi_sb_wr_ready_i,
  input mln_wr_rsp_t   axi_sb_wr_rsp_i,
  input logic          arb_sb_grant_i,
  input mln_rd_rsp_t   axi_sb_rd_rsp_i
);

  // ==========================================================================
  // Design
  // ==========================================================================

  logic          sb_ctrl_busy;
  logic          sb_ctrl_replay_fault;
  logic          sb_core_ready;
  mln_load_rsp_t sb_core_load_rsp;
  logic          sb_core_irq_defer;
  mln_wr_req_t   sb_axi_wr_req;
  mln_rd_req_t   sb_arb_rd_req;
  mln_event_t    sb_fcu_event;

  mln_store_buffer #(
    .ROLLBACK_EN(1'b1)
  ) u_store_buffer (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .cfg_i                 (cfg_i),
    .ctrl_sb_run_i         (ctrl_sb_run_i),
    .ctrl_sb_fence_i       (ctrl_sb_fence_i),
    .ctrl_sb_clear_i       (ctrl_sb_clear_i),
    .ctrl_sb_restore_i     (ctrl_sb_restore_i),
    .cmp_sb_block_i        (cmp_sb_block_i),
    .sb_ctrl_busy_o        (sb_ctrl_busy),
    .sb_ctrl_replay_fault_o(sb_ctrl_replay_fault),
    .core_sb_req_i         (core_sb_req_i),
    .sb_core_ready_o       (sb_core_ready),
    .sb_core_load_rsp_o    (sb_core_load_rsp),
    .sb_core_irq_defer_o   (sb_core_irq_defer),
    .cmp_sb_verify_i       (cmp_sb_verify_i),
    .cmp_sb_retire_i       (cmp_sb_retire_i),
    .sb_axi_wr_req_o       (sb_axi_wr_req),
    .axi_sb_wr_ready_i     (axi_sb_wr_ready_i),
    .axi_sb_wr_rsp_i       (axi_sb_wr_rsp_i),
    .sb_arb_rd_req_o       (sb_arb_rd_req),
    .arb_sb_grant_i        (arb_sb_grant_i),
    .axi_sb_rd_rsp_i       (axi_sb_rd_rsp_i),
    .sb_fcu_event_o        (sb_fcu_event)
  );

  // ==========================================================================
  // Port events
  // ==========================================================================

  logic load_request;
  logic load_issue;
  logic load_answer;
  logic commit_final;
  logic store_issue;
  logic diverge_event;

  assign load_request  = core_sb_req_i.valid && core_sb_req_i.load;
  assign load_issue    = sb_arb_rd_req.valid && arb_sb_grant_i;
  assign load_answer   = axi_sb_rd_rsp_i.valid && (axi_sb_rd_rsp_i.kind == AXI_KIND_W'(RD_KIND_DEV));
  assign commit_final  = cmp_sb_retire_i.valid && cmp_sb_retire_i.last;
  assign store_issue   = sb_axi_wr_req.valid && axi_sb_wr_ready_i;
  assign diverge_event = sb_fcu_event.valid && (sb_fcu_event.kind == EVT_REPLAY_DIVERGE);

  // ==========================================================================
  // Environment
  // ==========================================================================

  // Pair states as the pair controller drives them: RUN is entered only from
  // RESTORE, left only with a fence, and the drain ends before a restore or
  // a pair clear. The core keeps its rules of one device load at a time, and
  // the L2 answers only what was issued.
  logic       started_q = 1'b0;
  logic       run_q;
  logic       restore_q;
  logic       load_open_q;
  logic       read_out_q;
  logic [3:0] stores_out_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q        <= 1'b0;
      restore_q    <= 1'b0;
      load_open_q  <= 1'b0;
      read_out_q   <= 1'b0;
      stores_out_q <= '0;
    end else begin
      run_q     <= ctrl_sb_run_i;
      restore_q <= ctrl_sb_restore_i;

      if (!ctrl_sb_run_i) begin
        load_open_q <= 1'b0;
      end else if (load_request) begin
        load_open_q <= 1'b1;
      end else if (sb_core_load_rsp.valid) begin
        load_open_q <= 1'b0;
      end

      if (load_issue) begin
        read_out_q <= 1'b1;
      end else if (load_answer) begin
        read_out_q <= 1'b0;
      end

      stores_out_q <= stores_out_q + 4'(store_issue) - 4'(axi_sb_wr_rsp_i.valid);
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end

    if (ctrl_sb_run_i && !run_q) begin
      assume (restore_q);
    end
    if (!ctrl_sb_run_i && run_q) begin
      assume (ctrl_sb_fence_i);
    end
    if (ctrl_sb_fence_i || ctrl_sb_clear_i || ctrl_sb_restore_i) begin
      assume (!ctrl_sb_run_i);
    end
    if (ctrl_sb_restore_i) begin
      assume (!sb_ctrl_busy && !ctrl_sb_fence_i && !ctrl_sb_clear_i);
    end
    if (ctrl_sb_clear_i) begin
      assume (!sb_ctrl_busy);
    end

    // The next request can be taken in the cycle of the load response
    if (core_sb_req_i.valid) begin
      assume (sb_core_ready && ctrl_sb_run_i && (!load_open_q || sb_core_load_rsp.valid));
    end
    if (cmp_sb_verify_i || cmp_sb_retire_i.valid) begin
      assume (ctrl_sb_run_i);
    end

    if (load_answer) begin
      assume (read_out_q);
    end
    if (axi_sb_wr_rsp_i.valid) begin
      assume (stores_out_q != '0);
    end
  end

  // ==========================================================================
  // Issued load
  // ==========================================================================

  // The last device load issued on AR, with the PC of its instruction, which
  // is the next PC of the last instruction committed before the issue. Its
  // instruction commits with a final record at that PC, or with any final
  // record when no instruction had committed since the pair clear. After a
  // rollback that commit counts only once the restarted load was answered.
  logic                  commit_pc_known_q;
  logic       [XLEN-1:0] commit_next_pc_q;
  logic                  held_q;
  logic       [ADDR_W-1:0] held_addr_q;
  mln_size_e             held_size_q;
  logic                  held_pc_known_q;
  logic       [XLEN-1:0] held_pc_q;
  logic                  rolled_back_q;
  logic                  answered_q;
  logic                  first_seen_q;
  logic                  first_differs_q;

  logic                  answered;
  logic                  same_load;
  logic                  own_commit;
  logic                  diverged;
  logic                  released;

  assign answered   = answered_q || sb_core_load_rsp.valid;
  assign same_load  = (sb_arb_rd_req.addr == held_addr_q) && (sb_arb_rd_req.size == held_size_q);
  assign own_commit = commit_final && (!held_pc_known_q || (cmp_sb_retire_i.pc == held_pc_q))
      && (!rolled_back_q || answered);
  assign diverged   = diverge_event && first_differs_q;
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
      held_addr_q     <= sb_arb_rd_req.addr;
      held_size_q     <= sb_arb_rd_req.size;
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

      // The first device load after each restore is the restarted one
      if (ctrl_sb_restore_i) begin
        rolled_back_q   <= 1'b1;
        answered_q      <= 1'b0;
        first_seen_q    <= 1'b0;
        first_differs_q <= 1'b0;
      end else begin
        if (sb_core_load_rsp.valid) begin
          answered_q <= 1'b1;
        end
        if (load_request && !first_seen_q) begin
          first_seen_q    <= 1'b1;
          first_differs_q <= (core_sb_req_i.addr != held_addr_q) || (core_sb_req_i.size != held_size_q);
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (rst_ni && held_q && !released) begin
      // The held load is never read a second time on AR
      assert (!(load_issue && same_load));

      // Nor is any other device load read before the held one is released
      assert (!sb_arb_rd_req.valid);
    end
  end

  // Reached traces, so the rule is not met only by a load that never comes
  // back: the slot answers after a rollback, after a second rollback, its
  // load commits, and a restarted load diverges. The last cover takes a
  // request in the cycle of a load response.
  logic [1:0] restores_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restores_q <= '0;
    end else if (load_issue) begin
      restores_q <= '0;
    end else if (ctrl_sb_restore_i && !restore_q && (restores_q != '1)) begin
      restores_q <= restores_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover (held_q && rolled_back_q && sb_core_load_rsp.valid);
      cover (held_q && (restores_q == 2'd2) && sb_core_load_rsp.valid);
      cover (held_q && rolled_back_q && own_commit);
      cover (held_q && diverged && load_issue);
      cover (core_sb_req_i.valid && sb_core_load_rsp.valid);
    end
  end

  // ==========================================================================
  // Inductive strengthening
  // ==========================================================================

  logic              holding;
  logic [SB_IDX_W:0] count;
  logic [SB_IDX_W:0] issued;
  logic [SB_IDX_W:0] through_verify;
  logic              load_entry;

  assign holding        = held_q && !diverged;
  assign count          = u_store_buffer.tail_q - u_store_buffer.head_q;
  assign issued         = u_store_buffer.issue_ptr - u_store_buffer.head_q;
  assign through_verify = u_store_buffer.verify_q - u_store_buffer.head_q;

  always_comb begin
    load_entry = 1'b0;
    for (int unsigned index = 0; index < SB_DEPTH; index++) begin
      if ((u_store_buffer.entry_q[index].state != SB_FREE) && u_store_buffer.entry_q[index].load) begin
        load_entry = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      // Pointers in order, states where the pointers put them, and a load
      // always the youngest entry
      assert (count <= SB_DEPTH);
      assert (through_verify <= count);
      assert (issued <= through_verify);
      assert (u_store_buffer.load_busy_q
              == ((issued != '0) && u_store_buffer.entry_q[u_store_buffer.head_q[SB_IDX_W-1:0]].load));
      if (u_store_buffer.load_busy_q) begin
        assert (issued == 1);
      end
      for (int unsigned index = 0; index < SB_DEPTH; index++) begin
        logic [SB_IDX_W:0] offset;
        offset = {1'b0, SB_IDX_W'(SB_IDX_W'(index) - u_store_buffer.head_q[SB_IDX_W-1:0])};
        if ((offset < count) && u_store_buffer.entry_q[index].load) begin
          assert (offset == count - 1);
          if (offset < issued) begin
            assert ((offset == '0) && u_store_buffer.load_busy_q);
          end
        end
        if (offset >= count) begin
          assert (u_store_buffer.entry_q[index].state == SB_FREE);
        end else if (offset < issued) begin
          assert (u_store_buffer.entry_q[index].state == SB_ISSUED);
        end else if (offset < through_verify) begin
          assert (u_store_buffer.entry_q[index].state == SB_VERIFIED);
        end else begin
          assert (u_store_buffer.entry_q[index].state == SB_UNCOMPARED);
        end
      end
      if (load_entry && ctrl_sb_run_i) begin
        assert (load_open_q);
      end
      if (held_q && rolled_back_q && !answered && first_seen_q && ctrl_sb_run_i) begin
        assert (load_entry);
      end
      for (int unsigned index = 0; index < SB_DEPTH; index++) begin
        if ((u_store_buffer.entry_q[index].state != SB_FREE) && u_store_buffer.entry_q[index].load) begin
          if (u_store_buffer.entry_q[index].state != SB_UNCOMPARED) begin
            assert (u_store_buffer.load_addr_q == u_store_buffer.entry_q[index].addr);
            assert (u_store_buffer.load_size_q == u_store_buffer.entry_q[index].size);
          end
          if (held_q && rolled_back_q && !answered) begin
            assert (first_seen_q);
            assert (first_differs_q == ((u_store_buffer.entry_q[index].addr != held_addr_q)
                                        || (u_store_buffer.entry_q[index].size != held_size_q)));
          end
        end
      end
      if (!run_q) begin
        assert (!load_open_q);
      end
      assert (32'(stores_out_q) == 32'(issued) - 32'(u_store_buffer.load_busy_q));

      assert (u_store_buffer.last_pc_known_q == commit_pc_known_q);
      if (commit_pc_known_q) begin
        assert (u_store_buffer.last_next_pc_q == commit_next_pc_q);
      end
      assert (u_store_buffer.load_busy_q == read_out_q);
      if (read_out_q && held_q) begin
        assert (!rolled_back_q);
      end
      assert (u_store_buffer.replay_q.valid == holding);
      if (u_store_buffer.replay_restart_q || u_store_buffer.replay_answered_q) begin
        assert (holding);
      end
      if (holding) begin
        assert (u_store_buffer.replay_q.addr == held_addr_q);
        assert (u_store_buffer.replay_q.size == held_size_q);
        assert (u_store_buffer.replay_q.pc_known == held_pc_known_q);
        if (held_pc_known_q) begin
          assert (u_store_buffer.replay_q.pc == held_pc_q);
        end
        assert (u_store_buffer.replay_restart_q == rolled_back_q);
        if (rolled_back_q) begin
          assert (u_store_buffer.replay_answered_q == answered);
        end
      end
    end
  end

endmodule

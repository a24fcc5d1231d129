// ============================================================================
// mln_store_buffer_props.sv : store buffer properties for the proof
// ============================================================================

module mln_store_buffer_props
  import mln_pkg::*;
#(
  parameter bit ROLLBACK_EN = 1'b0
) (
  input logic                         clk_i,
  input logic                         rst_ni,
  input logic                         ctrl_sb_run_i,
  input logic                         ctrl_sb_clear_i,
  input logic                         cmp_sb_block_i,
  input mln_data_req_t                core_sb_req_i,
  input logic                         cmp_sb_verify_i,
  input mln_wr_req_t                  sb_axi_wr_req_o,
  input mln_rd_req_t                  sb_arb_rd_req_o,
  input mln_sb_entry_t [SB_DEPTH-1:0] entry_q,
  input logic          [  SB_IDX_W:0] head_q,
  input logic          [  SB_IDX_W:0] issue_q,
  input logic          [  SB_IDX_W:0] verify_q,
  input logic          [  SB_IDX_W:0] tail_q,
  input logic                         load_busy_q,
  input logic                         replay_valid,
  input logic                         replay_restart_q,
  input logic                         replay_answered_q,
  input logic                         replay_hit,
  input logic                         sb_core_irq_defer_o
);

  // ==========================================================================
  // Core contract
  // ==========================================================================

  // A core presents no data request while its device load is unanswered
  logic load_held;

  always_comb begin
    load_held = 1'b0;
    for (int unsigned index = 0; index < SB_DEPTH; index++) begin
      if ((entry_q[index].state != SB_FREE) && entry_q[index].load) begin
        load_held = 1'b1;
      end
    end
    if (core_sb_req_i.valid) begin
      assume (!load_held);
    end
  end

  // ==========================================================================
  // Previous cycle
  // ==========================================================================

  logic                         past_valid_q = 1'b0;
  logic                         verify_q_prev;
  mln_sb_entry_t [SB_DEPTH-1:0] entry_prev;
  logic                         load_left_prev;
  logic          [  SB_IDX_W:0] head_prev;

  always_ff @(posedge clk_i) begin
    past_valid_q <= rst_ni;
    verify_q_prev <= cmp_sb_verify_i;
    entry_prev <= entry_q;
    load_left_prev <= rst_ni && !ctrl_sb_run_i && !ctrl_sb_clear_i && (issue_q == head_q)
        && (issue_q != verify_q) && entry_q[issue_q[SB_IDX_W-1:0]].load;
    head_prev <= head_q;
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic        [  SB_IDX_W:0] count;
  logic        [  SB_IDX_W:0] issued;
  logic        [  SB_IDX_W:0] through_verify;
  logic        [SB_IDX_W-1:0] issue_idx;
  int unsigned                newly_verified;

  assign count          = tail_q - head_q;
  assign issued         = issue_q - head_q;
  assign through_verify = verify_q - head_q;
  assign issue_idx      = issue_q[SB_IDX_W-1:0];

  always_comb begin
    if (rst_ni) begin
      // No unverified store is offered on the write port
      if (sb_axi_wr_req_o.valid) begin
        assert ((entry_q[issue_idx].state == SB_VERIFIED) && !entry_q[issue_idx].load);
      end

      // The offer comes from flops, so check it against the entries in both
      // ways: every verified store at the issue pointer is offered while no
      // load is out, with the entry's own size, address and data
      assert (sb_axi_wr_req_o.valid
              == ((issued != through_verify) && !entry_q[issue_idx].load && !load_busy_q));
      if (sb_axi_wr_req_o.valid) begin
        assert ((sb_axi_wr_req_o.size == entry_q[issue_idx].size)
                && (sb_axi_wr_req_o.addr == entry_q[issue_idx].addr)
                && (sb_axi_wr_req_o.data == entry_q[issue_idx].data));
      end

      // A device load is requested only in RUN, and never once a mismatch
      // has latched
      if (sb_arb_rd_req_o.valid) begin
        assert (ctrl_sb_run_i && !cmp_sb_block_i);
      end

      // Pointers in order, and every state where the pointers put it
      assert (count <= SB_DEPTH);
      assert (through_verify <= count);
      assert (issued <= through_verify);
      // A device load is out exactly when the one issued entry is a load
      assert (load_busy_q == ((issued != '0) && entry_q[head_q[SB_IDX_W-1:0]].load));
      if (load_busy_q) begin
        assert (issued == 1);
      end

      for (int unsigned index = 0; index < SB_DEPTH; index++) begin
        logic [SB_IDX_W:0] offset;
        offset = {1'b0, SB_IDX_W'(SB_IDX_W'(index) - head_q[SB_IDX_W-1:0])};

        // A load is always the youngest entry, and leaves only from the head
        if ((offset < count) && entry_q[index].load) begin
          assert (offset == count - 1);
          if (offset < issued) begin
            assert ((offset == '0) && load_busy_q);
          end
        end

        if (offset >= count) begin
          assert (entry_q[index].state == SB_FREE);
        end else if (offset < issued) begin
          assert (entry_q[index].state == SB_ISSUED);
        end else if (offset < through_verify) begin
          assert (entry_q[index].state == SB_VERIFIED);
        end else begin
          assert (entry_q[index].state == SB_UNCOMPARED);
        end
      end
    end

    // An entry becomes verified only by a verify pulse, one entry a pulse,
    // and a verified entry keeps its payload until it is freed
    newly_verified = 0;
    if (past_valid_q && rst_ni) begin
      // Outside RUN a verified load at the head is dropped in one cycle
      if (load_left_prev) begin
        assert (head_q == head_prev + 1'b1);
      end

      for (int unsigned index = 0; index < SB_DEPTH; index++) begin
        if ((entry_q[index].state == SB_VERIFIED) && (entry_prev[index].state != SB_VERIFIED)) begin
          assert (verify_q_prev);
          assert (entry_prev[index].state == SB_UNCOMPARED);
          newly_verified++;
        end
        if ((entry_prev[index].state inside {SB_VERIFIED, SB_ISSUED})
            && (entry_q[index].state inside {SB_VERIFIED, SB_ISSUED})) begin
          assert ((entry_q[index].load == entry_prev[index].load)
                  && (entry_q[index].size == entry_prev[index].size)
                  && (entry_q[index].addr == entry_prev[index].addr)
                  && (entry_q[index].data == entry_prev[index].data));
        end
      end
      assert (newly_verified <= 1);
    end
  end

  // ==========================================================================
  // Replay slot
  // ==========================================================================

  always_comb begin
    if (rst_ni) begin
      // A restart arms only a held slot, and the answer comes after the arm
      if (replay_answered_q) begin
        assert (replay_restart_q);
      end
      if (replay_restart_q) begin
        assert (ROLLBACK_EN && replay_valid);
      end
      if (sb_core_irq_defer_o) begin
        assert (ROLLBACK_EN);
      end

      // No bus read while the slot holds a load, and none for a load that
      // the slot answers
      if (ROLLBACK_EN && sb_arb_rd_req_o.valid) begin
        assert (!replay_valid);
      end
      if (replay_hit) begin
        assert (ROLLBACK_EN && !sb_arb_rd_req_o.valid && !load_busy_q);
      end
    end
  end

endmodule

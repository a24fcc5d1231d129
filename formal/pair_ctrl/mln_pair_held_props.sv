// ============================================================================
// mln_pair_held_props.sv : store buffer lemmas for the held pair proof
// ============================================================================

// Bound into the store buffer. The pointers stay in order, and a device load
// requested or out sits alone at the head, so an empty buffer offers nothing.
module mln_pair_held_sb_props
  import mln_pkg::*;
(
  input logic                         clk_i,
  input logic                         rst_ni,
  input mln_sb_entry_t [SB_DEPTH-1:0] entry_q,
  input logic          [  SB_IDX_W:0] head_q,
  input logic          [  SB_IDX_W:0] issue_q,
  input logic          [  SB_IDX_W:0] verify_q,
  input logic          [  SB_IDX_W:0] tail_q,
  input logic                         load_busy_q,
  input logic                         load_request_q,
  input logic                         load_offer_q,
  input logic                         store_ok_q
);

  logic [SB_IDX_W:0] count;
  logic [SB_IDX_W:0] issued;
  logic [SB_IDX_W:0] through_verify;

  assign count          = tail_q - head_q;
  assign issued         = issue_q - head_q;
  assign through_verify = verify_q - head_q;

  always_comb begin
    if (rst_ni) begin
      assert (count <= SB_DEPTH);
      assert (through_verify <= count);
      assert (issued <= through_verify);
      // The request flop stays set in the cycle after its grant, which the
      // busy flag masks
      if (load_request_q && !load_busy_q) begin
        assert ((issued == '0) && (through_verify != '0) && entry_q[issue_q[SB_IDX_W-1:0]].load);
      end
      if (load_offer_q) begin
        assert (load_request_q);
      end
      assert (store_ok_q
              == ((issued != through_verify) && !entry_q[issue_q[SB_IDX_W-1:0]].load && !load_busy_q));
      if (load_busy_q) begin
        assert ((issued == 1) && entry_q[head_q[SB_IDX_W-1:0]].load);
      end
    end
  end

endmodule

// Bound into the pair. The buffer is empty in every state but RUN and DRAIN.
module mln_pair_held_props
  import mln_pkg::*;
(
  input logic             rst_ni,
  input mln_pair_status_t pair_regs_status_o,
  input logic             sb_ctrl_busy
);

  always_comb begin
    if (rst_ni && !(pair_regs_status_o.state inside {PAIR_RUN, PAIR_DRAIN})) begin
      assert (!sb_ctrl_busy);
    end
  end

endmodule

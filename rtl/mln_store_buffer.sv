// ============================================================================
// mln_store_buffer.sv : verified store buffer and device loads
// ============================================================================

module mln_store_buffer
  import mln_pkg::*;
#(
  parameter bit ROLLBACK_EN = 1'b0
) (
  input logic clk_i,
  input logic rst_ni,

  // Only the device region is used here
  /* verilator lint_off UNUSEDSIGNAL */
  input mln_cfg_t cfg_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // Pair control
  input  logic ctrl_sb_run_i,
  input  logic ctrl_sb_fence_i,
  input  logic ctrl_sb_clear_i,
  input  logic ctrl_sb_restore_i,
  input  logic cmp_sb_block_i,
  output logic sb_ctrl_busy_o,
  output logic sb_ctrl_replay_fault_o,

  // Main core data port, valid only in the cycle the request is accepted
  input  mln_data_req_t core_sb_req_i,
  output logic          sb_core_ready_o,
  output mln_load_rsp_t sb_core_load_rsp_o,
  output logic          sb_core_irq_defer_o,

  // Comparator; of the records only PC, next PC and the flags are used
  input logic        cmp_sb_verify_i,
  /* verilator lint_off UNUSEDSIGNAL */
  input mln_retire_t cmp_sb_retire_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // Store stream
  output mln_wr_req_t sb_axi_wr_req_o,
  input  logic        axi_sb_wr_ready_i,
  input  mln_wr_rsp_t axi_sb_wr_rsp_i,

  // Device load read; the beat is single, so its last flag is not needed
  output mln_rd_req_t sb_arb_rd_req_o,
  input  logic        arb_sb_grant_i,
  /* verilator lint_off UNUSEDSIGNAL */
  input  mln_rd_rsp_t axi_sb_rd_rsp_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // Store and load errors
  output mln_event_t sb_fcu_event_o
);

  // ==========================================================================
  // Pointers
  // ==========================================================================

  // Entries stay in program order. From the head come the issued entries,
  // then the verified ones from the issue pointer, then the uncompared ones
  // from the verify pointer up to the tail.
  localparam int unsigned SB_PTR_W = SB_IDX_W + 1;

  mln_sb_entry_t [SB_DEPTH-1:0] entry_q;

  logic          [SB_PTR_W-1:0] head_q;
  logic          [SB_PTR_W-1:0] issue_base_q;
  logic          [SB_PTR_W-1:0] issue_ptr;
  logic          [SB_PTR_W-1:0] verify_q;
  logic          [SB_PTR_W-1:0] tail_q;
  logic                         load_busy_q;
  logic                         store_ok_q;
  logic                         load_request_q;
  logic                         load_offer_q;
  mln_size_e                    load_size_q;
  logic          [ADDR_W-1:0]   load_addr_q;

  logic          [SB_IDX_W-1:0] head_idx;
  logic          [SB_IDX_W-1:0] issue_idx;
  logic          [SB_IDX_W-1:0] verify_idx;
  logic          [SB_IDX_W-1:0] tail_idx;
  logic          [SB_PTR_W-1:0] count;

  assign head_idx   = head_q[SB_IDX_W-1:0];
  assign issue_ptr  = issue_base_q + SB_PTR_W'(load_busy_q);
  assign issue_idx  = issue_ptr[SB_IDX_W-1:0];
  assign verify_idx = verify_q[SB_IDX_W-1:0];
  assign tail_idx   = tail_q[SB_IDX_W-1:0];
  assign count      = tail_q - head_q;

  // Each side reads only some fields of its entry
  /* verilator lint_off UNUSEDSIGNAL */
  mln_sb_entry_t head_entry;
  mln_sb_entry_t issue_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  assign head_entry  = entry_q[head_idx];
  assign issue_entry = entry_q[issue_idx];

  // ==========================================================================
  // Replay slot state
  // ==========================================================================

  // The slot keeps the last issued device load with its answer until the
  // load's own instruction commits. Only the rollback build reads it back.
  typedef struct packed {
    logic              valid;
    logic              pc_known;
    logic [XLEN-1:0]   pc;
    mln_size_e         size;
    logic [ADDR_W-1:0] addr;
    logic              error;
    logic [XLEN-1:0]   data;
  } mln_replay_slot_t;

  mln_replay_slot_t replay_q;
  logic             replay_restart_q;
  logic             replay_answered_q;
  logic             replay_diverged_q;

  // ==========================================================================
  // Handshakes of this cycle
  // ==========================================================================

  logic allocate;
  logic verify;
  logic has_verified;
  logic store_valid;
  logic store_issue;
  logic load_ready;
  logic load_valid;
  logic load_issue;
  logic load_drop;
  logic replay_match;
  logic replay_check;
  logic replay_hit;
  logic replay_diverge;
  logic store_done;
  logic load_done;
  logic base_step;

  assign allocate = core_sb_req_i.valid;
  assign verify = cmp_sb_verify_i && (verify_q != tail_q);
  assign has_verified = issue_ptr != verify_q;

  // Stores wait while a device load is out, so a store that a faulty core
  // presents behind a load can neither pass it nor answer into its entry.
  // The flop below holds this for the cycle.
  assign store_valid = store_ok_q;
  assign store_issue = store_valid && axi_sb_wr_ready_i;

  // The request flops leave out the grant, which arrives late, and the busy
  // flag masks them in the cycle after it
  assign load_ready = load_request_q && ctrl_sb_run_i && !cmp_sb_block_i && !load_busy_q;
  assign load_valid = load_offer_q && ctrl_sb_run_i && !cmp_sb_block_i && !load_busy_q;
  assign load_issue = load_valid && arb_sb_grant_i;

  // After a restart the first device load is checked against the slot. The
  // same address and size take the slot's answer with no bus read. Any other
  // load frees the slot and issues from the next cycle.
  assign replay_match   = (load_addr_q == replay_q.addr) && (load_size_q == replay_q.size);
  assign replay_check   = ROLLBACK_EN && load_ready && replay_q.valid && replay_restart_q
      && !replay_answered_q;
  assign replay_hit     = replay_check && replay_match;
  assign replay_diverge = replay_check && !replay_match;

  // A verified load may only leave in RUN. Outside RUN it is dropped once it
  // reaches the head, which frees the stores behind it, so a drain never
  // waits on a load whatever its place in the buffer.
  assign load_drop = !ctrl_sb_run_i && (issue_ptr == head_q) && has_verified && issue_entry.load;

  assign store_done = axi_sb_wr_rsp_i.valid && (head_q != issue_ptr) && !head_entry.load;
  assign load_done  = axi_sb_rd_rsp_i.valid && (axi_sb_rd_rsp_i.kind == AXI_KIND_W'(RD_KIND_DEV))
      && load_busy_q;

  // ==========================================================================
  // Entries and pointers
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q      <= '0;
      verify_q    <= '0;
      tail_q      <= '0;
      load_busy_q <= 1'b0;
      entry_q     <= '0;
    end else if (ctrl_sb_clear_i) begin
      head_q      <= '0;
      verify_q    <= '0;
      tail_q      <= '0;
      load_busy_q <= 1'b0;
      for (int unsigned i = 0; i < SB_DEPTH; i++) begin
        entry_q[i].state <= SB_FREE;
      end
    end else begin
      // Allocate
      if (allocate) begin
        entry_q[tail_idx].state <= SB_UNCOMPARED;
        entry_q[tail_idx].load  <= core_sb_req_i.load;
        entry_q[tail_idx].size  <= core_sb_req_i.size;
        entry_q[tail_idx].addr  <= core_sb_req_i.addr;
        entry_q[tail_idx].data  <= core_sb_req_i.wdata;
        tail_q                  <= tail_q + 1'b1;
      end

      // Verify
      if (verify) begin
        entry_q[verify_idx].state <= SB_VERIFIED;
        verify_q                  <= verify_q + 1'b1;
      end

      // Issue
      if (store_issue || load_issue) begin
        entry_q[issue_idx].state <= SB_ISSUED;
      end

      if (load_issue) begin
        load_busy_q <= 1'b1;
      end else if (load_done) begin
        load_busy_q <= 1'b0;
      end

      // Free
      if (store_done || load_done) begin
        entry_q[head_idx].state <= SB_FREE;
        head_q                  <= head_q + 1'b1;
      end

      // Drop a load at the head, or answer it from the replay slot
      if (load_drop || replay_hit) begin
        entry_q[head_idx].state <= SB_FREE;
        head_q                  <= head_q + 1'b1;
      end

      // Fence
      if (ctrl_sb_fence_i) begin
        for (int unsigned i = 0; i < SB_DEPTH; i++) begin
          if (entry_q[i].state == SB_UNCOMPARED) begin
            entry_q[i].state <= SB_FREE;
          end
        end
        tail_q <= verify_q;
      end
    end
  end

  // The issue pointer is kept without the device load on the bus, which the
  // busy flag adds back. The grant then sets only the busy flag, and the
  // pointer moves past the load when its beat arrives. A store, a drop and a
  // slot answer never meet a load beat.
  assign base_step = store_issue || load_drop || replay_hit || load_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_base_q <= '0;
    end else if (ctrl_sb_clear_i) begin
      issue_base_q <= '0;
    end else if (base_step) begin
      issue_base_q <= issue_base_q + 1'b1;
    end
  end

  assign sb_core_ready_o = count != SB_PTR_W'(SB_DEPTH);
  assign sb_ctrl_busy_o  = count != '0;

  // ==========================================================================
  // Store stream
  // ==========================================================================

  // The write request leaves from flops. They hold the entries at the issue
  // base and one past it, and whether the entry at the base of the next
  // cycle is a verified store, for a step of the base and for none. The step
  // comes late from the W ready, so it only selects the flag and is
  // registered apart to pick the entry. A store is offered only with no load
  // out, when the issue pointer is the base, and a load out sits at the base
  // itself, so it needs no term here. The entry copies need no bypass of the
  // allocation, because an entry is verified one cycle after it is written
  // at the earliest.
  localparam int unsigned STEP_COPIES = 4;

  typedef struct packed {
    mln_size_e         size;
    logic [ADDR_W-1:0] addr;
    logic [XLEN-1:0]   data;
  } mln_sb_store_t;

  localparam int unsigned STORE_W    = $bits(mln_sb_store_t);
  localparam int unsigned STEP_SHARE = (STORE_W + STEP_COPIES - 1) / STEP_COPIES;

  logic          [   SB_IDX_W-1:0] base_idx;
  logic          [   SB_IDX_W-1:0] after_base_idx;
  logic          [   SB_PTR_W-1:0] verify_next;
  /* verilator lint_off UNUSEDSIGNAL */
  mln_sb_entry_t                   base_entry;
  mln_sb_entry_t                   after_base_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            store_ok_stay;
  logic                            store_ok_step;
  mln_sb_store_t                   store_base_q;
  mln_sb_store_t                   store_after_q;
  logic          [STEP_COPIES-1:0] store_step_q;
  mln_sb_store_t                   store;

  assign base_idx         = issue_base_q[SB_IDX_W-1:0];
  assign after_base_idx   = base_idx + 1'b1;
  assign verify_next      = verify_q + SB_PTR_W'(verify);
  assign base_entry       = entry_q[base_idx];
  assign after_base_entry = entry_q[after_base_idx];

  assign store_ok_stay = (issue_base_q != verify_next) && !base_entry.load;
  assign store_ok_step = (issue_base_q + 1'b1 != verify_next) && !after_base_entry.load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_ok_q <= 1'b0;
    end else if (ctrl_sb_clear_i) begin
      store_ok_q <= 1'b0;
    end else begin
      store_ok_q <= base_step ? store_ok_step : store_ok_stay;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_base_q  <= '0;
      store_after_q <= '0;
      store_step_q  <= '0;
    end else begin
      store_base_q  <= '{size: base_entry.size, addr: base_entry.addr, data: base_entry.data};
      store_after_q <= '{size: after_base_entry.size, addr: after_base_entry.addr,
                         data: after_base_entry.data};
      store_step_q  <= {STEP_COPIES{base_step}};
    end
  end

  // Each copy of the step picks its own share of the bits
  always_comb begin
    for (int unsigned b = 0; b < STORE_W; b++) begin
      store[b] = store_step_q[b/STEP_SHARE] ? store_after_q[b] : store_base_q[b];
    end
  end

  always_comb begin
    sb_axi_wr_req_o        = '0;
    sb_axi_wr_req_o.valid  = store_ok_q;
    sb_axi_wr_req_o.device = in_device_region(store.addr, cfg_i.device_base, cfg_i.device_mask);
    sb_axi_wr_req_o.size   = store.size;
    sb_axi_wr_req_o.addr   = store.addr;
    sb_axi_wr_req_o.data   = store.data;
  end

  // ==========================================================================
  // Device load
  // ==========================================================================

  // The request to the arbiter comes from flops, because the entry read by
  // the issue pointer is too slow to start the grant path. The flop holds the
  // next cycle's request: a verified load at the issue pointer with no older
  // store left. A fence drops it. Its own grant sets the busy flag, which
  // masks the flop in the next cycle, and the flop is clear again after. A
  // store issued in this cycle is still unanswered in the next, so it needs
  // no term here.
  logic load_request_d;
  logic next_has_verified;
  logic next_issue_is_head;

  assign next_has_verified = issue_ptr != (verify_q + SB_PTR_W'(verify));
  assign next_issue_is_head = issue_ptr == (head_q + SB_PTR_W'(store_done || load_done));

  assign load_request_d = !ctrl_sb_fence_i && !load_drop && !replay_hit
      && next_has_verified && next_issue_is_head && issue_entry.load;

  // Address and size are taken when the load is verified, off the issue
  // pointer's read. Only one load waits verified at a time, since nothing
  // behind an unanswered load is verified.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_request_q <= 1'b0;
      load_size_q    <= SIZE_1;
      load_addr_q    <= '0;
    end else if (ctrl_sb_clear_i) begin
      load_request_q <= 1'b0;
    end else begin
      load_request_q <= load_request_d;
      if (verify && entry_q[verify_idx].load) begin
        load_size_q <= entry_q[verify_idx].size;
        load_addr_q <= entry_q[verify_idx].addr;
      end
    end
  end

  always_comb begin
    sb_arb_rd_req_o       = '0;
    sb_arb_rd_req_o.valid = load_valid;
    sb_arb_rd_req_o.cls   = RD_CLASS_DEVICE;
    sb_arb_rd_req_o.size  = load_size_q;
    sb_arb_rd_req_o.addr  = load_addr_q;
  end

  // Lane select, shift and zero extension of the returned beat. The offset
  // and size come from flops loaded while the load requests its read, which
  // keeps the head pointer's entry select off the R data path. Only one load
  // is out at a time, so they hold until its beat.
  logic            [     3:0] load_offset_q;
  mln_size_e                  load_lane_size_q;
  logic            [XLEN-1:0] load_lane;
  logic            [XLEN-1:0] load_shifted;
  logic            [XLEN-1:0] load_data;
  logic                       load_error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_offset_q    <= '0;
      load_lane_size_q <= SIZE_1;
    end else if (load_valid) begin
      load_offset_q    <= issue_entry.addr[3:0];
      load_lane_size_q <= issue_entry.size;
    end
  end

  assign load_lane    = load_offset_q[3] ? axi_sb_rd_rsp_i.data[AXI_DATA_W-1:XLEN]
                                         : axi_sb_rd_rsp_i.data[XLEN-1:0];
  assign load_shifted = load_lane >> {load_offset_q[2:0], 3'b000};
  assign load_error   = axi_sb_rd_rsp_i.resp[1];

  // The default arm is reached only by an unknown size and passes the X on
  // to the load data
  always_comb begin
    case (load_lane_size_q)
      SIZE_1:  load_data = {56'b0, load_shifted[7:0]};
      SIZE_2:  load_data = {48'b0, load_shifted[15:0]};
      SIZE_4:  load_data = {32'b0, load_shifted[31:0]};
      SIZE_8:  load_data = load_shifted;
      default: load_data = 'x;
    endcase
  end

  mln_load_rsp_t load_rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_rsp_q <= '0;
    end else begin
      load_rsp_q.valid <= load_done || replay_hit;
      if (replay_hit) begin
        load_rsp_q.error <= replay_q.error;
        load_rsp_q.data  <= replay_q.data;
      end else begin
        load_rsp_q.error <= load_error;
        load_rsp_q.data  <= load_data;
      end
    end
  end

  assign sb_core_load_rsp_o = load_rsp_q;

  // ==========================================================================
  // Replay slot
  // ==========================================================================

  logic                  last_pc_known_q;
  logic       [XLEN-1:0] last_next_pc_q;
  logic                  commit_final;
  logic                  commit_at_slot;
  logic                  replay_waiting;
  logic                  replay_free;

  assign commit_final   = cmp_sb_retire_i.valid && cmp_sb_retire_i.last;
  assign commit_at_slot = replay_q.valid && commit_final
      && (!replay_q.pc_known || (cmp_sb_retire_i.pc == replay_q.pc));

  // A commit at the slot's PC before the replayed load was answered (a fetch
  // error at that PC) must not free the slot, or the load would be read a
  // second time. The pair is held instead.
  assign replay_waiting         = ROLLBACK_EN && replay_restart_q && !replay_answered_q;
  assign replay_free            = commit_at_slot && !replay_waiting;
  assign sb_ctrl_replay_fault_o = commit_at_slot && replay_waiting;

  // Next PC of the last compared instruction
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_pc_known_q <= 1'b0;
      last_next_pc_q  <= '0;
    end else if (ctrl_sb_clear_i) begin
      last_pc_known_q <= 1'b0;
      last_next_pc_q  <= '0;
    end else if (commit_final) begin
      last_pc_known_q <= 1'b1;
      last_next_pc_q  <= cmp_sb_retire_i.next_pc;
    end
  end

  // With rollback the payload is taken in every cycle in which the load asks
  // for its read, and only the valid flag waits for the grant, which arrives
  // late in the cycle. The slot is free then and the load's fields are
  // stable, so it holds the same values at the grant.
  logic replay_capture;

  assign replay_capture = ROLLBACK_EN ? load_valid : load_issue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_q <= '0;
    end else if (ctrl_sb_clear_i) begin
      replay_q <= '0;
    end else begin
      if (replay_capture) begin
        replay_q.pc_known <= last_pc_known_q;
        replay_q.pc       <= last_next_pc_q;
        replay_q.size     <= issue_entry.size;
        replay_q.addr     <= issue_entry.addr;
        replay_q.error    <= 1'b0;
        replay_q.data     <= '0;
      end
      if (load_issue || replay_free || replay_diverge) begin
        replay_q.valid <= load_issue;
      end
      if (load_busy_q) begin
        replay_q.error <= load_error;
        replay_q.data  <= load_data;
      end
    end
  end

  // Each restore arms a held slot again, also one that already answered
  // before the latest mismatch. A load issues only into a free slot, which
  // is never armed, so the issue needs no term here.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_restart_q  <= 1'b0;
      replay_answered_q <= 1'b0;
    end else if (!ROLLBACK_EN || ctrl_sb_clear_i) begin
      replay_restart_q  <= 1'b0;
      replay_answered_q <= 1'b0;
    end else if (replay_free || replay_diverge) begin
      replay_restart_q  <= 1'b0;
      replay_answered_q <= 1'b0;
    end else if (ctrl_sb_restore_i && replay_q.valid) begin
      replay_restart_q  <= 1'b1;
      replay_answered_q <= 1'b0;
    end else if (replay_hit) begin
      replay_answered_q <= 1'b1;
    end
  end

  // A diverging load is the replayed instruction all the same, so interrupts
  // stay deferred until the new load that takes the slot commits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_diverged_q <= 1'b0;
    end else if (!ROLLBACK_EN || ctrl_sb_clear_i) begin
      replay_diverged_q <= 1'b0;
    end else if (replay_diverge) begin
      replay_diverged_q <= 1'b1;
    end else if (replay_free || ctrl_sb_restore_i) begin
      replay_diverged_q <= 1'b0;
    end
  end

  assign sb_core_irq_defer_o = replay_restart_q || replay_diverged_q;

  // Request offered to the arbiter
  // A second request flop also takes in the slot that stays held, so the
  // slot flag is off the request path. A grant fills the slot, and the busy
  // flag masks the offer in the next cycle.
  logic replay_held_next;

  assign replay_held_next = ROLLBACK_EN && replay_q.valid && !replay_free && !replay_diverge;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_offer_q <= 1'b0;
    end else if (ctrl_sb_clear_i) begin
      load_offer_q <= 1'b0;
    end else begin
      load_offer_q <= load_request_d && !replay_held_next;
    end
  end

  // ==========================================================================
  // Events
  // ==========================================================================

  // A store error, a load beat and a diverging replay never meet, because
  // stores hold while a load is out and a load is checked against the slot
  // only at the head with nothing issued. The address is registered every
  // cycle and gated at the output by copies of the valid flag, so the
  // response decode, which comes late from the R and B channels, drives
  // only the valid, gate and kind flops. The kind flops hold EVT_NONE
  // without an event, so valid and kind leave straight from flops.
  localparam int unsigned EVENT_GATES  = 4;
  localparam int unsigned EVENT_GATE_W = ADDR_W / EVENT_GATES;

  logic                         store_error_event;
  logic                         load_error_event;
  logic                         diverge_event;
  logic                         event_valid;
  logic                         event_valid_q;
  logic       [EVENT_GATES-1:0] event_gate_q;
  mln_event_e                   event_kind_q;
  logic       [     ADDR_W-1:0] event_addr_q;

  assign store_error_event = store_done && axi_sb_wr_rsp_i.resp[1];
  assign load_error_event  = load_done && load_error;
  assign diverge_event     = replay_diverge;

  assign event_valid = store_error_event || load_error_event || diverge_event;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid_q <= 1'b0;
      event_gate_q  <= '0;
      event_kind_q  <= EVT_NONE;
      event_addr_q  <= '0;
    end else begin
      event_valid_q <= event_valid;
      event_gate_q  <= {EVENT_GATES{event_valid}};
      if (store_error_event) begin
        event_kind_q <= EVT_STORE_ERROR;
      end else if (load_error_event) begin
        event_kind_q <= EVT_LOAD_ERROR;
      end else if (diverge_event) begin
        event_kind_q <= EVT_REPLAY_DIVERGE;
      end else begin
        event_kind_q <= EVT_NONE;
      end
      event_addr_q  <= head_entry.addr;
    end
  end

  always_comb begin
    sb_fcu_event_o       = '0;
    sb_fcu_event_o.valid = event_valid_q;
    sb_fcu_event_o.kind  = event_kind_q;
    for (int unsigned g = 0; g < EVENT_GATES; g++) begin
      sb_fcu_event_o.addr[g*EVENT_GATE_W+:EVENT_GATE_W] =
          event_addr_q[g*EVENT_GATE_W+:EVENT_GATE_W] & {EVENT_GATE_W{event_gate_q[g]}};
    end
  end

endmodule

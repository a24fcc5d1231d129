// ============================================================================
// mln_pair.sv : one lockstep pair with cache and store buffer
// ============================================================================

module mln_pair
  import mln_pkg::*;
#(
  parameter int unsigned PAIR_ID     = 0,
  parameter bit          ROLLBACK_EN = 1'b0,
  parameter bit          SCRUBBER_EN = 1'b0
) (
  input logic clk_i,
  input logic rst_ni,
  input logic reset_pair_ready_i,

  // Reset vector, read by the golden file only
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [XLEN-1:0] boot_addr_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // Cores
  input  mln_core_out_t [NUM_ROLES-1:0] core_pair_i,
  output mln_core_in_t  [NUM_ROLES-1:0] pair_core_o,
  output mln_retire_t                   pair_trace_o,

  // Registers
  input  mln_cfg_t         cfg_i,
  input  mln_pair_ctrl_t   regs_pair_ctrl_i,
  output mln_pair_status_t pair_regs_status_o,

  // Fill arbiter and token bucket
  output logic                       pair_arb_run_o,
  output logic                       pair_arb_clear_o,
  output mln_rd_req_t [RD_SRC_N-1:0] pair_arb_rd_req_o,
  input  logic        [RD_SRC_N-1:0] arb_pair_grant_i,
  input  logic                       arb_pair_proven_i,
  input  mln_rd_rsp_t                axi_pair_rd_rsp_i,
  output logic        [         1:0] pair_arb_token_take_o,
  input  logic                       arb_pair_overdraw_i,

  // Store stream
  output mln_wr_req_t pair_axi_wr_req_o,
  input  logic        axi_pair_wr_ready_i,
  input  mln_wr_rsp_t axi_pair_wr_rsp_i,

  // Events
  output mln_event_t [EVT_SRC_N-1:0] pair_fcu_event_o
);

  // ==========================================================================
  // Pair control
  // ==========================================================================

  logic                   ctrl_run;
  logic                   ctrl_read_run;
  logic                   ctrl_fence;
  logic                   ctrl_clear;
  logic                   ctrl_restore;
  mln_event_t             ctrl_fcu_event;

  logic                   cmp_mismatch;
  logic             [2:0] cmp_mask;
  logic                   cmp_block;
  logic                   cmp_read_block;
  logic                   cmp_commit;
  logic                   icache_ctrl_busy;
  logic                   sb_ctrl_busy;
  logic                   sb_ctrl_replay_fault;
  logic                   cq_empty;
  logic                   icache_ctrl_token_take;

  // The golden file and the scrubber each read some of these links only in
  // the builds that contain them
  /* verilator lint_off UNUSEDSIGNAL */
  logic                   ctrl_golden_init;
  mln_golden_scrub_req_t  scrub_golden_req;
  logic                   golden_scrub_ack;
  mln_event_t             golden_scrub_event;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                   golden_ctrl_init_done;
  mln_restore_t           golden_core_restore;
  mln_golden_error_t      golden_ctrl_error;
  logic                   golden_ctrl_unusable;
  logic                   scrub_ctrl_sweep_done;

  assign icache_ctrl_token_take = pair_arb_token_take_o != '0;

  mln_pair_ctrl #(
    .ROLLBACK_EN(ROLLBACK_EN)
  ) u_pair_ctrl (
    .clk_i                     (clk_i),
    .rst_ni                    (rst_ni),
    .regs_ctrl_i               (regs_pair_ctrl_i),
    .regs_ctrl_retry_window_i  (cfg_i.retry_window),
    .ctrl_regs_status_o        (pair_regs_status_o),
    .cmp_ctrl_mismatch_i       (cmp_mismatch),
    .cmp_ctrl_mask_i           (cmp_mask),
    .arb_ctrl_overdraw_i       (arb_pair_overdraw_i),
    .sb_ctrl_replay_fault_i    (sb_ctrl_replay_fault),
    .icache_ctrl_token_take_i  (icache_ctrl_token_take),
    .icache_ctrl_busy_i        (icache_ctrl_busy),
    .sb_ctrl_busy_i            (sb_ctrl_busy),
    .cq_ctrl_empty_i           (cq_empty),
    .cmp_ctrl_commit_i         (cmp_commit),
    .golden_ctrl_init_done_i   (golden_ctrl_init_done),
    .golden_ctrl_restore_last_i(golden_core_restore.valid && golden_core_restore.last),
    .golden_ctrl_error_i       (golden_ctrl_error),
    .golden_ctrl_unusable_i    (golden_ctrl_unusable),
    .ctrl_golden_init_o        (ctrl_golden_init),
    .ctrl_golden_restore_o     (ctrl_restore),
    .scrub_ctrl_sweep_done_i   (scrub_ctrl_sweep_done),
    .ctrl_run_o                (ctrl_run),
    .ctrl_read_run_o           (ctrl_read_run),
    .ctrl_fence_o              (ctrl_fence),
    .ctrl_clear_o              (ctrl_clear),
    .ctrl_fcu_event_o          (ctrl_fcu_event)
  );

  // The read requests and the store buffer take RUN from a copy of the flop,
  // which keeps them off the buffer tree of the core and cache enables
  assign pair_arb_run_o   = ctrl_read_run;
  assign pair_arb_clear_o = ctrl_clear;

  // ==========================================================================
  // Main core inputs
  // ==========================================================================

  mln_core_out_t  core_main;
  mln_core_out_t  core_shadow;
  mln_core_in_t   main_in;
  logic           port_open;
  logic           fetch_accept;
  logic           data_accept;

  logic           icache_core_ready;
  mln_fetch_rsp_t icache_core_rsp;
  mln_fetch_req_t core_icache_req;
  logic           sb_core_ready;
  mln_load_rsp_t  sb_core_load_rsp;
  logic           sb_core_irq_defer;
  mln_data_req_t  core_sb_req;

  assign core_main   = core_pair_i[ROLE_MAIN];
  assign core_shadow = core_pair_i[ROLE_SHADOW];

  // Both ports close in the cycle of a mismatch, before the fence lands
  assign port_open   = ctrl_run && !cmp_block;

  always_comb begin
    main_in                 = '0;
    main_in.rst_n           = ctrl_run;
    main_in.fetch_ready     = icache_core_ready && port_open;
    main_in.fetch_rsp       = icache_core_rsp;
    main_in.fetch_rsp.valid = icache_core_rsp.valid && ctrl_run;
    main_in.data_ready      = sb_core_ready && port_open;
    main_in.load_rsp        = sb_core_load_rsp;
    main_in.load_rsp.valid  = sb_core_load_rsp.valid && ctrl_run;
    main_in.irq_defer       = sb_core_irq_defer;

    // The golden file leaves the word undefined between streams, so the port
    // carries it only with its valid flag
    if (golden_core_restore.valid && ctrl_restore) begin
      main_in.restore = golden_core_restore;
    end
  end

  assign fetch_accept = core_main.fetch_req.valid && main_in.fetch_ready;
  assign data_accept  = core_main.data_req.valid && main_in.data_ready;

  always_comb begin
    core_icache_req       = core_main.fetch_req;
    core_icache_req.valid = core_main.fetch_req.valid && port_open;
  end

  always_comb begin
    core_sb_req       = core_main.data_req;
    core_sb_req.valid = data_accept;
  end

  // ==========================================================================
  // Shadow input delay line
  // ==========================================================================

  // Reset value is every field zero, which holds the shadow core in reset
  mln_core_in_t [SKEW_CYCLES-1:0] shadow_in_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_in_q <= '0;
    end else begin
      shadow_in_q[0] <= main_in;
      for (int unsigned stage = 1; stage < SKEW_CYCLES; stage++) begin
        shadow_in_q[stage] <= shadow_in_q[stage-1];
      end
    end
  end

  assign pair_core_o[ROLE_MAIN]   = main_in;
  assign pair_core_o[ROLE_SHADOW] = shadow_in_q[SKEW_CYCLES-1];

  // ==========================================================================
  // Lockstep comparator
  // ==========================================================================

  logic        cmp_data_verified;
  mln_retire_t cmp_retire;

  // A rollback has no pair clear, so the comparator is also cleared in every
  // cycle of RESTORE. That releases the mismatch latch before the cores run.

  // Compared fetches have no user without rollback
  /* verilator lint_off UNUSEDSIGNAL */
  logic        cmp_fetch_verified;
  /* verilator lint_on UNUSEDSIGNAL */

  mln_lockstep_cmp u_lockstep_cmp (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .ctrl_cmp_run_i         (ctrl_run),
    .ctrl_cmp_fence_i       (ctrl_fence),
    .ctrl_cmp_clear_i       (ctrl_clear || ctrl_restore),
    .core_cmp_main_i        (core_main),
    .core_cmp_shadow_i      (core_shadow),
    .pair_cmp_fetch_accept_i(fetch_accept),
    .pair_cmp_data_accept_i (data_accept),
    .cmp_mismatch_o         (cmp_mismatch),
    .cmp_mask_o             (cmp_mask),
    .cmp_block_o            (cmp_block),
    .cmp_read_block_o       (cmp_read_block),
    .cmp_fetch_verified_o   (cmp_fetch_verified),
    .cmp_data_verified_o    (cmp_data_verified),
    .cmp_retire_o           (cmp_retire)
  );

  assign cmp_commit = cmp_retire.valid && cmp_retire.last;

  // ==========================================================================
  // Commit queue
  // ==========================================================================

  mln_commit_queue u_commit_queue (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .ctrl_cq_drop_i (ctrl_fence),
    .ctrl_cq_clear_i(ctrl_clear),
    .cmp_cq_record_i(cmp_retire),
    .cq_commit_o    (pair_trace_o),
    .cq_empty_o     (cq_empty)
  );

  // ==========================================================================
  // Verified store buffer
  // ==========================================================================

  mln_rd_req_t sb_arb_rd_req;
  mln_event_t  sb_fcu_event;

  mln_store_buffer #(
    .ROLLBACK_EN(ROLLBACK_EN)
  ) u_store_buffer (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .cfg_i                 (cfg_i),
    .ctrl_sb_run_i         (ctrl_read_run),
    .ctrl_sb_fence_i       (ctrl_fence),
    .ctrl_sb_clear_i       (ctrl_clear),
    .ctrl_sb_restore_i     (ctrl_restore),
    .cmp_sb_block_i        (cmp_read_block),
    .sb_ctrl_busy_o        (sb_ctrl_busy),
    .sb_ctrl_replay_fault_o(sb_ctrl_replay_fault),
    .core_sb_req_i         (core_sb_req),
    .sb_core_ready_o       (sb_core_ready),
    .sb_core_load_rsp_o    (sb_core_load_rsp),
    .sb_core_irq_defer_o   (sb_core_irq_defer),
    .cmp_sb_verify_i       (cmp_data_verified),
    .cmp_sb_retire_i       (cmp_retire),
    .sb_axi_wr_req_o       (pair_axi_wr_req_o),
    .axi_sb_wr_ready_i     (axi_pair_wr_ready_i),
    .axi_sb_wr_rsp_i       (axi_pair_wr_rsp_i),
    .sb_arb_rd_req_o       (sb_arb_rd_req),
    .arb_sb_grant_i        (arb_pair_grant_i[RD_KIND_DEV]),
    .axi_sb_rd_rsp_i       (axi_pair_rd_rsp_i),
    .sb_fcu_event_o        (sb_fcu_event)
  );

  // ==========================================================================
  // Instruction cache
  // ==========================================================================

  mln_rd_req_t [FILL_SLOTS-1:0] icache_arb_rd_req;
  mln_event_t                   icache_fcu_fetch_event;
  mln_event_t                   icache_fcu_fill_event;
  mln_event_t                   icache_fcu_scrub_event;
  mln_scrub_req_t               scrub_icache_req;

  // Without the scrubber the acknowledge has no reader
  /* verilator lint_off UNUSEDSIGNAL */
  logic                         icache_scrub_ack;
  /* verilator lint_on UNUSEDSIGNAL */

  mln_icache #(
    .PAIR_ID(PAIR_ID)
  ) u_icache (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .ctrl_icache_run_i       (ctrl_run),
    .ctrl_icache_block_i     (cmp_block),
    .ctrl_icache_flush_i     (ctrl_fence),
    .ctrl_icache_clear_i     (ctrl_clear),
    .icache_ctrl_busy_o      (icache_ctrl_busy),
    .cfg_i                   (cfg_i),
    .core_icache_req_i       (core_icache_req),
    .icache_core_ready_o     (icache_core_ready),
    .icache_core_rsp_o       (icache_core_rsp),
    .icache_arb_rd_req_o     (icache_arb_rd_req),
    .arb_icache_grant_i      (arb_pair_grant_i[FILL_SLOTS-1:0]),
    .arb_icache_proven_i     (arb_pair_proven_i),
    .reset_icache_ready_i    (reset_pair_ready_i),
    .axi_icache_rd_rsp_i     (axi_pair_rd_rsp_i),
    .icache_arb_token_take_o (pair_arb_token_take_o),
    .scrub_icache_req_i      (scrub_icache_req),
    .icache_scrub_ack_o      (icache_scrub_ack),
    .icache_fcu_fetch_event_o(icache_fcu_fetch_event),
    .icache_fcu_fill_event_o (icache_fcu_fill_event),
    .icache_fcu_scrub_event_o(icache_fcu_scrub_event)
  );

  // ==========================================================================
  // Golden file
  // ==========================================================================

  if (ROLLBACK_EN) begin : g_golden
    mln_golden_file u_golden_file (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .boot_golden_pc_i       (boot_addr_i),
      .ctrl_golden_init_i     (ctrl_golden_init),
      .golden_ctrl_init_done_o(golden_ctrl_init_done),
      .ctrl_golden_restore_i  (ctrl_restore),
      .golden_core_restore_o  (golden_core_restore),
      .golden_ctrl_error_o    (golden_ctrl_error),
      .golden_ctrl_unusable_o (golden_ctrl_unusable),
      .cq_golden_commit_i     (pair_trace_o),
      .scrub_golden_req_i     (scrub_golden_req),
      .golden_scrub_ack_o     (golden_scrub_ack),
      .golden_scrub_event_o   (golden_scrub_event)
    );
  end else begin : g_no_golden
    assign golden_ctrl_init_done = 1'b1;
    assign golden_core_restore   = '0;
    assign golden_ctrl_error     = '0;
    assign golden_ctrl_unusable  = 1'b0;
    assign golden_scrub_ack      = 1'b0;
    assign golden_scrub_event    = '0;
  end

  // ==========================================================================
  // Scrubber
  // ==========================================================================

  mln_event_t scrub_fcu_event;

  if (SCRUBBER_EN) begin : g_scrubber
    mln_scrubber #(
      .GOLDEN_EN(ROLLBACK_EN)
    ) u_scrubber (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .cfg_i                  (cfg_i),
      .ctrl_scrub_clear_i     (ctrl_clear),
      .ctrl_scrub_pause_i     (ctrl_restore),
      .scrub_icache_req_o     (scrub_icache_req),
      .icache_scrub_ack_i     (icache_scrub_ack),
      .icache_scrub_event_i   (icache_fcu_scrub_event),
      .scrub_golden_req_o     (scrub_golden_req),
      .golden_scrub_ack_i     (golden_scrub_ack),
      .golden_scrub_event_i   (golden_scrub_event),
      .scrub_fcu_event_o      (scrub_fcu_event),
      .scrub_ctrl_sweep_done_o(scrub_ctrl_sweep_done)
    );
  end else begin : g_no_scrubber
    assign scrub_icache_req      = '0;
    assign scrub_golden_req      = '0;
    assign scrub_fcu_event       = icache_fcu_scrub_event;
    assign scrub_ctrl_sweep_done = 1'b0;
  end

  // ==========================================================================
  // Read requests
  // ==========================================================================

  // Fill requests are cut here as well, outside RUN and from the cycle a
  // mismatch latches, so a fenced pair asks for nothing whatever state the
  // cache slots are in.
  logic read_open;

  assign read_open = ctrl_read_run && !cmp_read_block;

  always_comb begin
    for (int unsigned slot = 0; slot < FILL_SLOTS; slot++) begin
      pair_arb_rd_req_o[slot]       = icache_arb_rd_req[slot];
      pair_arb_rd_req_o[slot].valid = icache_arb_rd_req[slot].valid && read_open;
    end
    pair_arb_rd_req_o[RD_KIND_DEV] = sb_arb_rd_req;
  end

  // ==========================================================================
  // Events
  // ==========================================================================

  always_comb begin
    pair_fcu_event_o                = '0;
    pair_fcu_event_o[EVT_SRC_FETCH] = icache_fcu_fetch_event;
    pair_fcu_event_o[EVT_SRC_FILL]  = icache_fcu_fill_event;
    pair_fcu_event_o[EVT_SRC_STORE] = sb_fcu_event;
    pair_fcu_event_o[EVT_SRC_CTRL]  = ctrl_fcu_event;
    pair_fcu_event_o[EVT_SRC_SCRUB] = scrub_fcu_event;
  end

endmodule

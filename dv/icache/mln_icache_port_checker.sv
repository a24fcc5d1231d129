// ============================================================================
// mln_icache_port_checker.sv : port protocol assertions of the cache
// ============================================================================

module mln_icache_port_checker
  import mln_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            ctrl_icache_run_i,
    input logic                            ctrl_icache_block_i,
    input logic                            ctrl_icache_flush_i,
    input logic                            ctrl_icache_clear_i,
    input logic                            icache_ctrl_busy_o,
    input mln_cfg_t                        cfg_i,
    input mln_fetch_req_t                  core_icache_req_i,
    input logic                            icache_core_ready_o,
    input mln_fetch_rsp_t                  icache_core_rsp_o,
    input mln_rd_req_t    [FILL_SLOTS-1:0] icache_arb_rd_req_o,
    input logic           [FILL_SLOTS-1:0] arb_icache_grant_i,
    input mln_rd_rsp_t                     axi_icache_rd_rsp_i,
    input logic           [           1:0] icache_arb_token_take_o,
    input mln_scrub_req_t                  scrub_icache_req_i,
    input logic                            icache_scrub_ack_o,
    input mln_event_t                      icache_fcu_fetch_event_o,
    input mln_event_t                      icache_fcu_fill_event_o,
    input mln_event_t                      icache_fcu_scrub_event_o
);

  // verilog_format: off
  // ==========================================================================
  // Reset
  // ==========================================================================

  // No disable here: these are the properties that hold during reset
  a_reset_idle :
  assert property (@(posedge clk_i)
    !rst_ni |-> !icache_core_ready_o && !icache_core_rsp_o.valid
             && !icache_arb_rd_req_o[0].valid && !icache_arb_rd_req_o[1].valid
             && icache_arb_token_take_o == '0 && !icache_scrub_ack_o
             && !icache_fcu_fetch_event_o.valid && !icache_fcu_fill_event_o.valid
             && !icache_fcu_scrub_event_o.valid && !icache_ctrl_busy_o);

  a_known_control :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({icache_core_ready_o, icache_core_rsp_o.valid, icache_arb_rd_req_o[0].valid,
                 icache_arb_rd_req_o[1].valid, icache_arb_token_take_o, icache_scrub_ack_o,
                 icache_fcu_fetch_event_o.valid, icache_fcu_fill_event_o.valid,
                 icache_fcu_scrub_event_o.valid, icache_ctrl_busy_o}));

  a_known_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    icache_core_rsp_o.valid |-> !$isunknown(icache_core_rsp_o.error)
                              && (icache_core_rsp_o.error || !$isunknown(icache_core_rsp_o.data)));

  // ==========================================================================
  // Fetch port
  // ==========================================================================

  a_ready_blocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ctrl_icache_block_i |-> !icache_core_ready_o);

  // ==========================================================================
  // Fill requests
  // ==========================================================================

  for (genvar s = 0; s < FILL_SLOTS; s++) begin : g_slot
    a_request_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      icache_arb_rd_req_o[s].valid && !arb_icache_grant_i[s] && !ctrl_icache_flush_i
      |=> icache_arb_rd_req_o[s].valid);

    a_request_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      icache_arb_rd_req_o[s].valid && !arb_icache_grant_i[s] && !ctrl_icache_flush_i
      |=> $stable(icache_arb_rd_req_o[s].addr) && $stable(icache_arb_rd_req_o[s].cls));

    a_request_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      icache_arb_rd_req_o[s].valid |-> !$isunknown(icache_arb_rd_req_o[s].addr)
                                     && !$isunknown(icache_arb_rd_req_o[s].cls));

    a_request_aligned :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      icache_arb_rd_req_o[s].valid |-> icache_arb_rd_req_o[s].addr[4:0] == '0);

    a_request_class :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      icache_arb_rd_req_o[s].valid |-> icache_arb_rd_req_o[s].cls != RD_CLASS_DEVICE);

    a_request_outside_device :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      icache_arb_rd_req_o[s].valid
      |-> !in_device_region({icache_arb_rd_req_o[s].addr[ADDR_W-1:LINE_OFFSET_W],
                             LINE_OFFSET_W'(0)}, cfg_i.device_base, cfg_i.device_mask));

    // Testbench side: the arbiter model grants only a valid request
    a_grant_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      arb_icache_grant_i[s] |-> icache_arb_rd_req_o[s].valid);
  end

  a_one_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(arb_icache_grant_i[0] && arb_icache_grant_i[1]));

  // ==========================================================================
  // Events
  // ==========================================================================

  a_fetch_event_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    icache_fcu_fetch_event_o.valid
    |-> icache_fcu_fetch_event_o.kind inside {EVT_TAG_PARITY, EVT_DATA_SINGLE, EVT_DATA_DOUBLE,
                                              EVT_DEVICE_FETCH});

  a_fill_event_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    icache_fcu_fill_event_o.valid |-> icache_fcu_fill_event_o.kind == EVT_FILL_ERROR);

  a_scrub_event_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    icache_fcu_scrub_event_o.valid
    |-> icache_fcu_scrub_event_o.kind inside {EVT_SCRUB_TAG, EVT_SCRUB_DATA});

  // Scrubber events name the row in [12:5]; only a data error adds the tag
  a_scrub_event_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    icache_fcu_scrub_event_o.valid
    |-> icache_fcu_scrub_event_o.addr[LINE_OFFSET_W-2:0] == '0
     && set_of(icache_fcu_scrub_event_o.addr) == icache_fcu_scrub_event_o.set);

  a_scrub_tag_event_addr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    icache_fcu_scrub_event_o.valid && icache_fcu_scrub_event_o.kind == EVT_SCRUB_TAG
    |-> tag_of(icache_fcu_scrub_event_o.addr) == '0);

  // ==========================================================================
  // Scrubber port
  // ==========================================================================

  a_ack_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    icache_scrub_ack_o |-> scrub_icache_req_i.valid);

  a_forced_wins :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    scrub_icache_req_i.valid && scrub_icache_req_i.forced |-> icache_scrub_ack_o);
  // verilog_format: on

endmodule

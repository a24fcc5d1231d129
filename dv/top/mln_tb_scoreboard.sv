// ============================================================================
// mln_tb_scoreboard.sv : top-level port checks and stream scoreboards
// ============================================================================

module mln_tb_scoreboard
  import mln_pkg::*;
  import mln_tb_pkg::*;
(
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input mln_core_out_t [ NUM_PAIRS-1:0][NUM_ROLES-1:0] core_dcls_i,
    input mln_core_in_t  [ NUM_PAIRS-1:0][NUM_ROLES-1:0] dcls_core_i,
    input mln_retire_t   [ NUM_PAIRS-1:0]                dcls_trace_i,
    input logic                                          ar_valid_i,
    input logic                                          aw_valid_i,
    input logic                                          w_valid_i,
    input logic                                          r_ready_i,
    input logic                                          b_ready_i,
    input logic                                          apb_pready_i,
    input logic                                          apb_pslverr_i,
    input logic          [APB_DATA_W-1:0]                apb_prdata_i,
    input logic          [ NUM_PAIRS-1:0]                irq_error_i,
    input logic          [ NUM_PAIRS-1:0]                irq_fatal_i
);

  // Edges since rst_ni rose; the block leaves reset on the second one
  localparam int unsigned RESET_EDGES = 2;

  int unsigned         reset_age;
  mln_core_in_t        main_one_back[NUM_PAIRS];
  mln_core_in_t        main_two_back[NUM_PAIRS];
  logic                main_running [NUM_PAIRS];
  bit                  restore_done [NUM_PAIRS];
  bit           [63:0] restore_count[NUM_PAIRS];

  initial begin
    for (int p = 0; p < NUM_PAIRS; p++) begin
      pair_ref[p]     = new(p);
      main_running[p] = 1'b0;
    end
  end

  // ==========================================================================
  // AXI transactions from the L2 logs
  // ==========================================================================

  function automatic void drain_logs();
    while (l2_read_log.size() > 0) begin
      mln_tb_read_t read;
      int unsigned  pair;
      read = l2_read_log.pop_front();
      pair = 32'(read.ar.id[AXI_ID_W-1:AXI_KIND_W]);
      if (read.ar.id[AXI_KIND_W-1:0] == 2'(RD_KIND_DEV)) pair_ref[pair].check_device_read(read.ar);
      else pair_ref[pair].check_fill(read.ar);
    end
    while (l2_write_log.size() > 0) begin
      mln_tb_write_t write;
      write = l2_write_log.pop_front();
      pair_ref[write.aw.id[AXI_ID_W-1:AXI_KIND_W]].check_write(write);
    end
  endfunction

  // ==========================================================================
  // Outputs while in reset
  // ==========================================================================

  function automatic void check_core_idle(int p, int r, bit block);
    mln_core_in_t in;
    in = dcls_core_i[p][r];
    if (in.rst_n !== 1'b0 || in.fetch_ready !== 1'b0 || in.data_ready !== 1'b0 ||
        in.fetch_rsp.valid !== 1'b0 || in.load_rsp.valid !== 1'b0 ||
        (block && in.restore.valid !== 1'b0)) begin
      fail($sformatf(
           "core %0d.%0d inputs in reset: rst_n %b fetch_ready %b data_ready %b fetch_rsp %b load_rsp %b restore %b",
           p,
           r,
           in.rst_n,
           in.fetch_ready,
           in.data_ready,
           in.fetch_rsp.valid,
           in.load_rsp.valid,
           in.restore.valid
           ));
    end
  endfunction

  function automatic void check_block_reset_outputs();
    for (int p = 0; p < NUM_PAIRS; p++) begin
      for (int r = 0; r < NUM_ROLES; r++) check_core_idle(p, r, 1'b1);
      if (dcls_trace_i[p].valid !== 1'b0)
        fail($sformatf("pair %0d: trace valid in block reset", p));
    end
    if ({ar_valid_i, aw_valid_i, w_valid_i} !== 3'b000) begin
      fail($sformatf("AXI valid in block reset: AR %b AW %b W %b", ar_valid_i, aw_valid_i, w_valid_i
           ));
    end
    if ({r_ready_i, b_ready_i} !== 2'b00) fail("RREADY or BREADY high in block reset");
    if ({apb_pready_i, apb_pslverr_i} !== 2'b00 || apb_prdata_i !== '0) begin
      fail($sformatf(
           "APB outputs in block reset: PREADY %b PSLVERR %b PRDATA %h",
           apb_pready_i,
           apb_pslverr_i,
           apb_prdata_i
           ));
    end
    if (irq_error_i !== '0 || irq_fatal_i !== '0) begin
      fail($sformatf("interrupts in block reset: error %b fatal %b", irq_error_i, irq_fatal_i));
    end
  endfunction

  // ==========================================================================
  // Cycle
  // ==========================================================================

  always @(posedge clk_i) begin
    drain_logs();

    if (rst_ni !== 1'b1) begin
      reset_age = 0;
    end else if (reset_age < 1000) begin
      reset_age++;
    end

    if (reset_age <= RESET_EDGES) begin
      // ---------------------------------------------------------------------
      // Block in reset
      // ---------------------------------------------------------------------
      // From a random start state the synchronized reset may already be low,
      // so flops behind it see no falling edge and only reset at the first
      // clock edge. The outputs are checked from the second edge on.
      if (cycle > 0) check_block_reset_outputs();
      if (reset_age == 0) begin
        for (int p = 0; p < NUM_PAIRS; p++) begin
          pair_ref[p].abandon();
          main_running[p] = 1'b0;
          restore_done[p] = 1'b0;
        end
      end
    end else begin
      for (int p = 0; p < NUM_PAIRS; p++) begin
        mln_core_in_t main_in;
        main_in = dcls_core_i[p][ROLE_MAIN];

        // -------------------------------------------------------------------
        // Lockstep rule: the shadow sees the main inputs two cycles late
        // -------------------------------------------------------------------
        if (dcls_core_i[p][ROLE_SHADOW] !== main_two_back[p]) begin
          fail($sformatf(
               "pair %0d: shadow inputs differ from the main inputs of two cycles before (rst_n %b/%b fetch_rsp %b/%b load_rsp %b/%b)",
               p,
               dcls_core_i[p][ROLE_SHADOW].rst_n,
               main_two_back[p].rst_n,
               dcls_core_i[p][ROLE_SHADOW].fetch_rsp.valid,
               main_two_back[p].fetch_rsp.valid,
               dcls_core_i[p][ROLE_SHADOW].load_rsp.valid,
               main_two_back[p].load_rsp.valid
               ));
        end

        // -------------------------------------------------------------------
        // Core reset, restore and release
        // -------------------------------------------------------------------
        for (int r = 0; r < NUM_ROLES; r++) begin
          if (dcls_core_i[p][r].rst_n !== 1'b1) check_core_idle(p, r, 1'b0);
        end

        if (main_in.rst_n !== 1'b1) begin
          if (main_running[p]) begin
            main_running[p] = 1'b0;
            restore_done[p] = 1'b0;
          end
          if (main_in.restore.valid === 1'b1 && main_in.restore.last === 1'b1) begin
            restore_done[p]  = 1'b1;
            restore_count[p] = main_in.restore.value;
          end
        end else if (!main_running[p]) begin
          // First cycle of RUN: a request presented now is accepted
          if (main_in.fetch_ready !== 1'b1 || main_in.data_ready !== 1'b1) begin
            fail($sformatf(
                 "pair %0d: first cycle of RUN with fetch_ready %b data_ready %b",
                 p,
                 main_in.fetch_ready,
                 main_in.data_ready
                 ));
          end
          pair_ref[p].end_run();
          pair_ref[p].start_run(pair_program[p], restore_done[p] ? int'(restore_count[p]) : 0,
                                device_base, device_mask);
          pair_ref[p].releases++;
          main_running[p] = 1'b1;
        end

        // -------------------------------------------------------------------
        // Verified retire stream and fetched lines
        // -------------------------------------------------------------------
        if (dcls_trace_i[p].valid === 1'b1) begin
          pair_ref[p].check_trace(dcls_trace_i[p]);
          last_trace_cycle = cycle;
        end else if (dcls_trace_i[p].valid !== 1'b0) begin
          fail($sformatf("pair %0d: trace valid unknown", p));
        end

        if (core_dcls_i[p][ROLE_MAIN].fetch_req.valid === 1'b1) begin
          pair_ref[p].fetched_lines[core_dcls_i[p][ROLE_MAIN].fetch_req.addr[ADDR_W-1:6]] = 1'b1;
        end

        if (irq_fatal_i[p] === 1'b1 && !fatal_ok[p])
          fail($sformatf("pair %0d: fatal interrupt", p));
      end
    end

    for (int p = 0; p < NUM_PAIRS; p++) begin
      main_two_back[p] = main_one_back[p];
      main_one_back[p] = dcls_core_i[p][ROLE_MAIN];
    end
  end

  // ==========================================================================
  // End of test
  // ==========================================================================

  function automatic bit all_complete();
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (!pair_ref[p].complete()) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void final_check();
    drain_logs();
    for (int p = 0; p < NUM_PAIRS; p++) pair_ref[p].check_complete();
  endfunction

endmodule

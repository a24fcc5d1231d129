// ============================================================================
// mln_lockstep_cmp.sv : main against shadow output comparator
// ============================================================================

module mln_lockstep_cmp
  import mln_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Pair control
  input logic ctrl_cmp_run_i,
  input logic ctrl_cmp_fence_i,
  input logic ctrl_cmp_clear_i,

  // Core outputs and the main core's handshakes
  input mln_core_out_t core_cmp_main_i,
  input mln_core_out_t core_cmp_shadow_i,
  input logic          pair_cmp_fetch_accept_i,
  input logic          pair_cmp_data_accept_i,

  // Result of the compared cycle
  output logic              cmp_mismatch_o,
  output logic        [2:0] cmp_mask_o,
  output logic              cmp_block_o,
  output logic              cmp_read_block_o,
  output logic              cmp_fetch_verified_o,
  output logic              cmp_data_verified_o,
  output mln_retire_t       cmp_retire_o
);

  // ==========================================================================
  // Types and constants
  // ==========================================================================

  // verilog_format: off
  localparam int unsigned CHANNEL_FETCH  = 0;
  localparam int unsigned CHANNEL_DATA   = 1;
  localparam int unsigned CHANNEL_RETIRE = 2;
  localparam int unsigned CHANNELS       = 3;
  // verilog_format: on

  typedef struct packed {
    logic          run;
    logic          fetch_accept;
    logic          data_accept;
    mln_core_out_t outputs;
  } mln_cmp_main_t;

  typedef struct packed {
    logic                valid;
    logic [CHANNELS-1:0] mask;
    logic                fetch_accept;
    logic                data_accept;
    mln_retire_t         retire;
  } mln_cmp_result_t;

  // ==========================================================================
  // Main delay line
  // ==========================================================================

  mln_cmp_main_t [SKEW_CYCLES-1:0] main_q;
  mln_cmp_main_t                   main_d;

  always_comb begin
    main_d              = '0;
    main_d.run          = ctrl_cmp_run_i;
    main_d.fetch_accept = pair_cmp_fetch_accept_i;
    main_d.data_accept  = pair_cmp_data_accept_i;
    main_d.outputs      = core_cmp_main_i;
  end

  // The fence and the clear empty the line through its run, accept and
  // valid bits only. A payload is compared only with its valid bit set, so
  // the wide payload keeps shifting and stays off the clear's tree.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_q <= '0;
    end else begin
      main_q[0] <= main_d;
      for (int unsigned stage = 1; stage < SKEW_CYCLES; stage++) begin
        main_q[stage] <= main_q[stage-1];
      end

      if (ctrl_cmp_fence_i || ctrl_cmp_clear_i) begin
        for (int unsigned stage = 0; stage < SKEW_CYCLES; stage++) begin
          main_q[stage].run                     <= 1'b0;
          main_q[stage].fetch_accept            <= 1'b0;
          main_q[stage].data_accept             <= 1'b0;
          main_q[stage].outputs.fetch_req.valid <= 1'b0;
          main_q[stage].outputs.data_req.valid  <= 1'b0;
          main_q[stage].outputs.retire.valid    <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Compare
  // ==========================================================================

  mln_core_out_t                main_aligned;
  mln_core_out_t                shadow;
  logic          [CHANNELS-1:0] mask_d;

  assign main_aligned = main_q[SKEW_CYCLES-1].outputs;
  assign shadow       = core_cmp_shadow_i;

  // Valid bits always, payloads only when valid
  always_comb begin
    mask_d = '0;

    mask_d[CHANNEL_FETCH] = (main_aligned.fetch_req.valid != shadow.fetch_req.valid)
        || (main_aligned.fetch_req.valid
            && (main_aligned.fetch_req.addr != shadow.fetch_req.addr));

    mask_d[CHANNEL_DATA] = (main_aligned.data_req.valid != shadow.data_req.valid)
        || (main_aligned.data_req.valid && (main_aligned.data_req != shadow.data_req));

    mask_d[CHANNEL_RETIRE] = (main_aligned.retire.valid != shadow.retire.valid)
        || (main_aligned.retire.valid && (main_aligned.retire != shadow.retire));
  end

  // ==========================================================================
  // Result register
  // ==========================================================================

  mln_cmp_result_t result_q;
  mln_cmp_result_t result_d;

  // The commit takes the shadow's record, which equals the main core's
  // whenever the cycle is clean, so the main delay line stops at two stages.
  always_comb begin
    result_d              = '0;
    result_d.valid        = main_q[SKEW_CYCLES-1].run;
    result_d.mask         = mask_d;
    result_d.fetch_accept = main_q[SKEW_CYCLES-1].fetch_accept;
    result_d.data_accept  = main_q[SKEW_CYCLES-1].data_accept;
    result_d.retire       = shadow.retire;
  end

  // The mask and the record are read only with their valid bits set, so
  // only the valid and accept bits are cleared
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q <= '0;
    end else begin
      result_q <= result_d;

      if (ctrl_cmp_fence_i || ctrl_cmp_clear_i) begin
        result_q.valid        <= 1'b0;
        result_q.fetch_accept <= 1'b0;
        result_q.data_accept  <= 1'b0;
        result_q.retire.valid <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Mismatch latch
  // ==========================================================================

  logic active;
  logic clean;
  logic latched_q;

  assign active         = result_q.valid && ctrl_cmp_run_i;

  assign cmp_mismatch_o = active && (result_q.mask != '0);
  assign cmp_mask_o     = active ? result_q.mask : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latched_q <= 1'b0;
    end else if (ctrl_cmp_clear_i) begin
      latched_q <= 1'b0;
    end else if (cmp_mismatch_o) begin
      latched_q <= 1'b1;
    end
  end

  assign cmp_block_o = cmp_mismatch_o || latched_q;

  // The read requests take the block from a single flop, so the grant path
  // starts without the mismatch decode. It leaves out the RUN term, which the
  // requests have on their own, and otherwise equals the block.
  logic read_block_q;
  logic read_block_d;

  assign read_block_d = (!ctrl_cmp_fence_i && !ctrl_cmp_clear_i && result_d.valid
                         && (result_d.mask != '0))
      || (!ctrl_cmp_clear_i && (latched_q || cmp_mismatch_o));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_block_q <= 1'b0;
    end else begin
      read_block_q <= read_block_d;
    end
  end

  assign cmp_read_block_o = read_block_q;

  // ==========================================================================
  // Accepted work of a clean cycle
  // ==========================================================================

  // A mismatch on any channel rejects the whole cycle
  assign clean = active && (result_q.mask == '0) && !latched_q;

  assign cmp_fetch_verified_o = clean && result_q.fetch_accept;
  assign cmp_data_verified_o = clean && result_q.data_accept;

  always_comb begin
    cmp_retire_o       = result_q.retire;
    cmp_retire_o.valid = clean && result_q.retire.valid;
  end

endmodule

// ============================================================================
// mln_golden_file_props.sv : golden file properties for the proof
// ============================================================================

module mln_golden_file_props
  import mln_pkg::*;
#(
  parameter int unsigned RF_ROWS   = 4,
  parameter int unsigned CSR_WORDS = 2
) (
  input logic                                     clk_i,
  input logic                                     rst_ni,
  input logic              [            XLEN-1:0] boot_golden_pc_i,
  input logic                                     ctrl_golden_init_i,
  input logic                                     golden_ctrl_init_done_o,
  input logic                                     ctrl_golden_restore_i,
  input mln_restore_t                             golden_core_restore_o,
  input mln_golden_error_t                        golden_ctrl_error_o,
  input mln_retire_t                              cq_golden_commit_i,
  input logic                                     rf_write,
  input logic                                     init_active_q,
  input logic              [ $clog2(RF_ROWS)-1:0] rf_waddr,
  input logic              [      ECC_CODE_W-1:0] rf_wdata,
  input logic                                     wb_fix,
  input logic                                     wb_pc_q,
  input logic              [       CSR_WORDS-1:0] wb_csr_q,
  input logic              [RESTORE_TARGET_W-1:0] wb_target_q,
  input logic              [      ECC_CODE_W-1:0] fix_code
);

  localparam int unsigned CSR_BASE     = RF_ROWS;
  localparam int unsigned COUNT_TARGET = RF_ROWS + CSR_WORDS;

  // A stream with the level held and no initialisation ends this many cycles
  // after the rise at the latest: four cycles to the first word, then one
  // word a cycle
  localparam int unsigned STREAM_BOUND = COUNT_TARGET + 5;

  // ==========================================================================
  // Reference
  // ==========================================================================

  // Last committed value of every target, from the commit port alone
  logic                                   past_valid_q = 1'b0;
  mln_retire_t                            record_q;
  logic                                   record_valid_q;
  logic        [COUNT_TARGET-1:0][XLEN-1:0] shadow_q;
  logic        [            XLEN-1:0]     shadow_count_q;

  always_ff @(posedge clk_i) begin
    past_valid_q   <= 1'b1;
    record_q       <= cq_golden_commit_i;
    record_valid_q <= rst_ni && cq_golden_commit_i.valid && !ctrl_golden_init_i && golden_ctrl_init_done_o;
    if (!rst_ni || ctrl_golden_init_i || !golden_ctrl_init_done_o) begin
      shadow_q             <= '0;
      shadow_q[RESTORE_PC] <= boot_golden_pc_i;
      shadow_count_q       <= '0;
    end else if (record_valid_q) begin
      if (record_q.rd_valid && record_q.rd_index != '0) begin
        shadow_q[record_q.rd_index] <= record_q.rd_value;
      end
      if (record_q.csr_valid) begin
        shadow_q[CSR_BASE+int'(record_q.csr_slot)] <= record_q.csr_value;
      end
      if (record_q.last) begin
        shadow_q[RESTORE_PC] <= record_q.next_pc;
        shadow_count_q       <= shadow_count_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Written words
  // ==========================================================================

  // Value of a register file row once this cycle's record is written
  logic [XLEN-1:0] row_value;

  assign row_value = (record_valid_q && record_q.rd_valid && record_q.rd_index == 5'(rf_waddr))
                   ? record_q.rd_value : shadow_q[rf_waddr];

  logic [ECC_DATA_W-1:0] rf_wdata_value;
  logic                  rf_wdata_double;
  logic [ECC_DATA_W-1:0] fix_value;
  logic                  fix_double;

  /* verilator lint_off PINCONNECTEMPTY */
  mln_secded_dec u_rf_wdata_dec (
    .code_i        (rf_wdata),
    .data_o        (rf_wdata_value),
    .syndrome_o    (),
    .single_error_o(),
    .double_error_o(rf_wdata_double)
  );

  mln_secded_dec u_fix_dec (
    .code_i        (fix_code),
    .data_o        (fix_value),
    .syndrome_o    (),
    .single_error_o(),
    .double_error_o(fix_double)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Restore stream tracking
  // ==========================================================================

  logic [RESTORE_TARGET_W-1:0] next_target_q;
  logic                        ended_q;
  logic [                 7:0] waited_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !ctrl_golden_restore_i || ctrl_golden_init_i) begin
      next_target_q <= '0;
      ended_q       <= 1'b0;
      waited_q      <= '0;
    end else begin
      if (golden_core_restore_o.valid) begin
        next_target_q <= golden_core_restore_o.target + 1'b1;
      end
      if (golden_core_restore_o.last || (golden_ctrl_error_o.valid && golden_ctrl_error_o.uncorrectable)) begin
        ended_q <= 1'b1;
      end
      if (golden_ctrl_init_done_o && !ended_q && waited_q != '1) begin
        waited_q <= waited_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic checked;

  assign checked = rst_ni && past_valid_q;

  // The stream run flips two bits and checks the order only. The value run
  // flips one bit and checks the order and the values.
  always_comb begin
    if (checked) begin
`ifndef MLN_FORMAL_DOUBLE
      // a. A word changes only by a committed record, the initialisation or
      //    a correction that writes back its own value, so no write-back
      //    lands over a newer commit. Every register file write and every
      //    write-back of a PC or CSR word is checked.
      if (rf_write && !init_active_q) begin
        assert (!rf_wdata_double && rf_wdata_value == row_value);
      end
      if (wb_fix && (wb_pc_q || wb_csr_q != '0)) begin
        assert (!fix_double && fix_value == shadow_q[wb_target_q]);
      end
`endif

      // b. Targets leave in order from 0, each once, the last with the final
      //    flag, and a double error ends the stream at its own word
      if (golden_core_restore_o.valid) begin
        assert (ctrl_golden_restore_i && !ended_q);
        assert (golden_core_restore_o.target == next_target_q);
      end
      assert (golden_core_restore_o.last
              == (golden_core_restore_o.valid && golden_core_restore_o.target == COUNT_TARGET));
      if (golden_ctrl_error_o.valid && golden_ctrl_error_o.uncorrectable) begin
        assert (!golden_core_restore_o.valid && !ended_q);
        assert (golden_ctrl_error_o.target == next_target_q);
      end
      if (golden_ctrl_error_o.valid && !golden_ctrl_error_o.uncorrectable) begin
        assert (golden_core_restore_o.valid && golden_ctrl_error_o.target == golden_core_restore_o.target);
      end
      assert (waited_q <= STREAM_BOUND);

`ifndef MLN_FORMAL_DOUBLE
      // c. A restored word is the last committed value of its target
      if (golden_core_restore_o.valid) begin
        if (golden_core_restore_o.target == COUNT_TARGET) begin
          assert (golden_core_restore_o.value == shadow_count_q);
        end else begin
          assert (golden_core_restore_o.value == shadow_q[golden_core_restore_o.target]);
        end
      end
`endif
    end
  end

endmodule

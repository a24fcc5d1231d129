// ============================================================================
// mln_golden_file_checker.sv : golden file write sources and restore stream
// ============================================================================

// The checker reads only the fields that each rule needs, and its properties
// sample the reset synchronously through disable iff.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module mln_golden_file_checker
  import mln_pkg::*;
(
  input logic                        clk_i,
  input logic                        rst_ni,
  input logic [XLEN-1:0]             boot_golden_pc_i,
  input logic                        ctrl_golden_init_i,
  input logic                        golden_ctrl_init_done_o,
  input logic                        ctrl_golden_restore_i,
  input mln_restore_t                golden_core_restore_o,
  input mln_golden_error_t           golden_ctrl_error_o,
  input mln_retire_t                 cq_golden_commit_i,
  input mln_golden_scrub_req_t       scrub_golden_req_i,
  input logic                        golden_scrub_ack_o,
  input mln_event_t                  golden_scrub_event_o,
  input logic                        rf_write,
  input logic [GOLDEN_RF_IDX_W-1:0]  rf_waddr,
  input logic [ECC_CODE_W-1:0]       rf_wdata,
  input logic [ECC_CODE_W-1:0]       pc_code_q,
  input logic [ECC_CODE_W-1:0]       csr_code_q [CSR_SLOTS],
  input logic                        init_active_q,
  input logic                        commit_valid_q,
  input logic                        rd_write,
  input logic                        rf_fix,
  input logic                        wb_valid_q,
  input logic                        held_write,
  input logic                        stream_active_q,
  input logic [3:0]                  count_delta,
  input logic                        count_delta_double
);

  // Properties are laid out by hand
  // verilog_format: off

  localparam logic [RESTORE_TARGET_W-1:0] LAST_TARGET = RESTORE_COUNT;

  // Cycles from the rise of the level to the end of a stream, at most
  localparam int unsigned STREAM_BOUND = GOLDEN_WORDS + 4;

  // The count carry test moves the retire count by the backdoor
  bit check_count = 1'b1;

  initial begin
    if ($test$plusargs("GOLDEN_CHECK_NO_COUNT")) check_count = 1'b0;
  end

  // ==========================================================================
  // Reference
  // ==========================================================================

  // Last committed value of every target, from the commit port alone
  mln_retire_t                        record_q;
  logic                               record_valid_q;
  logic        [            XLEN-1:0] shadow_q         [GOLDEN_WORDS];
  logic        [RESTORE_TARGET_W-1:0] record_rd_target;

  assign record_rd_target = {1'b0, record_q.rd_file == REG_FILE_F, record_q.rd_index};

  always_ff @(posedge clk_i) begin
    record_q       <= cq_golden_commit_i;
    record_valid_q <= rst_ni && cq_golden_commit_i.valid && !ctrl_golden_init_i && golden_ctrl_init_done_o;
    if (!rst_ni || ctrl_golden_init_i || !golden_ctrl_init_done_o) begin
      for (int unsigned target = 0; target < GOLDEN_WORDS; target++) begin
        shadow_q[target] <= '0;
      end
      shadow_q[RESTORE_PC] <= boot_golden_pc_i;
    end else if (record_valid_q) begin
      if (record_q.rd_valid && record_rd_target != '0) begin
        shadow_q[record_rd_target] <= record_q.rd_value;
      end
      if (record_q.csr_valid) begin
        shadow_q[RESTORE_CSR_BASE+record_q.csr_slot] <= record_q.csr_value;
      end
      if (record_q.last) begin
        shadow_q[RESTORE_PC]    <= record_q.next_pc;
        shadow_q[RESTORE_COUNT] <= shadow_q[RESTORE_COUNT] + 1'b1;
      end
    end
  end

  // Value of a register file row once this cycle's record is written
  logic [XLEN-1:0] row_value;

  assign row_value = (record_valid_q && record_q.rd_valid && record_rd_target == RESTORE_TARGET_W'(rf_waddr))
                   ? record_q.rd_value : shadow_q[rf_waddr];

  // ==========================================================================
  // Stored words
  // ==========================================================================

  logic             [XLEN-1:0] rf_wdata_value;
  logic                        rf_wdata_double;
  logic [CSR_SLOTS:0][XLEN-1:0] flop_value;
  logic [CSR_SLOTS:0]           flop_double;

  /* verilator lint_off PINCONNECTEMPTY */
  mln_secded_dec u_rf_wdata_dec (
    .code_i        (rf_wdata),
    .data_o        (rf_wdata_value),
    .syndrome_o    (),
    .single_error_o(),
    .double_error_o(rf_wdata_double)
  );

  // Word 0 is the PC, word k the CSR slot k - 1
  for (genvar word = 0; word <= CSR_SLOTS; word++) begin : g_flop_dec
    mln_secded_dec u_dec (
      .code_i        (word == 0 ? pc_code_q : csr_code_q[word == 0 ? 0 : word-1]),
      .data_o        (flop_value[word]),
      .syndrome_o    (),
      .single_error_o(),
      .double_error_o(flop_double[word])
    );
  end
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Restore stream tracking
  // ==========================================================================

  logic [RESTORE_TARGET_W-1:0] next_target_q;
  logic                        ended_q;
  int unsigned                 waited_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !ctrl_golden_restore_i || ctrl_golden_init_i) begin
      next_target_q <= '0;
      ended_q       <= 1'b0;
      waited_q      <= 0;
    end else begin
      if (golden_core_restore_o.valid) begin
        next_target_q <= golden_core_restore_o.target + 1'b1;
      end
      if (golden_core_restore_o.last || (golden_ctrl_error_o.valid && golden_ctrl_error_o.uncorrectable)) begin
        ended_q <= 1'b1;
      end
      if (golden_ctrl_init_done_o && !ended_q) begin
        waited_q <= waited_q + 1;
      end
    end
  end

  // ==========================================================================
  // Register file writes
  // ==========================================================================

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rf_write |-> init_active_q || (rd_write && commit_valid_q) || (rf_fix && wb_valid_q) || held_write)
  else $error("golden register file written without a commit, initialisation or write-back");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rf_write && !init_active_q && !rf_fix && !held_write |-> $past(cq_golden_commit_i.valid))
  else $error("golden register file written without a committed record");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rf_fix |-> !rd_write && !init_active_q)
  else $error("scrub write-back took the port from a commit");

  // ==========================================================================
  // Retire count
  // ==========================================================================

  // A fold starts at four. Records still in flight when a restore blocks the
  // fold can add two more.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !count_delta_double |-> count_delta <= 4'd6)
  else $error("retire count delta at %0d", count_delta);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stream_active_q |-> !cq_golden_commit_i.valid)
  else $error("record committed during a restore stream");

  // ==========================================================================
  // Restore stream
  // ==========================================================================

  // A stream that has sent its last word or hit a double error sends nothing
  // more until the level drops
  logic stream_ended_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_ended_q <= 1'b0;
    end else if (!ctrl_golden_restore_i) begin
      stream_ended_q <= 1'b0;
    end else if (golden_core_restore_o.last
                 || (golden_ctrl_error_o.valid && golden_ctrl_error_o.uncorrectable)) begin
      stream_ended_q <= 1'b1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !ctrl_golden_restore_i |-> !golden_core_restore_o.valid && !golden_ctrl_error_o.valid)
  else $error("restore word while the level is low");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    golden_core_restore_o.valid |-> !stream_ended_q)
  else $error("restore word after the end of the stream");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    golden_core_restore_o.valid && !$past(golden_core_restore_o.valid) |-> golden_core_restore_o.target == RESTORE_PC)
  else $error("restore stream starts at target %0d", golden_core_restore_o.target);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    golden_core_restore_o.valid && golden_core_restore_o.target != LAST_TARGET
      |=> !ctrl_golden_restore_i
          || (golden_ctrl_error_o.valid && golden_ctrl_error_o.uncorrectable)
          || (golden_core_restore_o.valid
              && golden_core_restore_o.target == $past(golden_core_restore_o.target) + 1'b1))
  else $error("restore stream skips or repeats a target");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    golden_core_restore_o.last == (golden_core_restore_o.valid && golden_core_restore_o.target == LAST_TARGET))
  else $error("last flag not exactly on target 80");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    golden_ctrl_error_o.valid && golden_ctrl_error_o.uncorrectable |-> !golden_core_restore_o.valid)
  else $error("word with a double error sent");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    golden_ctrl_error_o.valid && !golden_ctrl_error_o.uncorrectable
      |-> golden_core_restore_o.valid && golden_core_restore_o.target == golden_ctrl_error_o.target)
  else $error("corrected error reported outside its word's cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $rose(ctrl_golden_restore_i) && golden_ctrl_init_done_o && !ctrl_golden_init_i
      |-> ##[1:4] (golden_core_restore_o.valid || golden_ctrl_error_o.valid || !ctrl_golden_restore_i))
  else $error("first restore word more than four cycles after the rise");

  // ==========================================================================
  // Write sources, stream order and restored values
  // ==========================================================================

  // A word changes only by a committed record, the initialisation or a
  // correction that writes back its own value, so no write-back lands over a
  // newer commit
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rf_write && !init_active_q |-> !rf_wdata_double && rf_wdata_value == row_value)
  else $error("golden register row %0d written with a value that is not its last commit", rf_waddr);

  for (genvar word = 0; word <= CSR_SLOTS; word++) begin : g_flop_word
    localparam int unsigned TARGET = word == 0 ? int'(RESTORE_PC) : int'(RESTORE_CSR_BASE) + word - 1;

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      golden_ctrl_init_done_o && !flop_double[word]
        |-> flop_value[word] == shadow_q[TARGET])
    else $error("golden word %0d holds a value that is not its last commit", TARGET);
  end

  // Targets leave in order from 0, each once, and a double error ends the
  // stream at its own word
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    golden_core_restore_o.valid |-> !ended_q && golden_core_restore_o.target == next_target_q)
  else $error("restore word for target %0d, expected %0d", golden_core_restore_o.target, next_target_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    golden_ctrl_error_o.valid && golden_ctrl_error_o.uncorrectable
      |-> !ended_q && golden_ctrl_error_o.target == next_target_q)
  else $error("double error reported for target %0d, expected %0d", golden_ctrl_error_o.target, next_target_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ctrl_golden_restore_i |-> waited_q <= STREAM_BOUND)
  else $error("restore stream has not ended %0d cycles after the rise", STREAM_BOUND);

  // A restored word is the last committed value of its target
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    golden_core_restore_o.valid && (check_count || golden_core_restore_o.target != RESTORE_COUNT)
      |-> golden_core_restore_o.value == shadow_q[golden_core_restore_o.target])
  else $error("target %0d restored as %h, last committed %h", $sampled(golden_core_restore_o.target),
              $sampled(golden_core_restore_o.value), $sampled(shadow_q[golden_core_restore_o.target]));

  // ==========================================================================
  // Scrub port
  // ==========================================================================

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    golden_scrub_ack_o |-> scrub_golden_req_i.valid && !ctrl_golden_restore_i && !init_active_q)
  else $error("scrub acknowledged during a restore or an initialisation");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    scrub_golden_req_i.valid |-> scrub_golden_req_i.target <= LAST_TARGET)
  else $error("scrub request for target %0d", scrub_golden_req_i.target);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    golden_scrub_event_o.valid |-> golden_scrub_event_o.kind inside {EVT_GOLDEN_SINGLE, EVT_GOLDEN_DOUBLE}
                                   && golden_scrub_event_o.way == '0 && golden_scrub_event_o.addr == '0)
  else $error("scrub event of the wrong form");

  // verilog_format: on

endmodule

// ============================================================================
// mln_golden_file.sv : committed architectural state for rollback
// ============================================================================

module mln_golden_file
  import mln_pkg::*;
  import mln_secded_pkg::*;
#(
  parameter int unsigned RF_ROWS   = GOLDEN_RF_ROWS,
  parameter int unsigned CSR_WORDS = CSR_SLOTS
) (
  input logic clk_i,
  input logic rst_ni,

  // Reset vector, written into the PC word at each initialisation
  input logic [XLEN-1:0] boot_golden_pc_i,

  // Pair control
  input  logic              ctrl_golden_init_i,
  output logic              golden_ctrl_init_done_o,
  input  logic              ctrl_golden_restore_i,
  output mln_restore_t      golden_core_restore_o,
  output mln_golden_error_t golden_ctrl_error_o,
  output logic              golden_ctrl_unusable_o,

  // Committed records from the commit queue output, at most one per cycle
  input mln_retire_t cq_golden_commit_i,

  // Scrubber
  input  mln_golden_scrub_req_t scrub_golden_req_i,
  output logic                  golden_scrub_ack_o,
  output mln_event_t            golden_scrub_event_o
);

  // ==========================================================================
  // Targets
  // ==========================================================================

  // The CSR words follow the register file rows, and the count follows them
  localparam int unsigned RF_IDX_W  = $clog2(RF_ROWS);
  localparam int unsigned CSR_IDX_W = CSR_WORDS > 1 ? $clog2(CSR_WORDS) : 1;

  localparam logic [RESTORE_TARGET_W-1:0] CSR_BASE      = RESTORE_TARGET_W'(RF_ROWS);
  localparam logic [RESTORE_TARGET_W-1:0] COUNT_TARGET  = RESTORE_TARGET_W'(RF_ROWS + CSR_WORDS);
  localparam logic [        RF_IDX_W-1:0] INIT_LAST_ROW = RF_IDX_W'(RF_ROWS - 1);

  function automatic logic is_rf_target(input logic [RESTORE_TARGET_W-1:0] target);
    return (target != RESTORE_PC) && (target < CSR_BASE);
  endfunction

  // Targets above the count are never requested, and they read the count
  function automatic logic is_count_target(input logic [RESTORE_TARGET_W-1:0] target);
    return target >= COUNT_TARGET;
  endfunction

  // Syndrome as in the decoder
  function automatic logic [ECC_CHECK_W-1:0] syndrome_of(input logic [ECC_CODE_W-1:0] code);
    logic [ECC_CHECK_W-1:0] syndrome;
    for (int unsigned i = 0; i < ECC_CHECK_W; i++) begin
      syndrome[i] = ^(code[ECC_DATA_W-1:0] & SECDED_CHECK_MASK[i]) ^ code[ECC_DATA_W+i];
    end
    return syndrome;
  endfunction

  // ==========================================================================
  // Initialisation
  // ==========================================================================

  logic                init_start;
  logic                init_active_q;
  logic [RF_IDX_W-1:0] init_row_q;

  assign init_start = ctrl_golden_init_i;

  // The block reset starts an initialisation by itself
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_active_q <= 1'b1;
      init_row_q    <= '0;
    end else if (init_start) begin
      init_active_q <= 1'b1;
      init_row_q    <= '0;
    end else if (init_active_q) begin
      init_active_q <= init_row_q != INIT_LAST_ROW;
      init_row_q    <= init_row_q + 1'b1;
    end
  end

  assign golden_ctrl_init_done_o = !init_active_q;

  // ==========================================================================
  // Commit stage
  // ==========================================================================

  logic        commit_valid_q;

  // The record's own PC is not part of the golden state
  /* verilator lint_off UNUSEDSIGNAL */
  mln_retire_t commit_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_valid_q <= 1'b0;
    end else begin
      commit_valid_q <= cq_golden_commit_i.valid && !init_start && !init_active_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cq_golden_commit_i.valid) begin
      commit_q <= cq_golden_commit_i;
    end
  end

  // Words written by the registered record
  logic                        rd_write;
  logic [RESTORE_TARGET_W-1:0] rd_target;
  logic                        csr_write;
  logic [RESTORE_TARGET_W-1:0] csr_target;
  logic                        pc_write;

  assign rd_write   = commit_valid_q && commit_q.rd_valid
                    && (commit_q.rd_file == REG_FILE_F || commit_q.rd_index != '0);
  assign rd_target  = {1'b0, commit_q.rd_file == REG_FILE_F, commit_q.rd_index};
  assign csr_write  = commit_valid_q && commit_q.csr_valid;
  assign csr_target = CSR_BASE + RESTORE_TARGET_W'(commit_q.csr_slot);
  assign pc_write   = commit_valid_q && commit_q.last;

  logic [ECC_CODE_W-1:0] rd_code;
  logic [ECC_CODE_W-1:0] csr_code;
  logic [ECC_CODE_W-1:0] pc_code;
  logic [ECC_CODE_W-1:0] boot_code;

  mln_secded_enc u_rd_enc (
    .data_i(commit_q.rd_value),
    .code_o(rd_code)
  );

  mln_secded_enc u_csr_enc (
    .data_i(commit_q.csr_value),
    .code_o(csr_code)
  );

  mln_secded_enc u_pc_enc (
    .data_i(commit_q.next_pc),
    .code_o(pc_code)
  );

  // The reset vector has an encoder of its own, so the initialisation selects
  // between finished code words
  mln_secded_enc u_boot_enc (
    .data_i(boot_golden_pc_i),
    .code_o(boot_code)
  );

  // ==========================================================================
  // Retire count
  // ==========================================================================

  logic                   count_busy;
  logic                   count_written;
  logic                   count_fix;
  logic                   count_reported;
  logic [ECC_CHECK_W-1:0] count_check_syndrome;
  logic                   count_check_single;
  logic                   count_check_double;
  logic [       XLEN-1:0] count_sum;
  logic [ECC_CHECK_W-1:0] count_sum_syndrome;
  logic                   count_sum_single;
  logic                   count_sum_double;

  // The count is cleared over the initialisation from the cycle after the
  // pulse, which keeps the pulse off its wide registers. The initialisation
  // rewrites whatever the count writes in the cycle of the pulse.
  mln_golden_count u_count (
    .clk_i                      (clk_i),
    .rst_ni                     (rst_ni),
    .file_count_init_i          (init_active_q),
    .file_count_increment_i     (pc_write),
    .file_count_fold_block_i    (ctrl_golden_restore_i),
    .file_count_fix_i           (count_fix),
    .file_count_reported_i      (count_reported),
    .count_file_busy_o          (count_busy),
    .count_file_written_o       (count_written),
    .count_file_check_syndrome_o(count_check_syndrome),
    .count_file_check_single_o  (count_check_single),
    .count_file_check_double_o  (count_check_double),
    .count_file_sum_o           (count_sum),
    .count_file_sum_syndrome_o  (count_sum_syndrome),
    .count_file_sum_single_o    (count_sum_single),
    .count_file_sum_double_o    (count_sum_double)
  );

  // Words written in this cycle by the registered record and the count
  typedef struct packed {
    logic                        rd;
    logic [RESTORE_TARGET_W-1:0] rd_target;
    logic                        csr;
    logic [RESTORE_TARGET_W-1:0] csr_target;
    logic                        pc;
    logic                        count;
  } commit_writes_t;

  commit_writes_t commit_writes;

  assign commit_writes = '{
    rd:         rd_write,
    rd_target:  rd_target,
    csr:        csr_write,
    csr_target: csr_target,
    pc:         pc_write,
    count:      count_written
  };

  // A scrub write-back is cancelled by any commit write to its word from the
  // cycle of the scrub read on
  function automatic logic commit_hits(input commit_writes_t writes,
                                       input logic [RESTORE_TARGET_W-1:0] target);
    return (writes.rd && target == writes.rd_target)
        || (writes.csr && target == writes.csr_target)
        || (writes.pc && target == RESTORE_PC)
        || (writes.count && is_count_target(target));
  endfunction

  // ==========================================================================
  // Restore sequencing
  // ==========================================================================

  logic                        stream_active_q;
  logic                        stream_done_q;
  logic [RESTORE_TARGET_W-1:0] stream_target_q;
  logic                        stream_quiet;
  logic                        stream_start;
  logic                        stream_issue;
  logic [RESTORE_TARGET_W-1:0] stream_issue_target;
  logic                        stream_stop;
  logic                        stream_cut_q;

  logic                        read_valid_q;
  logic                        wb_valid_q;
  logic                        held_valid_q;
  logic [RESTORE_TARGET_W-1:0] wb_target_q;

  // The first word waits for every write in flight, so the stream reads the
  // state of the last committed instruction. A held register write-back lands
  // in the first cycle of the stream, which reads the PC, because nothing else
  // writes the register file then.
  assign stream_quiet = !commit_valid_q && !count_busy && !read_valid_q && !wb_valid_q
                      && !init_active_q;
  // An initialisation pulse clears the stream state and the read stage, so it
  // need not hold back the issue itself
  assign stream_start = ctrl_golden_restore_i && !stream_active_q && !stream_done_q && stream_quiet;
  assign stream_issue = ctrl_golden_restore_i && (stream_active_q || stream_start);
  assign stream_issue_target = stream_active_q ? stream_target_q : RESTORE_PC;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_active_q <= 1'b0;
      stream_done_q   <= 1'b0;
      stream_target_q <= '0;
    end else if (!ctrl_golden_restore_i || init_start) begin
      stream_active_q <= 1'b0;
      stream_done_q   <= 1'b0;
      stream_target_q <= '0;
    end else if (stream_cut_q) begin
      stream_active_q <= 1'b0;
      stream_done_q   <= 1'b1;
    end else if (stream_issue) begin
      stream_active_q <= stream_issue_target != COUNT_TARGET;
      stream_done_q   <= stream_issue_target == COUNT_TARGET;
      stream_target_q <= stream_issue_target + 1'b1;
    end
  end

  // ==========================================================================
  // Scrub acknowledge
  // ==========================================================================

  logic scrub_ack;

  assign scrub_ack = scrub_golden_req_i.valid && !ctrl_golden_restore_i && !init_active_q
                   && !init_start;
  assign golden_scrub_ack_o = scrub_ack;

  // ==========================================================================
  // Read issue
  // ==========================================================================

  logic                        read_issue;
  logic [RESTORE_TARGET_W-1:0] read_issue_target;
  logic [      ECC_CODE_W-1:0] pc_code_q;
  logic [      ECC_CODE_W-1:0] csr_code_q [CSR_WORDS];

  assign read_issue        = stream_issue || scrub_ack;
  // The level selects the target because the scrubber is never served while
  // it is high
  assign read_issue_target = ctrl_golden_restore_i ? stream_issue_target : scrub_golden_req_i.target;

  logic                        read_scrub_q;
  logic                        read_stream_q;
  logic                        read_cancel_q;
  logic [RESTORE_TARGET_W-1:0] read_target_q;
  logic                        read_rf_q;
  logic                        read_rf_syndrome_q;
  logic                        read_count_q;
  logic [      ECC_CODE_W-1:0] read_flop_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= (scrub_ack || (stream_issue && !stream_cut_q)) && !init_start;
    end
  end

  // A stream read, as read_valid_q without the scrub reads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_stream_q <= 1'b0;
    end else begin
      read_stream_q <= stream_issue && !stream_cut_q && !init_start;
    end
  end

  // The read stage loads in every cycle, which keeps the pair control off the
  // enables of its wide registers. Only a cycle with read_valid_q uses it.
  always_ff @(posedge clk_i) begin
    read_scrub_q       <= scrub_ack;
    read_cancel_q      <= scrub_ack && commit_hits(commit_writes, read_issue_target);
    read_target_q      <= read_issue_target;
    read_rf_q          <= is_rf_target(read_issue_target);
    read_rf_syndrome_q <= is_rf_target(read_issue_target);
    read_count_q       <= is_count_target(read_issue_target);
    read_flop_word_q   <= (read_issue_target == RESTORE_PC) ? pc_code_q
                                                            : csr_code_q[read_issue_target[CSR_IDX_W-1:0]];
  end

  // ==========================================================================
  // Register file
  // ==========================================================================

  logic                  rf_write;
  logic [  RF_IDX_W-1:0] rf_waddr;
  logic [ECC_CODE_W-1:0] rf_wdata;
  logic [ECC_CODE_W-1:0] rf_rdata;
  logic                  rf_fix;
  logic [ECC_CODE_W-1:0] fix_code;
  logic [  RF_IDX_W-1:0] held_row_q;
  logic [ECC_CODE_W-1:0] held_code_q;
  logic                  held_write;

  always_comb begin
    rf_write = 1'b1;
    rf_waddr = wb_target_q[RF_IDX_W-1:0];
    rf_wdata = fix_code;
    if (init_active_q) begin
      rf_waddr = init_row_q;
      rf_wdata = '0;
    end else if (rd_write) begin
      rf_waddr = rd_target[RF_IDX_W-1:0];
      rf_wdata = rd_code;
    end else if (!rf_fix && held_valid_q) begin
      rf_waddr = held_row_q;
      rf_wdata = held_code_q;
    end else begin
      rf_write = rf_fix;
    end
  end

  assign held_write = held_valid_q && !init_active_q && !rd_write && !rf_fix;

  mln_rf_1r1w #(
    .DEPTH(RF_ROWS),
    .WIDTH(ECC_CODE_W)
  ) u_rf (
    .clk_i  (clk_i),
    .re_i   (read_issue && is_rf_target(read_issue_target)),
    .raddr_i(read_issue_target[RF_IDX_W-1:0]),
    .rdata_o(rf_rdata),
    .we_i   (rf_write),
    .waddr_i(rf_waddr),
    .wdata_i(rf_wdata)
  );

  // ==========================================================================
  // Check stage
  // ==========================================================================

  logic [ ECC_DATA_W-1:0] check_word;
  logic [ ECC_DATA_W-1:0] check_data;
  logic [ECC_CHECK_W-1:0] check_syndrome;
  logic [ ECC_DATA_W-1:0] check_mask;
  logic                   check_single;
  logic                   check_double;

  /* verilator lint_off UNUSEDSIGNAL */
  logic [ECC_CHECK_W-1:0] mask_syndrome;
  /* verilator lint_on UNUSEDSIGNAL */

  // Each source has its own syndrome tree and only the syndrome is selected,
  // so the select of the 72-bit word mux stays off the paths into the flags
  // and the correction. A copy of read_rf_q drives the syndrome select alone.
  assign check_word     = read_rf_q ? rf_rdata[ECC_DATA_W-1:0] : read_flop_word_q[ECC_DATA_W-1:0];
  assign check_syndrome = read_rf_syndrome_q ? syndrome_of(rf_rdata) : syndrome_of(read_flop_word_q);

  // A code word of zero data and check bits s has the syndrome s. Its decode
  // gives the error flags and the correction mask of any word with syndrome s.
  mln_secded_dec u_check_dec (
    .code_i        ({check_syndrome, ECC_DATA_W'(0)}),
    .data_o        (check_mask),
    .syndrome_o    (mask_syndrome),
    .single_error_o(check_single),
    .double_error_o(check_double)
  );

  assign check_data = check_word ^ check_mask;

  // The stream takes the full count, the scrubber checks base and delta
  logic                   stream_word;
  logic                   scrub_word;
  logic [ ECC_DATA_W-1:0] word_data;
  logic [ECC_CHECK_W-1:0] word_syndrome;
  logic                   word_error;
  logic                   word_single;
  logic                   word_double;

  // Once a double error has cut the stream, the words still in flight are
  // dropped
  assign stream_word = read_valid_q && !read_scrub_q && !stream_cut_q;
  assign scrub_word  = read_valid_q && read_scrub_q;

  // A nonzero syndrome is an error of either kind, which spares the column
  // match on the paths into the report and event flags
  always_comb begin
    word_data     = check_data;
    word_syndrome = check_syndrome;
    word_error    = |check_syndrome;
    word_single   = check_single;
    word_double   = check_double;
    if (read_count_q && read_scrub_q) begin
      word_syndrome = count_check_syndrome;
      word_error    = count_check_single || count_check_double;
      word_single   = count_check_single;
      word_double   = count_check_double;
    end else if (read_count_q) begin
      word_data     = count_sum;
      word_syndrome = count_sum_syndrome;
      word_error    = count_sum_single || count_sum_double;
      word_single   = count_sum_single;
      word_double   = count_sum_double;
    end
  end

  // The cut is registered, which keeps the check off the issue logic. The
  // two words issued behind the double error never leave the check stage.
  assign stream_stop = stream_word && word_double && ctrl_golden_restore_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_cut_q <= 1'b0;
    end else if (init_start || !ctrl_golden_restore_i) begin
      stream_cut_q <= 1'b0;
    end else if (stream_stop) begin
      stream_cut_q <= 1'b1;
    end
  end

  // A count error corrected by a fold or a count is reported by one read
  assign count_reported = read_count_q && (scrub_word || (stream_word && ctrl_golden_restore_i))
                        && !init_start;

  // ==========================================================================
  // Restore port
  // ==========================================================================

  logic                        restore_send;
  logic                        restore_valid_q;
  logic                        restore_last_q;
  logic [RESTORE_TARGET_W-1:0] restore_target_q;
  logic [            XLEN-1:0] restore_value_q;

  logic                        error_send;
  logic                        error_valid_q;
  logic                        error_double_q;
  logic [RESTORE_TARGET_W-1:0] error_target_q;
  logic [     ECC_CHECK_W-1:0] error_syndrome_q;

  assign restore_send = stream_word && !word_double && ctrl_golden_restore_i && !init_start;
  assign error_send   = stream_word && word_error && ctrl_golden_restore_i && !init_start;

  // The output words are reset too, because the shadow delay line copies
  // every field of the port from the first cycle on
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restore_valid_q <= 1'b0;
      restore_last_q  <= 1'b0;
      error_valid_q   <= 1'b0;
    end else begin
      restore_valid_q <= restore_send;
      restore_last_q  <= restore_send && read_count_q;
      error_valid_q   <= error_send;
    end
  end

  // The words load for every stream read, the ones dropped behind a double
  // error included, and only the valid flags depend on the check. The enable
  // comes straight from a flop of its own, which keeps the decoder and the
  // cut off the enables.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restore_target_q <= '0;
      restore_value_q  <= '0;
      error_double_q   <= 1'b0;
      error_target_q   <= '0;
      error_syndrome_q <= '0;
    end else if (read_stream_q) begin
      restore_target_q <= read_target_q;
      restore_value_q  <= word_data;
      error_double_q   <= word_double;
      error_target_q   <= read_target_q;
      error_syndrome_q <= word_syndrome;
    end
  end

  // The flags also see the level in their own cycle, so no word reaches the
  // cores once the level has dropped
  always_comb begin
    golden_core_restore_o.valid  = restore_valid_q && ctrl_golden_restore_i;
    golden_core_restore_o.last   = restore_last_q && ctrl_golden_restore_i;
    golden_core_restore_o.target = restore_target_q;
    golden_core_restore_o.value  = restore_value_q;

    golden_ctrl_error_o.valid         = error_valid_q && ctrl_golden_restore_i;
    golden_ctrl_error_o.uncorrectable = error_double_q;
    golden_ctrl_error_o.target        = error_target_q;
    golden_ctrl_error_o.syndrome      = error_syndrome_q;
  end

  // ==========================================================================
  // Scrub findings and write-back
  // ==========================================================================

  logic                        scrub_found;
  logic                        wb_found;
  logic                        unusable_q;
  logic                        event_valid_q;
  logic                        event_double_q;
  logic [     ECC_CHECK_W-1:0] event_syndrome_q;

  logic                        wb_stream_q;
  logic                        wb_cancel_q;
  logic [      ECC_DATA_W-1:0] wb_data_q;
  logic                        wb_rf_q;
  logic                        wb_pc_q;
  logic                        wb_count_q;
  logic [       CSR_WORDS-1:0] wb_csr_q;
  logic                        wb_fix;

  assign scrub_found = scrub_word && word_error && !init_start;

  // A single error is written back in place when a scrub read finds it and
  // when a restore stream reports it. Nothing commits during RESTORE, and the
  // register file write port is free while the stream reads. A stream
  // write-back needs the level in its own cycle too, as the report does, so
  // that no error is corrected without being reported.
  assign wb_found = (scrub_word || (stream_word && ctrl_golden_restore_i)) && word_single
                  && !init_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q    <= 1'b0;
      event_valid_q <= 1'b0;
    end else begin
      wb_valid_q    <= wb_found;
      event_valid_q <= scrub_found;
    end
  end

  // As for the stream, only the valid flags depend on the check
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_double_q   <= 1'b0;
      event_syndrome_q <= '0;
    end else if (scrub_word) begin
      event_double_q   <= word_double;
      event_syndrome_q <= word_syndrome;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_target_q <= '0;
    end else if (read_valid_q) begin
      wb_target_q <= read_target_q;
    end
  end

  // The word kind is decoded here, so the write-back enables of the flop
  // words come straight from flops
  always_ff @(posedge clk_i) begin
    if (read_valid_q) begin
      wb_stream_q <= !read_scrub_q;
      wb_cancel_q <= read_cancel_q || commit_hits(commit_writes, read_target_q);
      wb_data_q   <= word_data;
      wb_rf_q     <= read_rf_q;
      wb_pc_q     <= read_target_q == RESTORE_PC;
      wb_count_q  <= read_count_q;
      for (int unsigned slot = 0; slot < CSR_WORDS; slot++) begin
        wb_csr_q[slot] <= read_target_q == CSR_BASE + RESTORE_TARGET_W'(slot);
      end
    end
  end

  always_comb begin
    golden_scrub_event_o          = '0;
    golden_scrub_event_o.valid    = event_valid_q;
    golden_scrub_event_o.kind     = event_double_q ? EVT_GOLDEN_DOUBLE : EVT_GOLDEN_SINGLE;
    golden_scrub_event_o.syndrome = event_syndrome_q;
    golden_scrub_event_o.set      = wb_target_q;
  end

  // A commit in the write-back cycle wins its own word. It also keeps the
  // register file port, and a register write-back that meets one is dropped.
  // The count gives its own writes of the base and the delta priority over a
  // fix, and every word gives the initialisation priority.
  assign wb_fix    = wb_valid_q && !wb_cancel_q && (!wb_stream_q || ctrl_golden_restore_i);
  assign rf_fix    = wb_fix && wb_rf_q && !rd_write;
  assign count_fix = wb_fix && wb_count_q;

  mln_secded_enc u_fix_enc (
    .data_i(wb_data_q),
    .code_o(fix_code)
  );

  // A register write-back that loses the port to a record for another
  // register waits here for a cycle without a register write. A record for
  // its own register cancels it. One write-back waits at a time, and a second
  // one that loses the port meanwhile is dropped.
  logic rf_fix_blocked;

  assign rf_fix_blocked = wb_fix && wb_rf_q && rd_write
                        && (rd_target[RF_IDX_W-1:0] != wb_target_q[RF_IDX_W-1:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
    end else if (init_start || init_active_q) begin
      held_valid_q <= 1'b0;
    end else if (held_valid_q) begin
      held_valid_q <= !held_write && !(rd_write && rd_target[RF_IDX_W-1:0] == held_row_q);
    end else begin
      held_valid_q <= rf_fix_blocked;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!held_valid_q) begin
      held_row_q  <= wb_target_q[RF_IDX_W-1:0];
      held_code_q <= fix_code;
    end
  end

  // ==========================================================================
  // Unusable flag
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unusable_q <= 1'b0;
    end else if (init_start) begin
      unusable_q <= 1'b0;
    end else if (event_valid_q && event_double_q) begin
      unusable_q <= 1'b1;
    end
  end

  assign golden_ctrl_unusable_o = unusable_q;

  // ==========================================================================
  // PC and CSR words
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    if (init_active_q) begin
      pc_code_q <= boot_code;
    end else if (pc_write) begin
      pc_code_q <= pc_code;
    end else if (wb_fix && wb_pc_q) begin
      pc_code_q <= fix_code;
    end
  end

  for (genvar slot = 0; slot < CSR_WORDS; slot++) begin : g_csr
    localparam logic [RESTORE_TARGET_W-1:0] TARGET = RESTORE_TARGET_W'(int'(CSR_BASE) + slot);

    always_ff @(posedge clk_i) begin
      if (init_active_q) begin
        csr_code_q[slot] <= '0;
      end else if (csr_write && csr_target == TARGET) begin
        csr_code_q[slot] <= csr_code;
      end else if (wb_fix && wb_csr_q[slot]) begin
        csr_code_q[slot] <= fix_code;
      end
    end
  end

endmodule

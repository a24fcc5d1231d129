// ============================================================================
// mln_golden_file_formal.sv : proof harness for the golden file
// ============================================================================

module mln_golden_file_formal
  import mln_pkg::*;
#(
  parameter int unsigned RF_ROWS   = 4,
  parameter int unsigned CSR_WORDS = 2
) (
  input logic                  clk_i,
  input logic                  rst_ni,
  input logic                  boot_pc_i,
  input logic                  flip_first_i,
  input logic [           6:0] flip_first_position_i,
  input logic                  flip_second_i,
  input logic [           6:0] flip_second_position_i,
  input logic                  ctrl_golden_init_i,
  input logic                  ctrl_golden_restore_i,
  input mln_retire_t           record_i,
  input logic                  rd_value_i,
  input logic                  csr_value_i,
  input logic                  next_pc_i,
  input mln_golden_scrub_req_t scrub_golden_req_i
);

  localparam int unsigned COUNT_TARGET = RF_ROWS + CSR_WORDS;

  // ==========================================================================
  // Values
  // ==========================================================================

  // Every value is one of two dense constants, which differ in every bit.
  // The solver then needs no parity reasoning over free data bits, while a
  // flip may still hit any of the 72 bits of a word.
  localparam logic [1:0][XLEN-1:0] VALUES = {64'hF0E1_D2C3_B4A5_9687, 64'h0F1E_2D3C_4B5A_6978};

  logic [XLEN-1:0] boot_pc;
  mln_retire_t     commit;

  always_comb begin
    boot_pc          = VALUES[boot_pc_i];
    commit           = record_i;
    commit.rd_value  = VALUES[rd_value_i];
    commit.csr_value = VALUES[csr_value_i];
    commit.next_pc   = VALUES[next_pc_i];
  end

  // ==========================================================================
  // Design
  // ==========================================================================

  logic              init_done;
  mln_restore_t      restore;
  mln_golden_error_t restore_error;
  logic              unusable;
  logic              scrub_ack;
  mln_event_t        scrub_event;

  mln_golden_file_bind u_bind ();

  mln_golden_file #(
    .RF_ROWS  (RF_ROWS),
    .CSR_WORDS(CSR_WORDS)
  ) u_golden_file (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .boot_golden_pc_i       (boot_pc),
    .ctrl_golden_init_i     (ctrl_golden_init_i),
    .golden_ctrl_init_done_o(init_done),
    .ctrl_golden_restore_i  (ctrl_golden_restore_i),
    .golden_core_restore_o  (restore),
    .golden_ctrl_error_o    (restore_error),
    .golden_ctrl_unusable_o (unusable),
    .cq_golden_commit_i     (commit),
    .scrub_golden_req_i     (scrub_golden_req_i),
    .golden_scrub_ack_o     (scrub_ack),
    .golden_scrub_event_o   (scrub_event)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================

  // Bits flipped in every word written in this cycle
  logic [ECC_CODE_W-1:0] flip;

  assign flip = (ECC_CODE_W'(flip_first_i) << flip_first_position_i)
              ^ (ECC_CODE_W'(flip_second_i) << flip_second_position_i);

  logic started_q = 1'b0;
  logic flipped_q = 1'b0;
  logic boot_pc_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    flipped_q <= flipped_q || flip_first_i;
    boot_pc_q <= boot_pc_i;
  end

  always_comb begin
    // Reset in the first cycle only, and a fixed reset vector
    assume (rst_ni == started_q);
    if (started_q) begin
      assume (boot_pc_i == boot_pc_q);
    end

    // One upset in the value run, any number in the stream run
    assume (flip_first_position_i < ECC_CODE_W && flip_second_position_i < ECC_CODE_W);
`ifndef MLN_FORMAL_DOUBLE
    assume (!flip_second_i);
    assume (!(flip_first_i && flipped_q));
`endif

    // Records write only the words of the reduced file, and none arrives
    // while the restore level is high, as the pair is drained by then
    if (commit.valid) begin
      assume (!ctrl_golden_restore_i);
      assume (!commit.rd_valid || (commit.rd_file == REG_FILE_X && commit.rd_index < RF_ROWS));
      assume (!commit.csr_valid || commit.csr_slot < CSR_WORDS);
    end

    if (scrub_golden_req_i.valid) begin
      assume (scrub_golden_req_i.target <= COUNT_TARGET);
    end
  end

endmodule

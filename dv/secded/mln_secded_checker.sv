// ============================================================================
// mln_secded_checker.sv : SECDED and parity properties against the reference
// ============================================================================

module mln_secded_checker
  import mln_pkg::*;
  import mln_ecc_ref_pkg::*;
(
    input logic                   clk_i,
    input logic [ ECC_DATA_W-1:0] data_i,
    input logic [            1:0] flip_count_i,
    input logic [            6:0] flip_first_i,
    input logic [            6:0] flip_second_i,
    input logic [ ECC_CODE_W-1:0] code_i,
    input logic [ ECC_CODE_W-1:0] received_i,
    input logic [ ECC_DATA_W-1:0] dec_data_i,
    input logic [ECC_CHECK_W-1:0] dec_syndrome_i,
    input logic                   dec_single_i,
    input logic                   dec_double_i,
    input logic [ ECC_CODE_W-1:0] raw_code_i,
    input logic [ ECC_DATA_W-1:0] raw_data_i,
    input logic [ECC_CHECK_W-1:0] raw_syndrome_i,
    input logic                   raw_single_i,
    input logic                   raw_double_i,
    input logic [      TAG_W-1:0] tag_i,
    input logic                   parity_i,
    input logic [TAG_ENTRY_W-1:0] entry_i,
    input logic                   entry_error_i
);

  // The proofs take only clocked properties of one expression, so every
  // implication below is written as !a || b.

  // ==========================================================================
  // Legal stimulus
  // ==========================================================================

  flip_count_legal :
  assume property (@(posedge clk_i) flip_count_i <= 2'd2);

  flip_first_legal :
  assume property (@(posedge clk_i) flip_count_i == 2'd0 || flip_first_i < 7'(ECC_CODE_W));

  flip_second_legal :
  assume property (@(posedge clk_i) flip_count_i != 2'd2 ||
                   (flip_second_i < 7'(ECC_CODE_W) && flip_second_i != flip_first_i));

  // ==========================================================================
  // Encoder and syndrome
  // ==========================================================================

  encode_matches_ref :
  assert property (@(posedge clk_i) code_i == ref_encode(data_i));

  syndrome_matches_ref :
  assert property (@(posedge clk_i) dec_syndrome_i == ref_syndrome(received_i));

  raw_syndrome_matches_ref :
  assert property (@(posedge clk_i) raw_syndrome_i == ref_syndrome(raw_code_i));

  // ==========================================================================
  // Any received word
  // ==========================================================================

  raw_data_matches_ref :
  assert property (@(posedge clk_i) raw_data_i == ref_correct(raw_code_i));

  raw_single_matches_ref :
  assert property (@(posedge clk_i) raw_single_i == (ref_error_position(raw_code_i) >= 0));

  raw_double_matches_ref :
  assert property (@(posedge clk_i) raw_double_i == (ref_syndrome(
      raw_code_i
  ) != '0 && ref_error_position(
      raw_code_i
  ) < 0));

  // ==========================================================================
  // Flips of a valid codeword
  // ==========================================================================

  no_flip_clean :
  assert property (@(posedge clk_i) flip_count_i != 2'd0 ||
                   (dec_data_i == data_i && dec_syndrome_i == '0 && !dec_single_i && !dec_double_i));

  single_flip_corrected :
  assert property (@(posedge clk_i) flip_count_i != 2'd1 ||
                   (dec_data_i == data_i && dec_single_i && !dec_double_i));

  double_flip_detected :
  assert property (@(posedge clk_i) flip_count_i != 2'd2 || (dec_double_i && !dec_single_i));

  // ==========================================================================
  // Tag parity
  // ==========================================================================

  parity_matches_ref :
  assert property (@(posedge clk_i) parity_i == ref_tag_parity(tag_i));

  entry_error_matches_ref :
  assert property (@(posedge clk_i) entry_error_i == ref_entry_error(entry_i));

endmodule

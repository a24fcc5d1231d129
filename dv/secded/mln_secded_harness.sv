// ============================================================================
// mln_secded_harness.sv : encoder, bit flips and decoders under test
// ============================================================================

module mln_secded_harness
  import mln_pkg::*;
(
    input  logic                   clk_i,
    input  logic [ ECC_DATA_W-1:0] data_i,
    input  logic [            1:0] flip_count_i,
    input  logic [            6:0] flip_first_i,
    input  logic [            6:0] flip_second_i,
    input  logic [ ECC_CODE_W-1:0] raw_code_i,
    input  logic [      TAG_W-1:0] tag_i,
    input  logic [TAG_ENTRY_W-1:0] entry_i,
    output logic [ ECC_DATA_W-1:0] data_o,
    output logic                   single_error_o,
    output logic                   double_error_o,
    output logic                   raw_single_error_o,
    output logic                   raw_double_error_o,
    output logic                   parity_o,
    output logic                   entry_error_o
);

  logic [ ECC_CODE_W-1:0] code;
  logic [ ECC_CODE_W-1:0] flip_mask;
  logic [ ECC_CODE_W-1:0] received;
  logic [ECC_CHECK_W-1:0] syndrome;
  logic [ ECC_DATA_W-1:0] raw_data;
  logic [ECC_CHECK_W-1:0] raw_syndrome;

  // Encode and flip
  mln_secded_enc u_enc (
      .data_i(data_i),
      .code_o(code)
  );

  always_comb begin
    flip_mask = '0;
    if (flip_count_i != 2'd0) begin
      flip_mask = flip_mask | (ECC_CODE_W'(1) << flip_first_i);
    end
    if (flip_count_i == 2'd2) begin
      flip_mask = flip_mask | (ECC_CODE_W'(1) << flip_second_i);
    end
  end

  assign received = code ^ flip_mask;

  // Decode the flipped codeword
  mln_secded_dec u_dec (
      .code_i        (received),
      .data_o        (data_o),
      .syndrome_o    (syndrome),
      .single_error_o(single_error_o),
      .double_error_o(double_error_o)
  );

  // Decode any word
  mln_secded_dec u_dec_raw (
      .code_i        (raw_code_i),
      .data_o        (raw_data),
      .syndrome_o    (raw_syndrome),
      .single_error_o(raw_single_error_o),
      .double_error_o(raw_double_error_o)
  );

  // Tag parity
  mln_tag_parity u_tag_parity (
      .tag_i   (tag_i),
      .parity_o(parity_o)
  );

  mln_tag_parity_check u_tag_parity_check (
      .entry_i(entry_i),
      .error_o(entry_error_o)
  );

endmodule

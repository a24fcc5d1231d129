// ============================================================================
// mln_secded_dec.sv : (72,64) SECDED decoder and corrector
// ============================================================================

module mln_secded_dec
  import mln_pkg::*;
  import mln_secded_pkg::*;
(
    input  logic [ ECC_CODE_W-1:0] code_i,
    output logic [ ECC_DATA_W-1:0] data_o,
    output logic [ECC_CHECK_W-1:0] syndrome_o,
    output logic                   single_error_o,
    output logic                   double_error_o
);

  logic [ECC_CHECK_W-1:0] syndrome;
  logic [ ECC_CODE_W-1:0] column_hit;

  // Syndrome
  for (genvar i = 0; i < ECC_CHECK_W; i++) begin : g_syndrome
    assign syndrome[i] = ^(code_i[ECC_DATA_W-1:0] & SECDED_CHECK_MASK[i]) ^ code_i[ECC_DATA_W+i];
  end

  // Column match
  for (genvar p = 0; p < ECC_CODE_W; p++) begin : g_column
    assign column_hit[p] = syndrome == SECDED_COLUMN[p];
  end

  // Correction and flags
  // A nonzero syndrome that matches no column is reported as a double error,
  // which also covers the odd-weight syndromes that the code leaves unused.
  assign data_o         = code_i[ECC_DATA_W-1:0] ^ column_hit[ECC_DATA_W-1:0];
  assign syndrome_o     = syndrome;
  assign single_error_o = |column_hit;
  assign double_error_o = |syndrome & ~single_error_o;

endmodule

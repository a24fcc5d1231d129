// ============================================================================
// mln_secded_enc_flip.sv : proof stand-in encoder with free bit flips
// ============================================================================

// Every word this encoder produces in the golden file is stored, so a flip at
// its output stands for an upset of the stored word after its write. The
// pattern is a free input of the harness, shared by all encoders in a cycle.
module mln_secded_enc
  import mln_pkg::*;
  import mln_secded_pkg::*;
(
  input  logic [ECC_DATA_W-1:0] data_i,
  output logic [ECC_CODE_W-1:0] code_o
);

  logic [ECC_CHECK_W-1:0] check;

  for (genvar i = 0; i < ECC_CHECK_W; i++) begin : g_check
    assign check[i] = ^(data_i & SECDED_CHECK_MASK[i]);
  end

  assign code_o = {check, data_i} ^ mln_golden_file_formal.flip;

endmodule

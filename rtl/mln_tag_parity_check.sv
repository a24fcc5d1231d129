// ============================================================================
// mln_tag_parity_check.sv : parity error flag of a tag entry
// ============================================================================

module mln_tag_parity_check
  import mln_pkg::*;
(
    input  logic [TAG_ENTRY_W-1:0] entry_i,
    output logic                   error_o
);

  assign error_o = ^entry_i;

endmodule

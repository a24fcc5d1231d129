// ============================================================================
// mln_tag_parity.sv : even parity bit of a cache tag
// ============================================================================

module mln_tag_parity
  import mln_pkg::*;
(
    input  logic [TAG_W-1:0] tag_i,
    output logic             parity_o
);

  assign parity_o = ^tag_i;

endmodule

// ============================================================================
// mln_tag_parity_formal.sv : parity trees against the bit-serial reference
// ============================================================================

module mln_tag_parity_formal
  import mln_pkg::*;
  import mln_ecc_ref_pkg::*;
(
    input  logic [      TAG_W-1:0] tag_i,
    input  logic [TAG_ENTRY_W-1:0] entry_i,
    output logic                   parity_o,
    output logic                   error_o
);

  mln_tag_parity u_tag_parity (
      .tag_i   (tag_i),
      .parity_o(parity_o)
  );

  mln_tag_parity_check u_tag_parity_check (
      .entry_i(entry_i),
      .error_o(error_o)
  );

  // Round trip of a stored entry
  logic round_trip_error;

  mln_tag_parity_check u_round_trip (
      .entry_i({parity_o, tag_i}),
      .error_o(round_trip_error)
  );

  always_comb begin
    parity_matches_ref : assert (parity_o == ref_tag_parity(tag_i));
    error_matches_ref : assert (error_o == ref_entry_error(entry_i));
    round_trip_clean : assert (!round_trip_error);
  end

endmodule

# Run from the repository root; -d places the work folder.

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --top mln_tag_parity_formal mln_pkg.sv mln_tag_parity.sv mln_tag_parity_check.sv mln_ecc_ref_pkg.sv mln_tag_parity_formal.sv
prep -top mln_tag_parity_formal

[files]
rtl/mln_pkg.sv
rtl/mln_tag_parity.sv
rtl/mln_tag_parity_check.sv
dv/secded/mln_ecc_ref_pkg.sv
formal/parity/mln_tag_parity_formal.sv

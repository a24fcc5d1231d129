# Run from the repository root; -d or --prefix places the work folder.

[options]
mode prove
# The clocked assertions are sampled one step late, so a depth of 2 lets the
# base case reach them and a failing design ends as FAIL, not UNKNOWN.
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -f proof.f --top mln_secded_harness
prep -top mln_secded_harness

[file proof.f]
mln_pkg.sv
mln_secded_pkg.sv
mln_secded_enc.sv
mln_secded_dec.sv
mln_tag_parity.sv
mln_tag_parity_check.sv
mln_ecc_ref_pkg.sv
mln_secded_harness.sv
mln_secded_checker.sv
mln_secded_bind.sv

[files]
rtl/mln_pkg.sv
rtl/mln_secded_pkg.sv
rtl/mln_secded_enc.sv
rtl/mln_secded_dec.sv
rtl/mln_tag_parity.sv
rtl/mln_tag_parity_check.sv
dv/secded/mln_ecc_ref_pkg.sv
dv/secded/mln_secded_harness.sv
dv/secded/mln_secded_checker.sv
dv/secded/mln_secded_bind.sv

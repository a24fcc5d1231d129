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
dv/secded/mln_secded_tb.sv

--timescale 1ns/1ps
rtl/mln_pkg.sv
rtl/mln_secded_pkg.sv
rtl/mln_secded_enc.sv
rtl/mln_secded_dec.sv
rtl/mln_rf_1r1w.sv
rtl/mln_golden_count.sv
rtl/mln_golden_file.sv
rtl/mln_golden_file_checker.sv
dv/secded/mln_ecc_ref_pkg.sv
dv/golden/mln_golden_file_binds.sv
dv/cover/mln_golden_file_cover.sv
dv/cover/mln_cover_binds.sv
dv/golden/mln_golden_file_tb.sv

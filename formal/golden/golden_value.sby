# Run from the repository root; the work folder goes where -d points.
# Two register file rows and one CSR slot, one upset of one bit in a word
# written. Bounded proof of depth 11: reset, the 2-cycle initialisation and
# a commit and a whole 4-word restore stream fit in it.

[options]
mode bmc
depth 11

[engines]
smtbmc yices

[script]
read_slang -G RF_ROWS=2 -G CSR_WORDS=1 --top mln_golden_file_formal mln_pkg.sv mln_secded_pkg.sv mln_secded_enc_flip.sv mln_secded_dec.sv mln_rf_1r1w_flops.sv mln_golden_count.sv mln_golden_file.sv mln_golden_file_props.sv mln_golden_file_bind.sv mln_golden_file_formal.sv
prep -top mln_golden_file_formal

[files]
rtl/mln_pkg.sv
rtl/mln_secded_pkg.sv
formal/golden/mln_secded_enc_flip.sv
rtl/mln_secded_dec.sv
formal/golden/mln_rf_1r1w_flops.sv
rtl/mln_golden_count.sv
rtl/mln_golden_file.sv
formal/golden/mln_golden_file_props.sv
formal/golden/mln_golden_file_bind.sv
formal/golden/mln_golden_file_formal.sv

# Run from the repository root; the work folder goes where -d points.
# Four register file rows and two CSR slots, up to two flipped bits in every
# word written. Bounded proof of depth 20: reset, the 4-cycle initialisation,
# commits and scrub reads, and a whole 7-word restore stream fit in it.

[options]
mode bmc
depth 20

[engines]
smtbmc yices

[script]
read_slang -D MLN_FORMAL_DOUBLE --top mln_golden_file_formal mln_pkg.sv mln_secded_pkg.sv mln_secded_enc_flip.sv mln_secded_dec.sv mln_rf_1r1w_flops.sv mln_golden_count.sv mln_golden_file.sv mln_golden_file_props.sv mln_golden_file_bind.sv mln_golden_file_formal.sv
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

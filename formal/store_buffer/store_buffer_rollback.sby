# Run from the repository root; the work folder goes where -d points.
# The proof is by induction, so it holds at every depth. This run takes the
# store buffer of the rollback build, whose replay slot answers loads.

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang --top mln_store_buffer_formal -G ROLLBACK_EN=1 mln_pkg.sv mln_store_buffer.sv mln_store_buffer_props.sv mln_store_buffer_formal.sv mln_store_buffer_bind.sv
prep -top mln_store_buffer_formal

[files]
rtl/mln_pkg.sv
rtl/mln_store_buffer.sv
formal/store_buffer/mln_store_buffer_props.sv
formal/store_buffer/mln_store_buffer_formal.sv
formal/store_buffer/mln_store_buffer_bind.sv

# Run from the repository root; the work folder goes where -d points.
# k-induction of depth 8: the base case checks the first 8 cycles and the
# induction step extends the result to traces of any length, so the rule
# holds however many rollbacks re-execute the load.

[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang --top mln_replay_formal mln_pkg.sv mln_store_buffer.sv mln_replay_formal.sv
prep -top mln_replay_formal

[files]
rtl/mln_pkg.sv
rtl/mln_store_buffer.sv
formal/replay/mln_replay_formal.sv

# Run from the repository root; the work folder goes where -d points.
# The controller of the rollback build with every input free, but for one
# rule of the specification: the golden file ends its stream by the 84th
# cycle of the restore level.
# The proof is by induction, so it holds at every depth.

[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang --top mln_pair_ctrl_formal mln_pkg.sv mln_pair_ctrl.sv mln_pair_ctrl_props.sv mln_pair_ctrl_bind.sv mln_pair_ctrl_formal.sv
prep -top mln_pair_ctrl_formal

[files]
rtl/mln_pkg.sv
rtl/mln_pair_ctrl.sv
formal/pair_ctrl/mln_pair_ctrl_props.sv
formal/pair_ctrl/mln_pair_ctrl_bind.sv
formal/pair_ctrl/mln_pair_ctrl_formal.sv

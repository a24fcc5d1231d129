# Run from the repository root; the work folder goes where -d points.
# Every cover of the replay harness must be reached within 24 cycles: the
# slot answers after one and after two rollbacks, the load's instruction
# commits, a restarted load that differs is read, and a request is taken in
# the cycle of a load response.

[options]
mode cover
depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang --top mln_replay_formal mln_pkg.sv mln_store_buffer.sv mln_replay_formal.sv
prep -top mln_replay_formal

[files]
rtl/mln_pkg.sv
rtl/mln_store_buffer.sv
formal/replay/mln_replay_formal.sv

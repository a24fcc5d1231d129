# Run from the repository root; the work folder goes where -d points.
# The pair of the rollback build with the cache and the golden file read for
# their ports only and then removed, which leaves their outputs free. The
# proof is by induction, so it holds at every depth.

[options]
mode prove
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang --top mln_pair_held_formal --blackboxed-module mln_icache --blackboxed-module mln_golden_file mln_pkg.sv mln_secded_pkg.sv mln_icache_pkg.sv mln_secded_enc.sv mln_secded_dec.sv mln_tag_parity.sv mln_tag_parity_check.sv mln_ram_sp.sv mln_icache_pipe.sv mln_icache_fill.sv mln_icache_replay.sv mln_icache_scrub.sv mln_icache.sv mln_lockstep_cmp.sv mln_commit_queue.sv mln_store_buffer.sv mln_pair_ctrl.sv mln_rf_1r1w.sv mln_golden_count.sv mln_golden_file.sv mln_pair.sv mln_pair_held_props.sv mln_pair_held_bind.sv mln_pair_held_formal.sv
hierarchy -top mln_pair_held_formal
delete t:mln_icache t:mln_golden_file
prep -top mln_pair_held_formal
setundef -undriven -anyseq

[files]
rtl/mln_pkg.sv
rtl/mln_secded_pkg.sv
rtl/mln_icache_pkg.sv
rtl/mln_secded_enc.sv
rtl/mln_secded_dec.sv
rtl/mln_tag_parity.sv
rtl/mln_tag_parity_check.sv
rtl/mln_ram_sp.sv
rtl/mln_icache_pipe.sv
rtl/mln_icache_fill.sv
rtl/mln_icache_replay.sv
rtl/mln_icache_scrub.sv
rtl/mln_icache.sv
rtl/mln_lockstep_cmp.sv
rtl/mln_commit_queue.sv
rtl/mln_store_buffer.sv
rtl/mln_pair_ctrl.sv
rtl/mln_rf_1r1w.sv
rtl/mln_golden_count.sv
rtl/mln_golden_file.sv
rtl/mln_pair.sv
formal/pair_ctrl/mln_pair_held_props.sv
formal/pair_ctrl/mln_pair_held_bind.sv
formal/pair_ctrl/mln_pair_held_formal.sv

# Run from the repository root; the work folder goes where -d points.
# The arrays are replaced by free read data, and the proof is by induction.

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang --top mln_icache_formal mln_pkg.sv mln_secded_pkg.sv mln_icache_pkg.sv mln_secded_enc.sv mln_secded_dec.sv mln_tag_parity.sv mln_ram_sp_free.sv mln_icache_fill.sv mln_icache_replay.sv mln_icache_pipe.sv mln_icache_scrub.sv mln_icache.sv mln_icache_props.sv mln_icache_bind.sv mln_icache_formal.sv
prep -top mln_icache_formal

[files]
rtl/mln_pkg.sv
rtl/mln_secded_pkg.sv
rtl/mln_icache_pkg.sv
rtl/mln_secded_enc.sv
rtl/mln_secded_dec.sv
rtl/mln_tag_parity.sv
formal/icache/mln_ram_sp_free.sv
rtl/mln_icache_fill.sv
rtl/mln_icache_replay.sv
rtl/mln_icache_pipe.sv
rtl/mln_icache_scrub.sv
rtl/mln_icache.sv
formal/icache/mln_icache_props.sv
formal/icache/mln_icache_bind.sv
formal/icache/mln_icache_formal.sv

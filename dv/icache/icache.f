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
rtl/mln_icache_checker.sv
dv/icache/mln_icache_tb_pkg.sv
dv/icache/mln_icache_port_checker.sv
dv/cover/mln_icache_cover.sv
dv/cover/mln_cover_binds.sv
dv/icache/mln_icache_tb.sv

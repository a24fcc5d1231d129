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
rtl/mln_pair.sv
rtl/mln_lockstep_cmp_checker.sv
rtl/mln_commit_queue_checker.sv
rtl/mln_store_buffer_checker.sv
rtl/mln_pair_ctrl_checker.sv
rtl/mln_pair_checker.sv
dv/pair/mln_lockstep_cmp_binds.sv
dv/pair/mln_commit_queue_binds.sv
dv/pair/mln_store_buffer_binds.sv
dv/pair/mln_pair_ctrl_binds.sv
dv/pair/mln_pair_binds.sv
dv/cover/mln_icache_cover.sv
dv/cover/mln_pair_cover.sv
dv/cover/mln_pair_ctrl_cover.sv
dv/cover/mln_store_buffer_cover.sv
dv/cover/mln_cover_binds.sv
dv/pair/mln_pair_tb_pkg.sv
dv/pair/mln_pair_core_model.sv
dv/pair/mln_pair_tb.sv

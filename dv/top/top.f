--timescale 1ns/1ps
+incdir+dv/top
-f rtl/mln_dcls_top.f
rtl/mln_apb_regs_checker.sv
rtl/mln_axi_master_checker.sv
rtl/mln_commit_queue_checker.sv
rtl/mln_fcu_records_checker.sv
rtl/mln_fill_arbiter_checker.sv
rtl/mln_icache_checker.sv
rtl/mln_lockstep_cmp_checker.sv
rtl/mln_pair_checker.sv
rtl/mln_pair_ctrl_checker.sv
rtl/mln_scrubber_checker.sv
rtl/mln_store_buffer_checker.sv
rtl/mln_golden_file_checker.sv
dv/pair/mln_lockstep_cmp_binds.sv
dv/pair/mln_commit_queue_binds.sv
dv/pair/mln_store_buffer_binds.sv
dv/pair/mln_pair_ctrl_binds.sv
dv/pair/mln_pair_binds.sv
dv/golden/mln_golden_file_binds.sv
dv/scrubber/mln_scrubber_binds.sv
dv/regs/mln_regs_binds.sv
dv/cover/mln_icache_cover.sv
dv/cover/mln_pair_cover.sv
dv/cover/mln_pair_ctrl_cover.sv
dv/cover/mln_fill_arbiter_cover.sv
dv/cover/mln_token_bucket_cover.sv
dv/cover/mln_fcu_records_cover.sv
dv/cover/mln_apb_regs_cover.sv
dv/cover/mln_axi_master_cover.sv
dv/cover/mln_store_buffer_cover.sv
dv/cover/mln_golden_file_cover.sv
dv/cover/mln_scrubber_cover.sv
dv/cover/mln_cover_binds.sv
dv/top/mln_tb_pkg.sv
dv/top/mln_tb_core.sv
dv/top/mln_tb_l2.sv
dv/top/mln_tb_apb.sv
dv/top/mln_tb_scoreboard.sv
dv/top/tb_top.sv

rtl/mln_pkg.sv
rtl/mln_secded_pkg.sv
rtl/mln_icache_pkg.sv
rtl/mln_secded_enc.sv
rtl/mln_secded_dec.sv
rtl/mln_tag_parity.sv
rtl/mln_ram_sp.sv
rtl/mln_rf_1r1w.sv
rtl/mln_reset_sync.sv
rtl/mln_icache_pipe.sv
rtl/mln_icache_fill.sv
rtl/mln_icache_replay.sv
rtl/mln_icache_scrub.sv
rtl/mln_icache.sv
rtl/mln_scrubber.sv
rtl/mln_lockstep_cmp.sv
rtl/mln_commit_queue.sv
rtl/mln_store_buffer.sv
rtl/mln_pair_ctrl.sv
rtl/mln_golden_count.sv
rtl/mln_golden_file.sv
rtl/mln_pair.sv
rtl/mln_token_bucket.sv
rtl/mln_fill_arbiter.sv
rtl/mln_axi_master.sv
rtl/mln_fcu_records.sv
rtl/mln_apb_regs.sv
rtl/mln_fault_unit.sv
rtl/mln_dcls_top.sv

rtl/mln_pkg.sv
rtl/mln_ram_sp.sv
rtl/mln_rf_1r1w.sv
rtl/mln_reset_sync.sv
dv/ram/mln_ram_checker.sv
dv/ram/mln_ram_bind.sv
dv/ram/mln_ram_harness.sv
dv/ram/mln_ram_tb.sv

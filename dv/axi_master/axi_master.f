rtl/mln_pkg.sv
rtl/mln_axi_master.sv
rtl/mln_axi_master_checker.sv
dv/cover/mln_axi_master_cover.sv
dv/cover/mln_cover_binds.sv
dv/axi_master/mln_axi_master_tb.sv

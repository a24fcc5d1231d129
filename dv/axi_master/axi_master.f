rtl/mln_pkg.sv
rtl/mln_axi_master.sv
rtl/mln_axi_master_checker.sv
dv/axi_master/mln_axi_master_tb.sv

rtl/mln_pkg.sv
rtl/mln_pair_ctrl.sv
rtl/mln_pair_ctrl_checker.sv
dv/pair/mln_pair_ctrl_binds.sv
dv/cover/mln_pair_ctrl_cover.sv
dv/cover/mln_cover_binds.sv
dv/pair/mln_pair_ctrl_tb.sv

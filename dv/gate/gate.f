--timescale 1ns/1ps
+incdir+dv/top
+define+MLN_TB_NO_BACKDOOR
rtl/mln_pkg.sv
rtl/mln_secded_pkg.sv
rtl/mln_icache_pkg.sv
dv/gate/mln_fakeram_models.sv
dv/gate/mln_gate_binds.sv
dv/gate/mln_gate_x_checker.sv
dv/gate/mln_dcls_top_netlist.sv
dv/top/mln_tb_pkg.sv
dv/top/mln_tb_core.sv
dv/top/mln_tb_l2.sv
dv/top/mln_tb_apb.sv
dv/top/mln_tb_scoreboard.sv
dv/top/tb_top.sv

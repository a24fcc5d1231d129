rtl/mln_pkg.sv
rtl/mln_lockstep_cmp.sv
rtl/mln_lockstep_cmp_checker.sv
dv/pair/mln_lockstep_cmp_binds.sv
dv/pair/mln_lockstep_cmp_tb.sv

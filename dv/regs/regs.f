rtl/mln_pkg.sv
rtl/mln_fcu_records.sv
rtl/mln_apb_regs.sv
rtl/mln_fault_unit.sv
rtl/mln_fcu_records_checker.sv
rtl/mln_apb_regs_checker.sv
dv/regs/mln_apb_master_if.sv
dv/regs/mln_regs_binds.sv
dv/cover/mln_fcu_records_cover.sv
dv/cover/mln_apb_regs_cover.sv
dv/cover/mln_cover_binds.sv
dv/regs/mln_regs_tb.sv

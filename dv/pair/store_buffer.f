rtl/mln_pkg.sv
rtl/mln_store_buffer.sv
rtl/mln_store_buffer_checker.sv
dv/pair/mln_store_buffer_binds.sv
dv/pair/mln_store_buffer_tb.sv

rtl/mln_pkg.sv
rtl/mln_commit_queue.sv
rtl/mln_commit_queue_checker.sv
dv/pair/mln_commit_queue_binds.sv
dv/pair/mln_commit_queue_tb.sv

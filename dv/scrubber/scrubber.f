rtl/mln_pkg.sv
rtl/mln_scrubber.sv
rtl/mln_scrubber_checker.sv
dv/scrubber/mln_scrubber_binds.sv
dv/cover/mln_scrubber_cover.sv
dv/cover/mln_cover_binds.sv
dv/scrubber/mln_scrubber_bench.sv
dv/scrubber/mln_scrubber_tb.sv

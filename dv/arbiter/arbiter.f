rtl/mln_pkg.sv
rtl/mln_token_bucket.sv
rtl/mln_fill_arbiter.sv
rtl/mln_fill_arbiter_checker.sv
dv/cover/mln_fill_arbiter_cover.sv
dv/cover/mln_token_bucket_cover.sv
dv/cover/mln_cover_binds.sv
dv/arbiter/mln_arbiter_model_pkg.sv
dv/arbiter/mln_arbiter_tb.sv

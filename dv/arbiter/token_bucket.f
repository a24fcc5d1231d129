rtl/mln_pkg.sv
rtl/mln_token_bucket.sv
dv/cover/mln_token_bucket_cover.sv
dv/cover/mln_cover_binds.sv
dv/arbiter/mln_token_bucket_tb.sv

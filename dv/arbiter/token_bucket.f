rtl/mln_pkg.sv
rtl/mln_token_bucket.sv
dv/arbiter/mln_token_bucket_tb.sv

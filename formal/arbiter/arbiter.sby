# ============================================================================
# arbiter.sby : grant bound, work conservation, read hold and store order
# ============================================================================

# k-induction of depth 6: the base case checks the first 6 cycles and the
# induction step extends the result to traces of any length
[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang --top mln_arbiter_formal mln_pkg.sv mln_token_bucket.sv mln_fill_arbiter.sv mln_axi_master.sv mln_arbiter_formal.sv
prep -top mln_arbiter_formal

[files]
rtl/mln_pkg.sv
rtl/mln_token_bucket.sv
rtl/mln_fill_arbiter.sv
rtl/mln_axi_master.sv
formal/arbiter/mln_arbiter_formal.sv

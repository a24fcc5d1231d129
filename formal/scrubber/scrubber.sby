# Run from the repository root; the work folder goes where -d points.
# The full build's scrubber at 4 rows and 3 golden words, with every input
# free but the interval, which is never 0, and the cache, which refuses a
# forced read only with an event to follow. The proof is by induction, so it
# holds at every depth.

[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang --top mln_scrubber_formal -G GOLDEN_EN=1 mln_pkg.sv mln_scrubber.sv mln_scrubber_props.sv mln_scrubber_bind.sv mln_scrubber_formal.sv
prep -top mln_scrubber_formal

[files]
rtl/mln_pkg.sv
rtl/mln_scrubber.sv
formal/scrubber/mln_scrubber_props.sv
formal/scrubber/mln_scrubber_bind.sv
formal/scrubber/mln_scrubber_formal.sv

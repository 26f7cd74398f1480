# TRIG top-level failures

Failures of the top-level cases, one entry per case, with the stimulus, the
outcome the specification expects and the outcome seen. Each case is run
with `make BUILD=<folder> top-<case>` and its files are in
`<folder>/top/<case>`. Every case in `dv/tests/cases` passes on the working
tree, whose `rtl/erc_trig.sv`, `rtl/erc_trig_bcid.sv` and
`rtl/erc_ram_1r1w.sv` differ from the last commit. The entries below fail on
the committed RTL.

## lanes_reset_bx: in-flight event loses hits with no hist_lost flag

Stimulus: LATENCY 120, WINDOW 8. A trigger for crossing 2288 whose window
holds 194 pixel hits, one region per DC slice per crossing. A matrix reset
(i_rst_bx_n low for 2 crossings) at edges 2441 and 2442, 25 crossings after
the decision of the last window crossing, while the tag is still being swept.

Expected: the event carries hist_lost (its window starts before the crossing
at which the matrix reset ended, and the tag is in flight at the reset). Its
hits are a subset of the 194, and any hit the reset wiped is missing only
because of the flag.

Seen on the committed RTL: event index 6 (label 24) leaves with 157 of the
194 hits and flags 000. The two events of the same case with resets at 5 and
15 crossings carry hist_lost (flags 040) with 34 and 117 hits. On the working
tree the same event leaves with 157 hits and flags 040, and the case passes.

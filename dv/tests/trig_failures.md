# TRIG top-level failures

Open failures of the top-level cases, one entry per case, with the stimulus,
the outcome the specification expects and the outcome seen. Each case is run
with `make BUILD=<folder> top-<case>` and its files are in
`<folder>/top/<case>`.

## lanes_reset_bx: in-flight event loses hits with no hist_lost flag

Stimulus: LATENCY 120, WINDOW 8. A trigger for crossing 2288 whose window
holds 194 pixel hits, one region per DC slice per crossing. A matrix reset
(i_rst_bx_n low for 2 crossings) at edges 2441 and 2442, 25 crossings after
the decision of the last window crossing, while the tag is still being swept.

Expected: the event carries hist_lost (its window starts before the crossing
at which the matrix reset ended, and the tag is in flight at the reset). Its
hits are a subset of the 194, and any hit the reset wiped is missing only
because of the flag.

Seen: event index 6 (label 24) leaves with 157 of the 194 hits and flags 000.
The two events of the same case with resets at 5 and 15 crossings carry
hist_lost (flags 040) with 34 and 117 hits.

Fix: erc_trig now sets hist_lost on every tag in flight in each cycle with
i_mat_rst high, and on a tag accepted in such a cycle, besides the flush at
the end of the reset. Before, the flag came only from that flush, so a tag
swept and freed while the matrix was still in reset left unflagged. The trig
unit test holds the matrix reset for 120 and 150 crossings in two new runs
(seeds 42 and 43) and checks the flags of the tags freed during it.
`make top-lanes_reset_bx` passes.

# TRIG top-level failures

Failures of the top-level cases, one entry per case, with the stimulus, the
outcome the specification expects and the outcome seen. Each case is run
with `make BUILD=<folder> top-<case>` and its files are in
`<folder>/top/<case>`.

## Open

None. Every case in `dv/tests/cases` passes on the committed RTL.

## Resolved

### lanes_reset_bx: in-flight event lost hits with no hist_lost flag

Stimulus: LATENCY 120, WINDOW 8. A trigger for crossing 2288 whose window
holds 194 pixel hits, one region per DC slice per crossing. A matrix reset
(i_rst_bx_n low for 2 crossings) at edges 2441 and 2442, 25 crossings after
the decision of the last window crossing, while the tag is still being swept.

Expected: the event carries hist_lost (its window starts before the crossing
at which the matrix reset ended, and the tag is in flight at the reset). Its
hits are a subset of the 194, and any hit the reset wiped is missing only
because of the flag.

Seen before the fix: event index 6 (label 24) left with 157 of the 194 hits
and flags 000, while the events with resets 5 and 15 crossings after their
decisions carried hist_lost. Since erc_trig flags every tag in flight during
a matrix reset, the event leaves with 157 hits and flags 040.

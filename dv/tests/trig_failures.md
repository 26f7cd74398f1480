# TRIG top-level failures

Failures of the top-level cases, one entry per case, with the stimulus, the
outcome the specification expects and the outcome seen. Each case is run
with `make BUILD=<folder> top-<case>` and its files are in
`<folder>/top/<case>`.

## Open

None. Every case in `dv/tests/cases` passes on the committed RTL, including
evq_overflow, errq_overflow, noisy_stuck_budget, the three clear_hold cases
and cmd_slip.

## Observations

### evq_overflow: EVQ_OVF blocks dropped with their counts

Stimulus: LATENCY 100, WINDOW 8. 48 accepted triggers at consecutive
crossings hold the event builder on their sweeps, then SPACING 255 and 190
triggers at every crossing, all rejected for spacing, fill the event queue.

Expected: every lost trigger is counted in TRIG_EVQ_OVF and in the evq_lost
of the next event, and the guard document lets an EVQ_OVF block that finds
the error queue full be dropped and counted as an ERRQ_OVF loss.

Seen: 90 triggers lost. TRIG_EVQ_OVF and the evq_lost sum both read 90, and
the 22 EVQ_OVF blocks that reached the lanes report 22 of them. The rest
went with blocks dropped at the full error queue, which ERRQ_OVF counts.
This meets the specification, but the EVQ_OVF blocks are no count of the
lost triggers under a burst.

### reset_per: two crossings more lost after a periphery reset than in STREAM

Stimulus: i_rst_per_n low at edges 4332 to 4351 (e = 4351) in Poisson
traffic, 2 x 2 clusters at edges e - 4, e - 3, e to e + 6 and e + 9, and
window-1 triggers for each of them sent after the relock (`top-reset_per`).

Expected by the STREAM rule of the interface document (hits from edge e + 3
recorded): events for e + 3 and e + 4 with their four hits each.

Seen: the events for e + 3 and e + 4 carry hist_lost and no hits, and the
events from e + 5 on hold every hit with no flag. This follows from the
flush rule of the trigger document, whose history-lost point lies two
crossings after the flush at the first counted crossing (edge e + 3). The
interface document now states e + 5 for TRIG, so the case passes, but the
two builds differ.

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

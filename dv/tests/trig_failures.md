# TRIG top-level failures

Failures of the top-level cases, one entry per case, with the stimulus, the
outcome the specification expects and the outcome seen. Each case is run
with `make BUILD=<folder> top-<case>` and its files are in
`<folder>/top/<case>`.

## Open

None.

## Observations

### flush_wrap: bursts of window-4 triggers outlast DRAIN

A first form of flush_wrap kept the model's DRAIN of 500 crossings. The last
two to five events of each burst of 48 window-4 triggers then carried
hist_lost, because their sweeps were still running at the next write, 508
crossings after their last decision, and the trigger document flags a tag
in flight at a flush. In a probe run of 48 consecutive window-4 triggers
alone, the events left one every 12 to 15 crossings and the last one about
600 crossings after its trigger (15.1 us). The case now sets a drain of
1,200 crossings.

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

### reset_per_short: DROP_FLUSH after periphery resets of 1 to 4 edges

Stimulus: `dv/tests/cases/reset_per_short.yaml`, seed 2, LATENCY 500,
Poisson hits at half the rated flow. i_rst_per_n is low at edge 3671 alone
(e = 3671, window 1), with 2 x 2 clusters from e - 12 to e + 9, and
DROP_FLUSH is read after the relock, with no hit within 64 crossings of
the read.

Expected: DROP_FLUSH counts the hits sampled from edge e - 4 to e + 4, 53
(0x35).

Seen: 217 (0xd9). The 164 extra hits are about those sampled from edge
e - 500 to e - 5, so every hit still waiting for its trigger decision at
the reset is counted. The resets of 2, 3 and 4 edges read 285, 248 and 164
against 122, 115 and 45, and those of 5, 6 and 7 edges read the expected
111, 71 and 37. With the DROP_FLUSH reads left open, every event, readback
and other counter of the case matched, among them hist_lost and the hits
from edge e + 5 on, and the register access from the slot after the
confirming sync.

reset_per_short_groups (seed 4, EOC_GROUP 3) fails in the same way. Its
resets of 1 to 4 edges read 129, 284, 218 and 158 against 53, 109, 97 and
45, and those of 5 to 7 edges read the expected 94, 79 and 37.

Fix: the reset stretch holds a reset of fewer than eight edges inside to the
seventh edge after its first low edge, and the model takes that edge as e.
Both cases pass with the stimulus placed around the held reset.

### One crossing at every flush: cause and fix

The four cases below had one cause. erc_trig sent `flush_wait` in the
broadcast of one crossing, C(f), and set the history-lost point to
C(f) + 2. That broadcast reaches the regions through the matrix edge
register and acts at the edge where the entries of crossing C(f) + 1 are
allocated, and a region never flushes an entry at the edge of its
allocation. Crossing C(f) + 1 lies before the history-lost point, so it was
never decided either. Its entries waited until their timestamp came round
and were kept or freed by the decision of the crossing 512 later.

erc_trig now sends `flush_wait` in the broadcast of crossing C(f) + 1 as
well (`flush_tail_r`), which frees those entries and counts them in
DROP_FLUSH. The trigger, region and interface documents state the rule.
All four cases failed as described on the RTL before the change and pass
after it.

### reset_per_flush: hits of edge e + 4 read 512 crossings later

Stimulus: `dv/tests/cases/reset_per_flush.yaml`, seed 3. LATENCY 500 and
WINDOW 1 throughout, Poisson hits at half rate. i_rst_per_n low at edges
3732 to 3751 (e = 3751), a 2 x 2 cluster at edge e + 4 = 3755 (pixels
(0, 11), (1, 11), (0, 12) and (1, 12), ToT 5 to 8), and after the relock a
trigger for crossing e + 516 = 4267, one timestamp period later, which has
no hit.

Expected: the interface document frees the hits sampled up to edge e + 4,
so the event of crossing 4267 (label 207, BCID 123) has one empty frame and
no flag. DROP_FLUSH, read once every event has left, is 32, the hits sampled
from e - 4 to e + 4 (the STREAM rule of the interface document, carried
over to the TRIG history-lost point).

Seen: that event holds the four hits of edge 3755 (`HIT 0 11 5`,
`HIT 1 11 6`, `HIT 0 12 7`, `HIT 1 12 8`) with no flag, and the run stops
there. The entries of edge e + 4 are neither flushed nor decided after the
reset, so they wait until their timestamp comes round. DROP_FLUSH misses
the same hits, which this case does not reach and reset_per_counts shows
below. The first form of reset_per_windows had a third reset at window 1 (seed 1) and read 30
where 34 was expected. Two probe runs on a copy of the generator, window 1
and no background, put 1, 2, 4, 8 and 16 hits at edges e - 5, e - 4, e - 3,
e + 3 and e + 4 (DROP_FLUSH 14 where 30 was expected, HITS_ACCEPTED 28 as
expected), and 1, 2, 4, 8 and 16 hits at e - 2, e, e + 2, e + 5 and e + 6
(both as expected). So DROP_FLUSH counts the freed hits from e - 4 to e + 3,
and HITS_ACCEPTED counts those of e + 4. When a LATENCY or WINDOW write
follows within 512 crossings, its flush frees and counts the entries of
e + 4, which is why reset_per_windows passes. When crossing e + 516 is not
triggered, its decision frees them without a count by the region's state
table, which these runs did not observe directly.

### reset_per_counts: DROP_FLUSH short by the hits of edge e + 4

Stimulus: `dv/tests/cases/reset_per_counts.yaml`, seed 3, the stimulus of
reset_per_flush without the trigger for crossing e + 516, so that the run
reaches the counter reads after the reset.

Expected: HITS_ACCEPTED 777 (0x309), the hits from edge e - 3 on, and
DROP_FLUSH 32 (0x20), the hits sampled from e - 4 to e + 4.

Seen: HITS_ACCEPTED 0x309 and DROP_FLUSH 0x1c (28). The four hits of the
cluster at edge e + 4 = 3755 are missing from DROP_FLUSH.

### flush_wrap: one crossing of every flush read 512 crossings later

Stimulus: `dv/tests/cases/flush_wrap.yaml`, seed 1. LATENCY 500 and
WINDOW 8 from the preamble. WINDOW 4 is written in a frame whose last nibble
is at edge 871, a one-pixel hit of ToT 2 is placed at every crossing from
855 to 902, none of them triggered, and window-4 triggers follow for every
crossing from 1367 to 1414, 512 later. LATENCY 300 (last nibble at 3203)
and WINDOW 1 (last nibble at 5299) follow with the same pattern.

Expected: each of those hits is flushed by the write or decided without a
keep at its own crossing plus the latency, wherever the history-lost point
lands. The events of crossings 1382 to 1385 (labels 18 to 21), whose
windows hold crossing 1385, have no hit and no flag.

Seen: the hit of crossing 873 (`HIT 2 2 2`) is sent in frames 3, 2, 1 and 0
of those four events with no flag, and the run stops at the first. A probe
run that took each seen event in turn into a copy of the expected file
found two more differences and no other: the hit of crossing 3205 in the
four events that hold crossing 3717, and the hit of crossing 5301 in the
window-1 event of crossing 5813. In each write the hit two crossings after
the frame's last nibble survives, and none of the 47 others around it. The
periphery reset case above shows the same pattern at the restart flush.

### reset_bx_wrap: hits of edge b + 3 after a matrix reset read 512 crossings later

Stimulus: `dv/tests/cases/reset_bx_wrap.yaml`, seed 1. LATENCY 500 and
WINDOW 1. i_rst_bx_n low at edges 835 and 836 (b = 836), a one-pixel pulse
of two edges at every crossing from 833 to 875, none of them triggered, and
a trigger for every crossing from 1345 to 1387, 512 later. A second reset
of four edges (b = 2899) repeats the pattern.

Expected: the pulse that starts at b + 2 = 838 is seen only at edge 839,
which gives pixel (5, 1) a hit with ToT 1, and pixel (6, 1) has a hit with
ToT 2 at 839 as well. Every hit of the band is decided without a keep or
flushed, so the event of crossing 1351 (label 7, BCID 1075) has no hit.

Seen: that event holds `HIT 5 1 1` and `HIT 6 1 2`, the hits of edge
b + 3, with no flag, and so does the event of crossing 3414 after the
second reset (label 54). A probe run that took each seen event into a copy
of the expected file found no other difference. The crossing b + 3 is the
first whose inputs are recorded, and it shows the same pattern as the
flushes above.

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

# STREAM failures and open points

Each entry gives the stimulus, what was expected and what was seen. Cases
run with `make BUILD=<dir> stream-<case>`; the files are in
`<dir>/stream/<case>`.

## State

The eighteen cases in `dv/tests/cases/stream` (the twelve below and
reset_bx_1 to reset_bx_7 without reset_bx_4, matrix resets of one to seven
crossings) were last run on the tree that keeps the command stream running
to the end of every case, with `make BUILD=build stream-<case>` one at a
time, and all pass. No case expects a CMD_SLIP block any more, because the
player sends SYNC and IDLE symbols after the last command. reset_per now has
hits on the last lost edge (e + 2) and the first recorded one (e + 3), and
its frames before the first BCR after the reset take the BCID from count 0.
reset_bx, which failed on a design assertion (failure 2 below), passes. On
the same tree the model, the frame decoder and the checker passed
`make stream-lanes` on the model's own lane words for all eighteen cases,
and the four planted faults in cluster_regions and reset_bx failed as they
must.

reset_per_short and reset_per_short_groups, periphery resets of one to
seven crossings, pass since the model ends every such reset at the seventh
edge after its first low edge, as the design holds it (failure 3). Their
own lane words pass `tb_stream_lanes`. cnt_clear, the counters across a
CNT_CLEAR write, passes.

The STREAM slice cases (48 x 384 pixels, files in
`<dir>/stream_slice/short/<case>`) were run with `make BUILD=build_slice
stream-slice-short` on the RTL and testbench of commit 6fb1cee, before the
late buffer of erc_sort was merged. rated and double both pass. The 50,000
crossing run of `make stream-slice` has not been made, because the slice
simulates at 3 to 6 crossings per second.

## Failures

1. End-of-column FIFO age assertion on the first hit. Fixed.
   Stimulus: cluster_regions (2 x 2 cores), one hit at pixel 15,15 sampled
   at edge 419, ToT 3. Expected: `FRAME 414 143 0` with `HIT 15 15 3`.
   Seen on the merge before commit 177123e: `erc_eoc_fifo.sv` assertion
   `a_age_in_range` failed about ten crossings after the first hit of every
   case. With the assertions compiled out the first frame was `FRAME 0 0 6`
   with the right hit. Every case passes this point from commit 177123e on.

2. Region decision-lag assertion after a matrix reset. Passes on the tree
   with the command slip report.
   Stimulus: reset_bx (2 x 2 cores), Poisson traffic and clusters up to one
   crossing before a matrix reset held low at edges 2452 to 2455, a hit at
   pixel 5,5 at edge 2456 (ignored), a read of CHIP_ID whose first nibble is
   at edge 2456, and hits at edges 2458 and 2460.
   Expected: the read returns 0xE7C00001, the hits of edges 2458 and 2460
   are sent, and frames of the crossings of edges 2396 to 2457 carry
   hist_lost (those from edge 2068 may), as the interface document states.
   Seen: `erc_region.sv:545` assertion `a_decision_lag` fails in
   `u_matrix.g_ccol[0].g_crow[0].u_core.g_region[0].u_region` at
   61,460,000 ps (edge 2458), and the run stops.

3. DROP_FLUSH after periphery resets of 1 to 4 edges. Fixed by the reset
   stretch, which holds a reset of fewer than eight edges inside to the
   seventh edge after its first low edge, and by the model taking that edge
   as e. Both cases pass, and the entry below is the failure as first seen.
   Stimulus: reset_per_short (2 x 2 cores), seed 1, traffic at the rated
   flow, i_rst_per_n low at edge 1951 alone (e = 1951), two one-pixel hits
   with ToT 1 to 4 in every crossing from edge 1911 to e + 4, a pulse of
   ToT 8 to 20 edges in every crossing from e - 20 to e + 2, a pulse held
   through the reset, 2 x 2 clusters at e - 5, e - 4, e - 3, e + 2, e + 3
   and e + 4, and DROP_FLUSH read after the relock with no hit within 200
   crossings of the read.
   Expected: DROP_FLUSH counts the hits sampled from edge e - 4 to e + 2,
   35 (0x23).
   Seen: 59 (0x3b). The resets of 2, 3 and 4 edges read 62, 65 and 69
   against 35, 34 and 34, and those of 5, 6 and 7 edges read the expected
   34. All the extra hits were sampled before edge e - 4. In an earlier
   form of the case without the long pulses, the extra hits after the reset
   of one edge were exactly those sampled from edge e - 9 to e - 5, and
   with the long pulses some hits from up to 20 edges before the reset are
   counted too, so the count seems to take every hit still held in the
   regions when the reset ends. With the DROP_FLUSH reads left open, the
   case passed: no hit of the 63 crossings before a reset or of the reset
   up to e + 2 reached a frame, the held pulses gave no second hit, the
   frame of e + 3 carried hist_lost, SORT_FRAMES after each relock counted
   the frames from e + 3 on, and the read in the slot after the confirming
   sync acted while the one in the first cycle after the reset did not.
   Probes with four, six and eight one-pixel hits per crossing before each
   reset (seeds 2 to 5, without the long pulses) gave no stale frame
   either. reset_per_short_groups (seed 2, EOC_GROUP 3) reads 59, 62, 65
   and 68 after the resets of 1 to 4 edges, against 35, 35, 34 and 34, and
   the expected 34 after the others.

## Open points of the specification

1. hist_lost before a matrix reset.
   The interface document first required the flag on every frame of a
   crossing from C(s) - 384 to C(b) + 2, although frames of the older
   crossings leave before the reset starts. It now requires the flag from
   C(s) - 56 on and allows it back to C(s) - 384, which is what the
   testbench checks.

2. SORT counters.
   SORT_DROP_AGE counts region entries, not pixel hits. The testbench
   therefore checks that the pixel hits not sent, less DROP_FULL,
   DROP_ALIAS, DROP_PURGE and DROP_FLUSH, lie between one and four times
   SORT_DROP_AGE, and that SORT_DROP_AGE is not above the number of region
   entries among those hits. SORT_LATE and SORT_FRAMES are compared with the
   late frames and all frames decoded since the last periphery reset.
   SORT_STALLS must read 0 in exact cases and is not checked otherwise.

3. Storm crossings and DROP_FULL.
   A storm crossing sends no frame and its hits are counted in DROP_PURGE.
   A leading edge that finds its region full during a storm is counted in
   DROP_FULL instead. The storm case checks the sum of both against the
   storm hits, not each counter alone.

4. Link load at the rated rate.
   The rate case runs 80 MHz/cm2 on 2 x 4 cores, which is 0.026 pixel hits
   per crossing and about 0.3 % of the link on the model's own lanes. The
   full-chip figure of the specification (at most 85 %) comes from the
   model alone (`make stream-load`, 82.5 %). The slice case rated carries
   the full chip's flow on 48 x 384 pixels and uses 81.7 % of the link over
   its 3,000 crossings of traffic on the RTL (`make stream-slice-short`).

5. Twice the rated flow on the slice.
   Stimulus: double (48 x 384 pixels), 3,000 crossings at 15.36 pixel hits
   per crossing, seed 2. Expected by the checks: every hit sent once or
   counted once, frames not flagged late in order, no hang, and all of them
   hold. Seen beside them: 14,448 of 45,597 hits sent, fewer per crossing
   than the rated case sends, 5,481 of 5,909 frames late with one entry
   each, 1.090 pixel hits per link word against 2.415 at the rated flow,
   DROP_ALIAS 28,365, DROP_FULL 129 and SORT_DROP_AGE 1,510 entries. The
   specification sets no throughput under overload, so this is recorded as
   a weakness and not as a failure. The late buffer of erc_sort is meant to
   reduce the cost of late entries, and its slice figure has not been
   measured.

6. Command decoder alignment after a periphery reset.
   The command document gives the decoder alignment 0 at its first nibble
   after reset, but no document names the i_clk_bx edge of that nibble at
   the ports. While the decoder relocks, CMD_UNLOCKED counts the windows at
   that alignment that happen to be command codewords, so its value after a
   periphery reset depends on the edge. cnt_clear_drops therefore accepts
   the lowest to the highest count of the four alignments (0 to 1 in its
   stimulus). The design read 1.

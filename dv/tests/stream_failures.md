# STREAM failures and open points

Each entry gives the stimulus, what was expected and what was seen. Cases
run with `make BUILD=<dir> stream-<case>`; the files are in
`<dir>/stream/<case>`.

## State

All twelve cases were run with `make -k BUILD=build_sver JOBS=2 stream` on
the branch after the merge of the STREAM matrix (commit eefa3a9 and the
working tree of that time). Every case fails at the first hit that reaches
an end-of-column FIFO, on a design assertion, so no frame has been compared
yet. The model, the frame decoder and the checker pass `make stream-lanes`
on the model's own lane words for all twelve cases, and the four planted
faults fail as they must.

## Failures

1. End-of-column FIFO age assertion on the first hit.
   Stimulus: cluster_regions (2 x 2 cores). Preamble (lock, BCR, register
   writes), then one hit at pixel 15,15 sampled at edge 419, ToT 3.
   Expected: a frame `FRAME 414 143 0` with `HIT 15 15 3`.
   Seen: `erc_eoc_fifo.sv:134` assertion `a_age_in_range` fails in
   `u_dut.g_eoc[7].u_eoc.g_stream.u_fifo` at 10,745,000 ps (edge 429), and
   the run stops there. The same assertion stops every other case about ten
   crossings after its first hit: bcr_period (1 x 2, DC 3, first hit at
   edge 459), late64, noisy_stuck, output_lag, overload, rate, reset_bx,
   reset_per, storm (edge 495, DC 7), tot_drop and wrap (DC 3). The logs
   are in `build_sver/stream/<case>/run.log`.
   With the design's assertions compiled out (a local diagnostic build with
   `+define+SYNTHESIS`, not a result), the first frame decoded in
   cluster_regions is `FRAME 0 0 6` with `HIT 15 15 3`, at edge 436: the
   right hit, but crossing 0, BCID 0 and the late and hist_lost flags set.
   Its first data block is
   `0000000000000000000000000000000110100000100000110101010101000110`.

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
   model alone (`make stream-load`, 82.5 %), not from the RTL.

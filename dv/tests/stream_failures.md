# STREAM failures and open points

Each entry gives the stimulus, what was expected and what was seen. Cases
run with `make BUILD=<dir> stream-<case>`; the files are in
`<dir>/stream/<case>`.

## State

No STREAM case has run against the design. `erc_stream_top` and
`rtl/erc_stream.f` are not in this branch, so `make stream-<case>` stops
at the build of the testbench. The model, the frame decoder and the checker
pass `make stream-lanes` on the model's own lane words for all twelve cases,
and the four planted faults fail as they must.

## Open points of the specification

1. hist_lost before a matrix reset.
   Stimulus: reset_bx, a 4-crossing matrix reset after 2,000 crossings of
   traffic. Expected by the interface document: every frame of a crossing
   from C(s) - 384 to C(b) + 2 carries hist_lost. The same row says that
   frames already in the periphery leave unchanged, and a crossing's frame
   leaves about SORT_RELEASE (64) crossings after it, so frames of crossings
   from C(s) - 384 to about C(s) - 64 have left before the reset starts and
   cannot carry the flag. The testbench allows the flag on the whole range
   and requires it only from C(s) - 56 on. The rule should say which frames
   carry the flag.

2. SORT counters.
   The registers document does not yet define SORT_FRAMES to SORT_STALLS.
   The testbench assumes that SORT_LATE counts late frames (one region entry
   each) and that SORT_DROP_AGE counts pixel hits, so that DROP_FULL,
   DROP_ALIAS, DROP_PURGE and SORT_DROP_AGE together equal the hits not sent.
   SORT_FRAMES and SORT_STALLS are not read.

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

# STREAM failures and open points

Each entry gives the stimulus, what was expected and what was seen. Cases
run with `make BUILD=<dir> stream-<case>`; the files are in
`<dir>/stream/<case>`.

## State

No STREAM case has run against the design. `erc_stream_top` and
`rtl/erc_stream.f` are in this branch, but the build of the testbench
(`make stream-<case>`) stops in Verilator because the STREAM matrix and
end-of-column buffer are not merged yet: `EOC_FREE_W` is not defined, and
erc_matrix and erc_eoc have no parameter `STREAM` and no ports `i_eoc_free`,
`i_bx_count`, `o_free`, `o_str_item` and `o_ovf`. The model, the frame decoder and the checker
pass `make stream-lanes` on the model's own lane words for all twelve cases,
and the four planted faults fail as they must.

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

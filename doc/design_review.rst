=================================
Electrum-ROC Design Review
=================================

.. sectnum::

The architecture was reviewed twice, before and during the design, against
the requirements alone. Each finding below is a failing case worked through
the architecture, with its severity, the fix now in the design and the test
or run that covers it. Where no test covers a finding
yet, the entry says so.

First review
============

The findings of the first review are listed below.

=====  ========  ==============================================  ==============================================  =================================================
ID     Severity  Failing case                                    Fix                                             Test or run
=====  ========  ==============================================  ==============================================  =================================================
R1     high      Window 2, spacing 1, triggers at 100 and 101.   A served bit per entry and a read count         unit-region (random and hold tests, n from 1 to
                 The shared entry of crossing 101 keeps          stored as n - 1. The served bit is cleared by   8, every shared entry read once per sweep),
                 matching the first tag's sweep and is read      a sweep-start pulse (see S2).                   formal-region_reads, top-overlap (windows 2 to
                 twice, and n = 8 wraps a 3-bit count.                                                           8, spacing 1).
R2     high      Drain sweeps after a storm lag by more than     Sweeps address entries by a serial key of       unit-region hold test (keys held past 512
                 512 crossings, and one sweep reads a triggered  kept crossings (see S1). The alias check stays  crossings), formal-region_keys and an RTL
                 entry and a new one with the same timestamp.    as a counted guard that a legal trigger table   assertion that no two triggered entries of a
                                                                 never reaches.                                  region share a key.
R3     high      The window is written from 4 to 1 while a tag   The window is stored with each tag. Latency     unit-trig (window and latency written in
                 is mid-window, or the latency changes, so       and window writes and the end of either reset   mid-traffic, flags and decisions checked),
                 crossings leak or are decided twice.            flush waiting entries and set a history-lost    top-latency_change (both written with triggers in
                                                                 point.                                          flight) and top-reset_per.
R4     high      The STREAM bus word had no timestamp, so one    The STREAM bus word carries the entry's 9-bit   stream-cluster_regions (clusters across regions
                 cluster split across frames.                    timestamp.                                      and cores, every pixel with its own ToT, each hit
                                                                                                                 in its own crossing's frame), unit-dcol_stream.
R5     high      A BCR moves the release pointer and             Every index uses the free-running crossing      unit-trig (BCR every 3,564 crossings with
                 mislabels BCIDs near the BCR.                   count, and BCID is derived per crossing from    triggers in flight), top-nominal (BCR every 3,564
                                                                 the BCR history.                                crossings, every BCID compared), top-bcr_burst,
                                                                                                                 stream-bcr_period (BCR every 3,564 crossings with
                                                                                                                 hits in flight, every frame's crossing and BCID
                                                                                                                 compared).
R6     high      A matrix reset wipes a hit whose trigger        erc_trig records where the matrix reset ended   unit-trig (matrix reset), top-reset_bx (triggers
                 arrives later, and the event leaves empty       and flags every event whose window reaches      before, across and after the reset, an access
                 without a flag.                                 back before it.                                 in the first cycle after it).
R7     high      Erlang loss of an 8-entry region alone is       A 4-entry spill pool per core.                  unit-region full test (8 entries busy, then the
                 1.2e-3 to 2.2e-3, over the 0.1 % budget.                                                        pool, then counted drops), and make targets on
                                                                                                                 the slice, where no hit of a measured window was
                                                                                                                 lost.
R8     high      STREAM at 80 MHz/cm2 needs more than the        Frames only for crossings with hits, BCID       stream-rate (80 MHz/cm2 in Poisson bursts, none
                 link carries.                                   increments, absolute core addresses, a budget   dropped, link load logged) and stream-load
                                                                 of 85 % of the link on the reference model.     (full-chip link load on the reference model).
R9     medium    A region of about 900 cells makes a 16-DC       Clock-gate wrappers on entry storage and        make synth-region: the TRIG region alone is over
                 slice too large to lay out.                     layout by slice or unit.                        its budget (:doc:`release`, Known issues).
                                                                                                                 make pnr passes for erc_region and erc_pool
                                                                                                                 alone. The whole erc_core reached global routing
                                                                                                                 flat and from the unit abstracts, and its glue
                                                                                                                 is routed by no finished run.
R10    medium    Two 32-bit adds per 2.5 ns stage leave no       One 32-bit add or compare per stage, and nets   make synth and make synth-periph BUILD_KIND=trig
                 margin for wires across the periphery.          across the periphery registered.                at the slow corner before placement: setup met
                                                                                                                 on the core column and on the periphery at
                                                                                                                 N_DC = 200 (:doc:`release`, Synthesis).
R11    medium    A burst wipes two syncs, and lock needed two    Lock on two syncs a multiple of 32 symbols      unit-cmd: 100,000 symbols at BER 1e-4 with
                 syncs exactly 32 symbols apart.                 apart within the last four intervals.           bursts and slips, relock within the limit of 256
                                                                                                                 crossings (:doc:`release`, Measured results).
R12    medium    A timeout purge took reads owed to the next     A purge takes one read only from entries not    unit-region purge test, unit-evb timeout with
                 overlapping tag.                                yet served in the aborted sweep.                overlapping windows, top-timeout (purges over
                                                                                                                 overlapping windows, every unflagged event
                                                                                                                 whole).
R13    medium    A storm pushes every region past the rate       Storm crossings are left out of the rate        unit-region guard test (storm decisions do not
                 threshold and masks the whole matrix.           counter, which counts at expiry with the        count), top-storm (no auto-mask), stream-storm
                                                                 storm bit of the decision.                      (no storm hit sent, no auto-mask).
=====  ========  ==============================================  ==============================================  =================================================

Second review
=============

The cases of the second review are listed below. The first two changed the
sweep mechanism of R1 and R2, the fifth changed the reset of the port
registers, and the sixth added a flag.

=====  ========  ==============================================  ==============================================  =================================================
ID     Severity  Failing case                                    Fix                                             Test or run
=====  ========  ==============================================  ==============================================  =================================================
S1     high      Latency 500, window 8, a storm drains for 768   A kept crossing gets a 9-bit serial key that    top-sweep_lag (sweeps about 1,000 crossings
                 crossings. Tag C triggers 512 crossings after   replaces its timestamp, and sweeps match keys.  behind their decisions, hits 512 crossings apart
                 tag B, and C's hits become triggered in         At most 512 keys are outstanding, so keys       in one region, each read by its own tag),
                 regions without a B entry, so B's sweep takes   never alias.                                    unit-region hold test, formal-region_keys,
                 them.                                                                                           unit-trig (key wrap at full load).
S2     high      Window 3, triggers at 10 and 11. The second     A sweep-start pulse clears every served bit.    top-overlap (window 3 and every other window with
                 sweep of crossing 11 has the same toggle as     An entry requests while its bit is clear.       spacing 1), top-timeout (shared hits kept by the
                 the first and the shared hit is lost.                                                           next tag after a purge), unit-region random tests
                                                                                                                 with n up to 8.
S3     high      STREAM after a storm sends entries older than   Rule in the specification: STREAM regions free  stream-storm and stream-overload (every hit sent
                 512 crossings with wrong timestamps.            and count entries at a fixed age below 512,     with its own crossing or counted once),
                                                                 and the timestamp is extended to 16 bits at     unit-region STREAM runs (age drop at 384),
                                                                 the column foot.                                unit-dcol_stream.
S4     high      STREAM output 64 crossings late takes the       Rule in the specification: each entry looks up  stream-output_lag (output about 70 crossings
                 BCID of a later crossing from the 128-entry     its BCID on arrival in a 512-entry table, and   behind, every frame with its own BCID),
                 table.                                          an entry whose slot holds an earlier crossing   stream-late64 (late frames flagged), unit-sort.
                                                                 stalls.
S5     high      A matrix reset alone clears the lane word       Lane word, command nibble, calibration and      top-lanes_reset_bx (matrix resets while events
                 registers and destroys events on the lanes.     strobe flops take the periphery reset           are read out and on the lanes, every event
                                                                 synchronized into clk_bx.                       leaving once), top-reset_bx and
                                                                                                                 top-storm_reset_bx (commands and lanes keep
                                                                                                                 running through a matrix reset).
S6     high      After a storm, normal events lose hits at full  The guard records matrix drops per crossing,    top-storm (storm and hits_lost flags, drained
                 regions with no flag, and the storm ends        erc_trig flags hits_lost on every event whose   storm events, DROP_FULL against the hits missing,
                 because only accepted hits are counted.         window holds such a crossing, and storms are    exact events after the recovery bound),
                                                                 detected on accepted plus dropped hits.         unit-guard (drop flags and storm on accepted plus
                                                                                                                 dropped hits), unit-trig (hits_lost from drop
                                                                                                                 flags).
=====  ========  ==============================================  ==============================================  =================================================

Review of the STREAM path and the matrix edge
=============================================

The STREAM path and the clk_bx registers at the matrix edge were reviewed
after the TRIG build was complete. The findings are listed below.

=====  ========  ==============================================  ==============================================  =================================================
ID     Severity  Failing case                                    Fix                                             Test or run
=====  ========  ==============================================  ==============================================  =================================================
E1     high      A burst at twice the STREAM rate fills every    The foot extends the timestamp to 16 bits when  stream-overload (twice the rated flow, no frame
                 end-of-column FIFO. A word reaches erc_sort     it takes the word, and erc_sort drops and       with a wrong BCID, every hit sent or counted
                 640 crossings after its hit and takes a BCID    counts as an age drop every entry 480 or more   once), unit-sort (age drop at 480 crossings).
                 512 crossings wrong.                            crossings old on arrival.
E2     high      With the room registered in clk_bx, a buffer    The foot grants from a credit count, the        unit-eoc fill runs (output stalled, foot modelled
                 holding 15 words shows room at two successive   buffer's free count taken at the edge less      by the credit rule, buffer at 16 items, free
                 edges, two words are granted, and the second    the word on the foot and the word sent at the   count checked each strobe) and STREAM runs (FIFO
                 arrives as the 17th.                            edge before. The buffer asserts that it never   full under the credit), unit-dcol fill phase,
                                                                 overflows.                                      formal-dcol_eoc_credit (fails with a credit that
                                                                                                                 forgets one word).
E3     high      A matrix reset that realigned the crossing      A matrix reset never moves the count, and the   stream-reset_bx (matrix reset alone in
                 count would let new hits join calendar slots    matrix timestamp is loaded from it. STREAM      mid-traffic, the frames of the covered crossings
                 of old crossings, and STREAM had no flag for    flags hist_lost on the frames of the            flagged, a hit and a read in the first cycle
                 the hits the reset discarded.                   crossings the reset covered.                    after it).
E4     high      With the broadcast registered at the edge, the  A DC reports done with the sw_seq of the        unit-dcol overlap phase (tags of window 8 at
                 feet still show no request from the previous    registered broadcast under which its regions    spacing 1, each sweep started in the crossing in
                 sweep when the next sweep starts, every DC      requested, and the sweep sequencer waits for    which the last is seen done), top-overlap
                 reads as done, and the sweep ends after one     the number of the sweep in progress.            (windows 2 to 8, spacing 1). A foot that takes
                 entry.                                                                                          the unregistered sw_seq fails unit-dcol.
E5     medium    A BCR between frames with BCID 3563 and 0       Order, the model and the proof use the 16-bit   formal-sort_order (unbounded),
                 breaks an order by BCID at every BCR.           crossing count, and the BCID is a label.        stream-bcr_period, stream-wrap (70,000
                                                                                                                 crossings, so the count wraps).
=====  ========  ==============================================  ==============================================  =================================================

Review of command error handling
================================

The handling of command bit errors was reviewed against the rule that every
error ends in a flagged outcome. The finding is listed below.

=====  ========  ==============================================  ==============================================  =================================================
ID     Severity  Failing case                                    Fix                                             Test or run
=====  ========  ==============================================  ==============================================  =================================================
C1     high      A nibble is lost in the command input, and      The decoder reports every move and loss with    unit-cmd (slip reports after lost and repeated
                 before the lock moves at the next sync slot a   the crossing of the last good sync and the      nibbles and losses, single and double flips never
                 misaligned window decodes as a trigger. The     kinds of command that acted since. erc_trig     change an action), unit-trig (tags since the last
                 trigger takes a tag and its event leaves with   flags cmd_slip on the events of the tags        good sync flagged and older ones not, at 64 and 4
                 no flag.                                        accepted since that sync that have not yet      tags), top-cmd_slip (a lost nibble after a
                                                                 left, and the guard sends a CMD_SLIP error      trigger symbol: the CMD_SLIP block and the flag
                                                                 block. When the lock holds at a sync but the    on both events of that trigger),
                                                                 interval held an invalid symbol and a command   top-cmd_slip_back (a lost and a repeated nibble
                                                                 acted, the decoder sends a held report in the   around a trigger symbol read one nibble late: the
                                                                 same way.                                       held CMD_SLIP block and the flag on the waiting
                                                                                                                 events).
=====  ========  ==============================================  ==============================================  =================================================

Review of the DC bus chain timing
=================================

The request line and the bus word chain of a DC were timed over a column of
48 core rows against the 25 ns crossing. The finding is listed below.

=====  ========  ==============================================  ==============================================  =================================================
ID     Severity  Failing case                                    Fix                                             Test or run
=====  ========  ==============================================  ==============================================  =================================================
T1     high      The regions request in the crossing of the      The chain nets are specified as column wires    make synth-dcbus (TRIG and DCBUS_BUILD=stream,
                 registered broadcast, so a request of row 0     on M7 with BUFx12f repeaters every 200 um, a    WC, 48 core rows, the required wiring) passes,
                 runs up the request line, a take of row 47      requirement on the chip integration (section    and its M5 wiring runs fail, which shows that
                 and its word down the bus chain to the foot     2.5 of the readout document). A register every  the target can fail (:doc:`release`,
                 with no register. On M5 wires this misses the   16 core rows is the fallback if the             Synthesis).
                 25 ns crossing at WC.                           integration cannot meet it.
=====  ========  ==============================================  ==============================================  =================================================

Release review
==============

Release 1.0 was reviewed again before the later features. The findings
are listed below.

=====  ========  ==============================================  ==============================================  =================================================
ID     Severity  Failing case                                    Fix                                             Test or run
=====  ========  ==============================================  ==============================================  =================================================
V1     high      The reset stretch sampled the asynchronous      The pin reaches the hold logic only through     unit-rst_stretch-x (every flop from X, the
                 pin straight into its hold logic. A short low   the synchronizer wrapper erc_sync, and the      synchronizer and gap flops among them),
                 pulse near an edge can leave the hold flop      count starts two edges on, so a short reset     formal-rst_stretch (the four rules of the
                 metastable while the pin is already high, and   still ends at the seventh edge after its first  stretch, and a netlist check that the pin
                 the output feeds the asynchronous clears of     low sample. Gap flops in erc_rst_sync cover     reaches no other flop's data input),
                 the reset tree.                                 the two edges before the hold flop is set. The  unit-rst_stretch (changes between and just
                                                                 pin still asserts the output at once. The       after the edges), top-reset_per_short and
                                                                 interface asks for two high samples between     stream-reset_per_short (resets of 1 to 7 edges
                                                                 resets.                                         against the model, unchanged).
V2     medium    Two flipped bits of one line of a BCID table    Each line carries an extended Hamming code      unit-trig (seeds 56 and 57, single and double
                 give a wrong BCID with no flag, because the     with an overall parity bit, so one flipped bit  flips in the table RAM and the line buffer, each
                 line code corrects one bit and cannot tell two  is corrected and two are detected. The event    event's BCID and bcid_err and one count per
                 from one.                                       or STREAM frame that reads such a line carries  read), unit-sort (seeds 24 and 25, the same for
                                                                 bcid_err, and BCID_DERR counts each such read.  frames), tb-lanes and stream-lanes (decoder
                                                                                                                 vectors with bcid_err set), top-regs.
V3     low       Every testbench but the gate-level tops held    Every top-level testbench and the slice runs    start-states (nominal and late64 from start
                 the power-up periphery reset for four edges,    hold the power-up periphery reset for eight     seeds 1 to 8; seeds 1 to 60 also passed once,
                 where the interface asks eight. From some       edges, as the interface asks.                   outside CI), every top-level case.
                 power-up states late64 then failed the
                 decision-lag assertion of erc_region.
=====  ========  ==============================================  ==============================================  =================================================

Review of the column distribution
=================================

The distribution of the matrix edge registers and the clk_bx reset was
reviewed against the full-size timing before the later features. The
findings are listed below.

=====  ========  ==============================================  ==============================================  =================================================
ID     Severity  Failing case                                    Fix                                             Test or run
=====  ========  ==============================================  ==============================================  =================================================
D1     high      One broadcast, pixel configuration and          One copy of the broadcast, pixel configuration  make synth-full at 1 x 48 and 50 x 2 (edge check
                 timestamp register and one reset flop drove     and timestamp registers per core column at its  per model pin, clk_per paths into the column
                 all 2,400 cores, so no layout can build their   foot, kept apart in synthesis, fed by two       copies, see the release document), the
                 20 mm nets within a crossing. make synth-full   clk_per repeater rows of equal count to every   a_settled_at_edge assertion of erc_bcast_tree in
                 saw edges of up to 17.9 ns into the core        copy. The clk_bx reset passes a root row and a  every top-level case, and every top-level case of
                 models.                                         leaf row with one flop per core column. No      both builds with its case file unchanged.
                                                                 timing exception is needed.
L4     medium    With a registered clk_bx reset tree the         erc_trig, erc_sort and erc_cfg read the matrix  top-reset_bx_leaf and stream-reset_bx_leaf (a
                 synchronizer releases at R while the regions    reset from a leaf copy of the tree (the tap),   matrix reset alone in traffic, a pixel
                 are still in reset until R + D. A mask write    which releases with the columns. erc_cfg holds  configuration write held through it, triggers and
                 at R + 1 is lost, and hits before R + D are     pixel configuration requests while the matrix   frames at the release exactly, and a register read
                 lost with no history-lost flag.                 is in reset.                                    in the first crossing after it).
=====  ========  ==============================================  ==============================================  =================================================

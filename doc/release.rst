=================================
Electrum-ROC Release 1.0
=================================

.. sectnum::

Release 1.0 is the design whose VERSION register reads 0x0100. It holds the
two builds of Electrum-ROC, TRIG (top ``erc_top``, source list
``rtl/erc_trig.f``) and STREAM (top ``erc_stream_top``, source list
``rtl/erc_stream.f``), which share the matrix, command, configuration,
guard, encoder and link units. Release 1.0 was made with two release
conditions of section 3 unmet, the layout of the core's glue and
the full-size synthesis, each listed with its best figure in section 4.

This tree follows release 1.0 with the fixes of its review
(:doc:`design_review`, rows V1 to V3, D1 and L4), fine time and two
repairs of the matrix foot and the rate guard, and its VERSION register
reads 0x0102. The review fixes change the RTL of the matrix foot, the reset
trees, the reset stretch and both BCID tables, and the extended trailer and
the STREAM full frame header each gain the bcid_err flag. Fine time stores
a Gray-coded TDC phase of FT_BITS bits with every hit and sends it after
the ToT when CTRL.ft_en is set (:doc:`interface`). In the reset of a core
column the DC foot takes the broadcast sweep sequence as its done sequence
only while the broadcast carries a sweep or a flush (:doc:`readout`).
GUARD_WINDOW = 0 turns the rate guard off. The first crossing after a
write from 0 or after a periphery reset restarts the windows without
ending one, so it re-arms the stuck check and flags no pixel
(:doc:`guard`).

The RTL of this tree is that of commit 80c87b0, and the later commits
change no RTL. The figures of section 2 were measured on the RTL of this
tree (commit 80c87b0) but for those whose row or paragraph names another
tree: commit 89dbdf1, the tree before the guard restart, release 1.0,
whose VERSION reads 0x0100, the tree before fine time, whose VERSION reads
0x0101, a fine-time tree before the two repairs, or an earlier one.

Design
======

TRIG build
----------

The TRIG build records every pixel hit of the 400 x 384 matrix with its
4-bit ToT, holds it for a programmable trigger latency of 24 to 511
crossings, and sends the hits of each trigger window as one event on four
64b/66b lanes. Up to 64 tags are in flight, windows of 1 to 8 crossings may
overlap, and a trigger rejected for spacing or capacity still gives an
empty flagged event. Events leave in trigger order, quad-tree encoded, in
the format of :doc:`event_format`.

STREAM build
------------

The STREAM build has no trigger. It sends every stored pixel hit in the
frame of its own crossing, with a 16-bit crossing count, in crossing order.
erc_sort takes the place of erc_trig and erc_evb, and entries that reach it
late leave in flagged late frames (:doc:`sort`).

Ports and parameters
--------------------

Both builds have the ports listed below, with the same names, widths and
timing (:doc:`interface`).

===========  ===  ===============================  =====================================
Port         Dir  Width                            Description
===========  ===  ===============================  =====================================
i_clk_per    in   1                                periphery clock, 400 MHz
i_clk_bx     in   1                                crossing clock, 40 MHz, edges aligned
i_rst_per_n  in   1                                periphery reset, active low
i_rst_bx_n   in   1                                matrix reset, active low
i_disc       in   8*N_CROW x 8*N_CCOL              discriminator of each pixel
i_ft         in   8*N_CROW x 8*N_CCOL x FT_BITS    Gray-coded fine time of each pixel
o_inj        out  8*N_CROW x 8*N_CCOL              injection enable of each pixel
o_cal        out  1                                calibration strobe
i_cmd        in   4                                command nibble, one per crossing
o_lane       out  4 x 32                           lane words, one per crossing per lane
===========  ===  ===============================  =====================================

The product sizes of the two builds are listed below.

=========  ====  ======
Parameter  TRIG  STREAM
=========  ====  ======
N_CCOL     50    50
N_CROW     48    48
TAG_BITS   6     none
FT_BITS    3     3
=========  ====  ======

Registers
---------

Both builds have the register map of :doc:`registers`, reached through
register frames on the command input. The groups of the map are listed
below.

================  ========================================  =================
Addresses         Registers                                 Build
================  ========================================  =================
0x0000 to 0x000F  global configuration, triplicated         both
0x0010 to 0x0012  pixel configuration, readback, CNT_CLEAR  both
0x00FE            VERSION                                   both
0x00FF            CHIP_ID (0xE7C00001)                      both
0x0100 to 0x0105  command decoder lock and counters         both
0x0110 to 0x0114  trigger counters                          TRIG, 0 in STREAM
0x0120 to 0x012A  matrix drop and guard counters            both
0x0130 to 0x0132  event counters                            TRIG, 0 in STREAM
0x0140 to 0x0141  upset and readback counters               both
0x0150 to 0x0154  sorter counters                           STREAM, 0 in TRIG
================  ========================================  =================

Version
-------

VERSION (0x00FE) is read only, and a write to it is ignored. Its fields are
listed below. The value is ``VERSION_VALUE`` in ``erc_pkg`` and
``ERC_VERSION_VALUE`` in ``sw/erc_regs.h``.

=====  ====  ===========  =========
Field  Bits  Release 1.0  This tree
=====  ====  ===========  =========
major  15:8  0x01         0x01
minor  7:0   0x00         0x02
=====  ====  ===========  =========

Measured results
================

Every figure of this section names the make target that measured it.

Targets of the requirements
---------------------------

The targets of the requirements are listed below. The TRIG targets are
taken on a slice of 48 x 384 pixels (N_CCOL = 6, N_CROW = 48) at 3 GHz/cm2,
mean cluster size 4, 1 MHz Poisson triggers and latency 500, over 50,000
measured crossings run as four seeds of 12,500 (section 4.1). The STREAM
flow is taken on the same slice size over four seeds of 5,000 measured
crossings, and the link load of the full chip on the reference model.

====================  ===========================  ========================================  ======================
Target                Required                     Measured                                  Make target
====================  ===========================  ========================================  ======================
Digital inefficiency  below 0.1 % of pixel hits    0 of 38,865 hits in measured triggered    ``make targets``
                                                   windows lost, and no loss of any cause.
                                                   9 of 1,909,425 pixel hits (0.0005 %,
                                                   DROP_FULL) dropped by the matrix over
                                                   the whole runs
Encoded bits          at most 14 per pixel hit     12.19 (12.16 on the reference model)      ``make targets``
Latency               under 25 us at the 99.9th    0.975 us over 1,146 events, 1.025 us at   ``make targets``
                      percentile                   most
Command relock        within two sync intervals    worst 132 crossings (127 after a loss,    ``make unit-cmd``
                      (256 crossings) at BER 1e-4  132 after a slip) over three runs of
                                                   100,000 symbols with bursts and slips
STREAM rated flow     80 MHz/cm2, every hit in     every one of 198,072 hits of the slice    ``make stream-slice``
                      time order                   sent in its own crossing's frame, in
                                                   order, 80.12 % of the link
STREAM link load      full chip at 80 MHz/cm2      82.5 % of the link on the reference       ``make stream-load``
                                                   model (budget 85 %)
====================  ===========================  ========================================  ======================

The slice runs are listed below with their conditions, their further
figures, run time and peak memory. ``make slice-short`` and
``make stream-slice-short`` are too short to stand for the targets and the
rated flow.

============================  ==============================================================================================
Make target                   Run
============================  ==============================================================================================
``make targets``              The RTL slice, 48 x 384 pixels, 3 GHz/cm2, cluster size 4, 1 MHz Poisson triggers, latency 500
                              and 64 tags, over 50,000 measured crossings (seeds 1 to 4 of 12,500 side by side, each after
                              1,500 crossings of warm-up). Every event, readback and counter is as the model, and the
                              command relocks within 132 crossings. The measured events give 57.8 % of the link payload for
                              the full chip at this trigger rate. 70 min 2 s in all with the slice build, 1.54 GB at most,
                              32.2 to 33.1 min a seed beside layout and gate-level runs.
``make targets FT_EN=1``      The same slice, settings and seeds with ft_en written, so every event carries fine time and
                              every hit's bin is compared. It has no target. Every event, readback and counter is as the
                              model, 0 of 38,875 hits in the windows of 1,143 measured triggers are lost, 15.35 bits per
                              pixel hit (15.34 on the reference model), 0.925 us at the 99.9th percentile and 0.975 us at
                              most, and 73.5 % of the link payload for the full chip at this trigger rate. 52 min 53 s
                              with the slice already built, 0.89 GB at most, 47.8 to 51.5 min a seed beside layout, CI
                              and gate-level runs.
``make slice-short``          The RTL slice, 48 x 384 pixels, 3 GHz/cm2, 1 MHz triggers and latency 500, over 2,000
                              crossings. Every event and readback is as the model, 0 of 1,676 hits in triggered windows are
                              lost, 12.27 bits per pixel hit (target 14) and 0.875 us at the 99.9th percentile (target 25
                              us). 7 min 19 s with the slice already built, beside other runs, 0.09 GB.
``make stream-slice-short``   The STREAM RTL slice, 48 x 384 pixels, 3,000 crossings. At the full chip's hit flow at 80
                              MHz/cm2 every one of 22,967 hits is sent in its own crossing's frame, in 2,553 frames in order
                              and none late, with 2.415 pixel hits per 32-bit link word. At twice that flow 14,275 hits are
                              sent in 5,810 frames in order, 5,429 of them late, with 1.077 pixel hits per link word and no
                              hang. 5 min 10 s with the slice already built, 0.10 GB.
``make stream-slice``         The STREAM RTL slice, 48 x 384 pixels, seeds 1 to 4 of each case side by side with 5,000
                              measured crossings after 1,500 of warm-up. At the full chip's hit flow (80 MHz/cm2) the
                              hits leave in 22,141 frames in order, none late, no drop counter moves, a 32-bit link word
                              carries 2.409 pixel hits, and the last bit of a frame leaves at most 83 crossings after its
                              crossing. At twice that flow each of 396,868 hits is sent once or counted once (104,417 sent,
                              DROP_ALIAS 267,080, DROP_FULL 1,529, SORT_DROP_AGE 13,309 entries), frames not flagged late
                              leave in order, nothing hangs, the link is 98.41 % full at 0.974 pixel hits per link word, and
                              every frame of the measured crossings is late (section 4.1). 26 min 57 s in all with the slice
                              build, 1.54 GB at most, 9.5 min the longest seed, beside layout, gate-level and CI runs.
``make stream-slice``         The same slice and seeds with ft_en written and the rated case at 79 MHz/cm2 on the full chip,
``STREAM_SLICE_FT_EN=1``      the highest rate at which the reference model fits fine time in the link (:doc:`test_plan`).
``STREAM_SLICE_RATE=79`` It has no target. Each of 195,429 hits is sent with its bin in its
                              own crossing's frame, in 22,045 frames in order, none late, no drop counter moves, the link is
                              96.93 % full (96.2 to 97.6 % a seed) at 1.961 pixel hits per link word, and the last bit of a
                              frame leaves at most 127 crossings after its crossing. At 158 MHz/cm2 each of 391,957 hits is
                              sent once or counted once (84,361 sent, DROP_ALIAS 278,072, DROP_FULL 1,533, SORT_DROP_AGE
                              15,698 entries), frames not flagged late leave in order, nothing hangs, the link is 98.42 %
                              full at 0.787 pixel hits per link word, and every frame of the measured crossings is late.
                              15 min 43 s with the slice already built, 0.15 GB at most, 7.8 min the longest seed.
============================  ==============================================================================================

The proofs that the requirements name are listed below.

============  ======================================  ===============================  ===============
Property      Statement                               Make target                      Result
============  ======================================  ===============================  ===============
Hits          every hit in each event whose window    ``make formal-region_contract``  proved by parts
              holds its crossing, or counted once     and ``make formal-core_split``
              in one drop counter (one core, four
              tags)
Event order   events leave once each, in trigger      ``make formal-evb_order``        proved
              order
Grant bound   each waiting region granted in a bound  ``make formal-dcol_bus`` and     proved
                                                      ``make formal-dcol_bus_stream``
Symbol flips  no one- or two-bit flip turns a valid   ``make formal-cmd_sym``          proved
              symbol into a different action
STREAM order  frames leave in time order              ``make formal-sort_order``       proved
============  ======================================  ===============================  ===============

CI targets
----------

``make ci`` runs lint, test, elab, formal, mutants and coverage. These
targets were run by ``bash .ci/run`` on a clean clone of commit 4d14f9d,
whose RTL, tests, checks and flow this tree keeps, with an empty HOME, on
eight cores and no other job. 219 passed and none failed, in 45 min 57 s,
with 2.65 GB in the largest process. The result of each target is listed
below.

======================  ================================================================================================
Make target             Result
======================  ================================================================================================
``make lint``           Verilator -Wall and slang clean on both builds, with one waiver file that gives the reason of
                        each waiver.
``make elab``           Yosys with read_slang finds no latch, loop, undriven or multiply driven net in either build, at
                        one core column of two core rows.
``make test``           16 unit testbench targets (147 seeded runs, the core hit checks among them), the
                        reset stretch started from X in Icarus (``make unit-rst_stretch-x``), 57 TRIG and 38 STREAM
                        top-level cases against the reference model through the ports, the cases nominal and late64
                        again from start seeds 1 to 8 (``make start-states``), the lane and frame decoder self-tests and
                        the 113 reference-model unit tests. All pass, and none is listed as a known failure.
``make formal``         32 SymbiYosys tasks, none failed. 30 are proved, which are 26 unbounded proofs and
                        four cover runs with every cover reached. The unbounded proofs include the reset stretch from
                        every power-up state, and seven proofs on erc_sort with time order and entry count, the
                        end-of-column marker order and overflow, and the STREAM end-of-column FIFO overflow behind the
                        foot credit, by k-induction, and the guard window strobe and restart rules. 2 are bounded
                        (end-of-column marker counts with buffers of 4 and 2 at depth 28). The hit property at one core
                        and four tags is proved by parts, by 1-induction, in ``make formal-region_contract`` (port rules
                        of one region with free neighbours) and ``make formal-core_split`` (one concrete region among 15
                        free ones, with the pool, bus slices and count sums), and ``make formal-core_split_reach``
                        reaches all 10 covers. All three run in ``make formal``. The whole-core task
                        ``make formal-core_hits`` is undecided and runs outside ``make formal``. The test plan lists
                        each task with its time (:doc:`test_plan`).
``make mutants``        All 233 rows of the mutant table ran beside ``make mutant-equiv``. 203 were killed, 27 survivors
                        were proved equivalent, 2 are waived (M55 and M133) and 1 is open (M77), none failing, in 2,248
                        s on 8 cores beside the rest of ``make ci``. The rows M174 and M175 bring back the faults of
                        M109 and M34, whose lines are gone but whose logic is still in the design, on the lines that now
                        do the job, M176 to M190 fill the files added since the last draw, M191 to M206 were drawn for
                        the files that the column distribution, the reset stretch and the BCID line code changed, M207
                        to M229 over the lines that fine time added or changed, and M230 to M234 over the lines of the
                        DC foot in matrix reset and the guard window. M235 to M237 were drawn over the lines of the
                        guard restart and M238 to M240 written by hand over it (:doc:`test_plan`).
``make mutant-equiv``   Runs within ``make mutants``, and every proof passed in the CI run. 27 rows are
                        proved equivalent. M196 and M201 by k-induction on erc_tbase and erc_cfg. M19, M23, M26, M40,
                        M42, M123, M124, M143 and M151 by k-induction. M174 by k-induction on erc_trig_bcid with the
                        target of the design in three copies beside the walk. M53 by k-induction on a region of each
                        build and the TRIG spill pool behind their broadcast registers. M84 by k-induction on two cores
                        of each build behind the configuration register of the design and of the mutant. M169 by
                        k-induction on a 4-place STREAM end-of-column FIFO behind the foot credit. M154 by k-induction
                        on every BCID that the specification defines. M165 by k-induction with the register of the
                        design beside the mutant copy. M164 by k-induction on erc_sort_frame. M79, M81, M95, M105, M172,
                        M213 and M223 by the Yosys equivalence check of the builds cut at every register
                        (``scripts/mutants_netlist.sh``), and M228 and M229 by the same check of the STREAM and TRIG
                        builds at FT_BITS = 0, the width of the cases that build their lines.
``make coverage``       98.9 % of lines (1,467 of 1,483) and 98.2 % of branches (1,119 of 1,140) over every unit and
                        top-level run of both builds, and 38 of 38 cover point bins. The target fails below 90 % of
                        the lines or branches of the design or on a missed bin. Every file of both builds but erc_pkg
                        is at or above 90 % of lines and branches, and erc_pkg has 20 of 30 lines and 0 of 2 branches
                        (section 4.5). The checker arms of four assertions in erc_core and erc_pool, the overflow count arm of the STREAM end-of-column FIFO, which
                        ``formal-eoc_fifo_credit`` proves unreachable, and the elaboration-time keep function of erc_evb
                        are excluded, each with its reason. The unit part took 1,458 s, the TRIG top-level part 707 s
                        and the STREAM part 342 s beside the rest of ``make ci``.
======================  ================================================================================================

Synthesis
---------

The runs of ``make synth-periph``, ``make synth-chip`` and
``make synth-full`` were taken on the tree before fine time, except the
STREAM periphery rows, which come from an earlier tree just before the line
code of the STREAM BCID table. ``make synth-sort`` was run on a fine-time
tree before the repairs, whose erc_sort RTL this tree keeps, and
``make synth-dcbus`` on release 1.0. Every run but the last keeps the
copies of the global registers and the BCID table walk apart. All are
before placement, with ideal clocks and data pins only, setup at the slow
corner (WC) and hold at the fast corner (BC), at clk_per 2.5 ns and clk_bx
25 ns, on ASAP7. Each negative hold slack is a register-file write enable
or read address driven straight from a flop, which is left to the hold
repair of the layout flow. Run times were taken while the machine ran
several other jobs.

``make synth`` (SYNTH_CCOL=1, SYNTH_CROW=48) synthesizes one full core
column with the hierarchy kept, so the core, the DC bus slice and the
end-of-column buffer are each synthesized once, with the entry banks behind
ICG cells. It times erc_core alone and the rest of the column with the core
as a black box, because timing the whole column does not fit in memory. Its
figures, and those of the region alone, are listed below.

======================================  ============================================================  ======================================
Item                                    Figure                                                        Make target, run time, peak memory
======================================  ============================================================  ======================================
Setup within clk_per                    +1,184.9 ps (the encoder's packer)                            ``make synth``, 17.0 min, 1.03 GB
Hold                                    -2.3 ps at BC (clk_per, decision history macro write enable   ``make synth``
                                        straight from a flop), +30.8 ps (clk_bx, reset synchronizer)
Core alone, clk_bx                      setup +23,132 ps at WC, hold +48.5 ps at BC (a pixel level    ``make synth``
                                        flop into its ToT counter)
clk_per to clk_bx paths                 271. 75 have no cell between, 188 one and 8 more than one.    ``make synth``
                                        Worst slack +2,332.3 ps (the timestamp seed into the column
                                        timestamp)
clk_bx to clk_per paths                 586, of which 524 from the status of the column foot. 301     ``make synth``
                                        have no cell between, 56 one and 229 more than one. 32 run
                                        from the hold flop of the periphery reset stretch into the
                                        asynchronous clears of the clk_per reset tree, with recovery
                                        +2,111.8 ps at WC, and the other 554 have +2,192.4 ps at
                                        worst. The worst removal slack is +48.0 ps at BC (the
                                        synchronized pin of the reset stretch into its gap flops)
Region                                  2,302 to 2,672 cells (each of the 16 regions of the core is   ``make synth``
                                        mapped on its own), 792 ICG cells per core
Region alone                            TRIG 2,333 cells (455 flops, 48 ICG cells), STREAM 1,428      ``make synth-region``, 157 s, 0.18 GB
                                        cells (253 flops, 24 ICG cells), mapped as one module.
                                        :doc:`region` splits them by function
Spill pool                              6,254 cells per core                                          ``make synth``
Core                                    47,734 cells                                                  ``make synth``
DC bus slice                            324 cells                                                     ``make synth``
End-of-column buffer                    7,248 cells                                                   ``make synth``
Trigger table                           46,390 cells, with the event queue, the BCID table and the    ``make synth``
                                        decision history on three 128 x 64 register files, of which
                                        the BCID table with its walk copies and line code is 4,328
Column of 48 cores with the periphery   2,552,703 cells, 376,915 um2                                  ``make synth``
======================================  ============================================================  ======================================

``make synth-dcbus`` times the DC bus chain of a column of 48 core rows
against the 25 ns crossing at WC. It passes on the wiring that the column
requires of the chip integration, M7 with a BUFx12f_ASAP7_75t_R repeater
every 200 um (:doc:`readout`, section 2.5). Its runs are listed below.

====================  ================================================================  ==================================================
Build, wiring         Figure                                                            Make target, run time, peak memory
====================  ================================================================  ==================================================
TRIG, M7, BUFx12f     slack +1,553 ps at WC against 25 ns. The path of 23,439 ps runs   ``make synth-dcbus``, 114 s with every netlist
                      from ``bcast_r`` into core row 0, up the request line, through    already made, of which 43 s and 0.85 GB for the
                      the take of row 47 and down the bus to the foot, 48 hops up at    timing
                      226 ps and 48 down at 259 ps a hop, the worst hop 740 ps (the
                      core's arc from ``i_bcast`` to ``o_req`` and the take of the
                      slice). The grant of row 47 has +13,381 ps and the broadcast to
                      row 47 +12,615 ps
STREAM, M7, BUFx12f   slack +1,292 ps (23,699 ps) from ``bcast_r`` into core row 0, up  ``make synth-dcbus DCBUS_BUILD=stream``, 6.0 min
                      the request lines, through the take of row 47 and down the bus    and 1.15 GB with the STREAM core (1.7 min), slice
                      to the foot, 48 hops up at 229 ps and 48 down at 261 ps a hop,    and column (3.6 min, 0.34 GB) synthesized side by
                      the worst hops 708 ps up and 533 ps down. The grant of row 0,     side, of which 78 s and 1.1 GB for the timing
                      after the top of the request lines has come back down, has
                      +4,702 ps and the broadcast to row 47 +12,842 ps
TRIG, M5, BUFx12f     slack -5,700 ps (30,690 ps), 295 ps a hop up and 341 ps down.     ``make synth-dcbus DCBUS_LAYER=M5``, FAIL on
                      Does not meet the requirement                                     negative slack, 141 s with every netlist already
                                                                                        made, of which 61 s and 0.85 GB for the timing
TRIG, M5, BUFx4       slack -16,389 ps (41,368 ps), 431 ps a hop up and 427 ps down,    ``make synth-dcbus DCBUS_LAYER=M5 DCBUS_REPEATER=BUFx4_ASAP7_75t_R``,
                      the worst hop 950 ps. The grant of row 47 has +3,585 ps and the   FAIL on negative slack, 188 s with every netlist
                      broadcast to row 47 +357 ps. Does not meet the requirement        already made, of which 70 s and 0.85 GB for the
                                                                                        timing
====================  ================================================================  ==================================================

``make synth-periph`` synthesizes the periphery of each build at N_DC = 200
and 64 tags with the matrix as a black box. Its figures are listed below.

============================  ================================================================  ========================================
Item                          Figure                                                            Make target, run time, peak memory
============================  ================================================================  ========================================
TRIG periphery                1,686,384 cells, 245,604 um2, of which the 200 end-of-column      ``make synth-periph BUILD_KIND=trig``,
                              buffers are 1,205,600 cells, the merge tree 258,968, erc_guard    30.0 min in synthesis, 1.6 GB, and
                              110,876 and erc_trig 48,788                                       timing 9.2 min, 5.9 GB
TRIG setup within clk_per     +347.6 ps from every flop, the reset tree included. The worst     ``make synth-periph BUILD_KIND=trig``
                              path runs from a configuration register of erc_cfg into the
                              buffer flops of all 200 end-of-column buffers. The reset tree
                              (formerly -4,676 ps) and the sweep start (formerly -205 ps) are
                              no longer among the worst ten endpoints and are not reported on
                              their own
TRIG hold at BC               -2.3 ps (clk_per, decision history macro write enable of          ``make synth-periph BUILD_KIND=trig``
                              erc_trig, driven straight from the ``o_xflags`` flop of
                              erc_guard, as in the core column), +30.8 ps (clk_bx, reset
                              synchronizer)
TRIG crossings                clk_per to clk_bx 147 paths, 131 through only the capture flop's  ``make synth-periph BUILD_KIND=trig``
                              reset gate and 16 through more than one cell, worst +2,321.8 ps.
                              clk_bx to clk_per 291 paths, 15 into one flop each with worst
                              +2,305.7 ps, and 276 from the hold flop of the reset stretch
                              into the clears of the reset tree, with recovery +1,167.5 ps at
                              WC and removal +399.5 ps at BC
STREAM periphery              1,196,200 cells, 173,898 um2, of which the 200 end-of-column      ``make synth-periph BUILD_KIND=stream``,
                              FIFOs are 965,200 cells, erc_guard 112,142 and erc_sort 64,765    40.5 min in all with timing, 1.6 GB in
                                                                                                synthesis and 4.2 GB in timing
STREAM setup within clk_per   +738.1 ps from every flop, the reset tree included (formerly      ``make synth-periph BUILD_KIND=stream``
                              -1,093 ps on the single reset net). The worst path runs from the
                              encoder's length register to the round-robin pointer of
                              erc_sort, and the read data of an end-of-column FIFO follows at
                              +752.1 ps
STREAM hold at BC             -2.3 ps (clk_per, BCID table macro write enable of erc_sort       ``make synth-periph BUILD_KIND=stream``
                              straight from a flop, as in TRIG), +30.8 ps (clk_bx, reset
                              synchronizer)
STREAM crossings              clk_per to clk_bx 147 paths, 131 through one cell and 16 through  ``make synth-periph BUILD_KIND=stream``
                              more, worst +2,321.8 ps. clk_bx to clk_per 294 paths, 15 into
                              one flop each with worst +2,305.7 ps, and 279 from the hold flop
                              of the reset stretch into the clears of the reset tree, with
                              recovery +1,157.6 ps at WC and removal +402.3 ps at BC
============================  ================================================================  ========================================

The full chip, the timing of erc_top in one run and erc_sort alone are
listed below.

============================  ================================================================  ========================================
Item                          Figure                                                            Make target, run time, peak memory
============================  ================================================================  ========================================
Full TRIG chip                108,048,684 cells, 15,507,554 um2. The matrix is 50 times one     ``make synth-chip``, from the cell
                              core column (106,362,300 cells, 15,261,950 um2) and the TRIG      counts of ``make synth`` and
                              periphery with its reset tree adds 1,686,384 cells and 245,604    ``make synth-periph BUILD_KIND=trig``
                              um2. Before the region reductions the chip was 119,769,631 cells  on the same tree
                              and 16,538,558 um2
erc_top in one timing run     PASS at 1 x 48 and 50 x 2 before placement, with the core's       ``make synth-full``, 478 s and 1,476 s,
                              ports buffered: every setup, hold, recovery and removal slack is  1.40 GB and 4.35 GB
                              non-negative and every edge into a model is within its 320 ps
                              range. At 50 x 48 the synthesis has not run to the end. Section
                              2.4 gives the runs
erc_sort alone at N_DC = 200  67,156 cells, 10,987.1 um2, at FT_BITS = 3 with the line code of  ``make synth-sort``, 12 min, 0.65 GB
                              the BCID table. Setup +961.3 ps between flops and +560.3 ps at
                              the outputs. Hold -1.7 ps at BC (an address input of the
                              free-list register file straight from a flop). :doc:`sort` gives
                              the run without fine time
============================  ================================================================  ========================================

Full chip timing
----------------

``make synth-full`` synthesizes erc_top with erc_core, erc_core_bus and
erc_eoc as black boxes, each unit synthesized once as in ``make synth``, and
times the whole netlist in one OpenSTA run, with the WC libraries for setup
and the BC libraries for hold. The size is set by ``FULL_CCOL`` and
``FULL_CROW`` (50 and 48 by default). The front end reads port-only copies
of the three units, because it elaborates the body of every instance,
black boxes included. ``make synth-full-timing`` repeats the buffering,
the models and the timing on netlists already made.

The core always enters the timing as a Liberty model that OpenSTA writes
from its netlist at each corner (``write_timing_model``). The end-of-column
buffer and the bus slice are models when named in ``FULL_MODELS`` and
netlists otherwise. Before the timing run, the port paths of each modelled
netlist are found with a zero delay on every port, and the model must carry
exactly these arcs: setup and hold on every input that reaches a flop, a
clock-to-output arc on every output driven from a flop, and a combinational
arc for every path from port to port. The flop-to-flop paths inside a
modelled unit are timed in the same step, at each corner.

The run reports the worst setup and hold slack of each clock and of the
recovery and removal checks, the worst paths into, out of and through the
cores, the clock crossings of ``syn/report.tcl`` and every kind of
``check_setup``. The reset inputs are false paths in the constraints, so
they have no input delay and the flop that samples the periphery reset pin
is an unconstrained endpoint. Any other entry fails the target, as do
negative setup slack, a missing report line and a model that does not
match its netlist.

A model holds only for the edges it was taken with. The range is the
largest input transition in the tables of the model, or, when its tables
have none, the smallest ``default_max_transition`` of the corner's
libraries that hold a cell of the unit (``syn/model_range.py``). The models
of ``write_timing_model`` carry single setup and hold values, so the
library limit of 320 ps applies at both corners. Every model input pin is
checked at WC and BC, and any edge beyond the range is listed in the
timing report and fails the target, naming the pin and its edge.

The product size has not run to the end on this machine, so no full-size
netlist exists. Its front end took 254 s and 3,443 MB. One synthesis run
reached 7,858 MB in technology mapping after 1,196 s, another about 9 GB in
the ABC mapping of the periphery modules after 45 minutes, and one on the
fine-time tree was killed for memory at 9.8 GB after 44 minutes. Outside
the units the matrix holds 34,398 cells per core column, so the full-size
timing run would hold about 2.2 million instances, about 10 GB at the
4.4 kB per instance measured below. The runs at one column of 48 core rows
and at 50 columns of two rows are listed below. The first has the full column
height, the second the full periphery and the matrix root at full width.

====================  ===================================  ===================================
Item                  1 x 48                               50 x 2
====================  ===================================  ===================================
Make target           ``make synth-full FULL_CCOL=1        ``make synth-full FULL_CCOL=50
                      FULL_CROW=48 FULL_MODELS=erc_core``  FULL_CROW=2 FULL_MODELS="erc_core
                                                           erc_eoc"``
Result                fail, 6,624 edges beyond 320 ps      fail, 16,100 core and 5,609 buffer
                      into the core models                 model edges beyond 320 ps
Cells                 2,262,875 and 323,951 um2            6,210,035 and 902,446 um2
Instances timed       217,076, of which 48 core models     742,354, of which 100 core and 200
                                                           buffer models
Setup, clk_per        +1,337.2 ps (encoder packer)         +650.5 ps (configuration register
                                                           into a buffer model, see below)
Setup, clk_bx         +1,981.0 ps                          +478.3 ps (clk_bx reset synchronizer
                                                           into the timestamp)
Hold                  -2.3 ps (clk_per, register file      -2.3 ps (clk_per, the same),
                      write enable), +30.8 ps (clk_bx)     +30.8 ps (clk_bx)
Recovery, removal     +2,252.8 ps, +86.9 ps                +1,160.3 ps, +399.4 ps
Into the cores        setup +15,790.9 ps (reset),          setup +6,396.2 ps (reset),
                      hold +151.0 ps                       hold +168.6 ps
Out of the cores      setup +19,385.3 ps, hold +52.5 ps    setup +23,662.0 ps, hold +48.9 ps
into flops            (hold: readback into the foot)       (hold: status into the segment sum)
Through the cores     setup +16,601.6 ps, hold +493.4 ps   setup +17,827.5 ps, hold +785.2 ps
clk_per to clk_bx     264 paths, worst +1,981.0 ps         1,250 paths, worst +1,596.8 ps
clk_bx to clk_per     511 paths, worst +2,252.8 ps         15,515 paths to flops and buffer
                                                           model pins, worst +1,160.3 ps
Unconstrained         the periphery reset pin flop only    the periphery reset pin flop only
Synthesis of the top  272 s, 610 MB                        925 s, 2,419 MB
Timing run            61 s, 1,160 MB                       196 s, 3,437 MB
====================  ===================================  ===================================

The models of erc_core and erc_eoc carry every port path of their
netlists at both corners. ``write_timing_model`` leaves the clock-to-output
arc of o_bus[0], which the slice drives from its pointer flop, out of the
erc_core_bus model, so both runs link the slice netlists, and a run with
the slice as a model fails.

The slack figures of the table are those of the models, which see sharp
edges, so they are too optimistic wherever an edge is beyond the range.
The slowest edges per model input are given in the table below, at WC and
BC, with the number of pin and corner pairs beyond 320 ps.

===========  ============  ================================  ================================
Model        Input         1 x 48                            50 x 2
===========  ============  ================================  ================================
erc_core     i_rst_n       19,296 ps and 7,574 ps, 96        40,051 ps and 15,735 ps, 200
erc_core     i_bcast       11,579 ps and 4,923 ps, 4,704     24,117 ps and 10,253 ps, 10,700
erc_core     i_ts          8,620 ps and 3,621 ps, 864        17,940 ps and 7,536 ps, 1,800
erc_core     i_pcfg        1,347 ps and 560 ps, 960          2,800 ps and 1,164 ps, 3,400
erc_eoc      i_col_limit   not a model                       2,327 ps and 971 ps, 5,200
erc_eoc      i_bx_stb      not a model                       1,106 ps and 464 ps, 400
erc_eoc      i_foot        not a model                       366 ps at WC only, 9
===========  ============  ================================  ================================

One synchronizer flop (u_periph/u_rst_bx.sync_r[1]) drives the clk_bx
reset into every core with no buffer tree before placement. With its edges
the core netlist alone loses 4.5 ns and 9.4 ns of setup slack from i_rst_n to
its region flops (o_automask), so the reset path into the cores has about
+11.3 ns at 1 x 48 and about -3.0 ns at 50 x 2, not the +15,790.9 ps and
+6,396.2 ps of the table. In the 50 x 2 run the worst clk_per path ends at
the column limit input of a buffer model with a 2,327 ps edge, because the
configuration flop drives all 200 buffers unbuffered. The buffer netlist
alone loses 312 ps of setup slack at that edge, so the path has about
+338 ps, not +650.5 ps.

Before the models are written, ``make synth-full`` buffers each unit
netlist with the resizer of OpenROAD (``repair_design -pre_placement``) at
WC, as the layout flow does ahead of placement, and the top netlist with
the unit models linked through an abstract LEF view (``syn/model_lef.py``).
Nothing is placed, so every net is timed with pin loads only and no wire
capacitance. The tables above were taken before this step. The runs after
it are given below.

====================  ===================================  ===================================
Item                  1 x 48                               50 x 2
====================  ===================================  ===================================
Result                fail, 1,788 edges beyond 320 ps      fail, 2,000 edges beyond 320 ps
Buffers, units        erc_core 3,327, erc_eoc 476,         the same
                      erc_core_bus 20
Buffers, top          15,155 (222,615 to 237,770           64,609 (749,935 to 814,544
                      instances), 82 s, 1,345 MB           instances), 254 s, 4,089 MB
Setup, clk_per        +1,193.6 ps (encoder packer)         +1,164.7 ps (encoder packer)
Setup, clk_bx         +2,314.3 ps (timestamp)              +2,304.6 ps (timestamp)
Hold                  +10.7 ps (clk_per), +33.1 ps         +10.7 ps (clk_per), +33.1 ps
                      (clk_bx)                             (clk_bx)
Recovery, removal     +2,240.0 ps, +86.7 ps                +2,246.5 ps, +86.2 ps
Reset into the cores  setup +23,836.2 ps, hold +413.0 ps,  setup +23,131.2 ps, hold +727.6 ps,
                      edge 1,527 ps at WC                  edge 3,174 ps at WC
Edges beyond 320 ps   i_ts 8,596 ps, i_bcast 6,044 ps,     i_ts 17,893 ps, i_bcast 12,584 ps,
                      i_rst_n 1,527 ps (WC)                i_rst_n 3,174 ps (WC), none into
                                                           the buffer models
Timing run            78 s, 1,238 MB                       215 s, 3,673 MB
====================  ===================================  ===================================

The whole target took 257 s at 1,345 MB peak at 1 x 48 and 605 s at
4,089 MB at 50 x 2, on netlists already made. The resizer sizes the reset
driver up to one INVx13 that drives every core, so the reset edge stays at
1,527 ps and 3,174 ps. It ends with 19 and 10 slew and capacitance
violations, on the timestamp nets from u_periph/u_tbase.o_ts, on some
broadcast nets and on the reset, which it leaves as they are (the cause was
not found), so the target still fails. The model slack of the reset path
holds only for a sharp edge, and the core netlist was not timed alone with
the buffered edge. The reset row was found by a separate OpenSTA query of
the buffered top, with the paths from u_periph/u_rst_bx.sync_r[1] to the
i_rst_n pins of the core models. Wire loads are left to the layout.

The runs above were taken on the release 1.0 tree, without buffers on the
core's ports. The target now buffers them, and the runs of the tree before
fine time with the column registers of :doc:`readout` and the clk_bx reset
tree of :doc:`microarchitecture` pass at both sizes.

Before its models are written, the core netlist gets a buffer on every
input and output port (``buffer_ports``), as the flow does in the global
placement of the core's own layout, and is then buffered with
``repair_design -pre_placement`` like the other units. Each input pin of
the core model then presents the 0.51 fF of one BUFx2, where it presented
the logic behind it before (up to 68 fF on i_bcast, 50 fF on i_ts and
28 fF on i_rst_n), and the paths inside start at that buffer.
The flow's ``DONT_USE_CELLS`` apply to every buffering step, so the port
buffers are BUFx2 and not HB3xp67. The timing report lists every input
pin of each model with its slowest edge over all instances at WC and BC,
the range of the model and PASS or FAIL, and gives one line per port and
the slowest pin of each model. The target prints the port lines, writes
the pin lines to ``edges.txt`` in its folder and fails on any pin beyond
the range.

The runs on the RTL with the column registers and the clk_bx reset tree
are given below. Both sizes pass.

=========================  ===================================  ===================================
Item                       1 x 48                               50 x 2
=========================  ===================================  ===================================
Make target                ``make synth-full FULL_CCOL=1        ``make synth-full FULL_CCOL=50
                           FULL_CROW=48 FULL_MODELS=erc_core``  FULL_CROW=2 FULL_MODELS="erc_core
                                                                erc_eoc"``
Result                     pass                                 pass
Cells                      2,262,797 and 324,050 um2            6,224,929 and 906,872 um2
Buffers                    core 800 at the ports and 4,586      core the same, top 765,629 to
                           more, top 223,197 to 239,756         832,624 instances
                           instances
Setup, clk_per             +1,200.7 ps (encoder packer)         +1,222.1 ps (encoder packer)
Setup, clk_bx              +2,332.9 ps (seed repeater into the  +2,331.1 ps (the same)
                           column timestamp)
Hold                       +7.6 ps (clk_per, BCID error flag    +7.6 ps (clk_per, the same),
                           into the event queue register        +30.8 ps (clk_bx)
                           file), +30.8 ps (clk_bx, reset
                           synchronizer)
Recovery, removal          +2,219.0 ps, +55.9 ps                +2,213.2 ps, +55.9 ps
Edges into erc_core        206 pins pass, slowest i_rst_n       206 pins pass, slowest i_rst_n
                           35.1 ps at WC and 12.8 ps at BC,     38.3 ps at WC and 13.5 ps at BC,
                           range 320 ps                         range 320 ps
Edges into erc_eoc         not a model                          203 pins pass, slowest i_rst_n
                                                                41.8 ps at WC and 16.7 ps at BC,
                                                                range 320 ps
clk_per into the column    132 flops, setup +2,332.9 ps, hold   6,600 flops, setup +2,331.1 ps,
copies                     +36.7 ps                             hold +37.3 ps
clk_per repeater rows      224 flops, setup +2,353.7 ps, hold   2,912 flops, setup +2,299.5 ps,
                           +36.7 ps                             hold +37.0 ps
clk_bx reset leaves        2 flops (the column and the tap),    51 flops, setup +24,864.6 ps and
                           setup +24,870.8 ps and hold +30.8    hold +30.8 ps into them, setup
                           ps into them, setup +24,380.7 ps     +24,398.2 ps and hold +52.0 ps
                           and hold +54.0 ps out of them        out of them
clk_per to clk_bx          270 paths, worst +2,332.9 ps         6,738 paths, worst +2,331.1 ps
clk_bx to clk_per          511 paths, worst +2,217.9 ps         15,515 paths, worst +2,160.0 ps
Unconstrained              the periphery reset pin flop only    the periphery reset pin flop only
Run time                   478 s (top synthesis 264 s, top      1,476 s (top synthesis 932 s, top
                           buffering 64 s, timing 57 s)         buffering 222 s, timing 213 s)
Peak memory                1,396 MB (top buffering)             4,349 MB (top buffering)
=========================  ===================================  ===================================

The same scripts on the release RTL, with one broadcast, configuration and
timestamp register and one reset synchronizer flop for the whole matrix,
give the figures below. The 1 x 48 run was taken before the report of the
column copies and the reset leaves was added, so it passed. At 50 x 2
every edge and every slack is within its limit, and the target fails only
because that RTL has no repeater rows and no reset leaves.

=========================  ===================================  ===================================
Item                       1 x 48                               50 x 2
=========================  ===================================  ===================================
Result                     pass (without the copy and leaf      fail, no repeater rows and no
                           report)                              reset leaves
Cells                      2,262,875 and 323,951 um2            6,210,035 and 902,446 um2
Setup, clk_per             +1,181.3 ps (encoder packer)         +1,144.4 ps (encoder packer)
Setup, clk_bx              +2,322.1 ps (timestamp)              +2,322.1 ps (timestamp)
Hold                       +7.6 ps (clk_per), +30.8 ps          +7.6 ps (clk_per), +30.8 ps
                           (clk_bx)                             (clk_bx)
Recovery, removal          +2,260.9 ps, +80.6 ps                +2,250.5 ps, +84.9 ps
Edges into erc_core        206 pins pass, slowest i_ts[1]       206 pins pass, slowest i_ts[0]
                           30.1 ps at WC, 13.1 ps at BC         30.1 ps at WC, 12.8 ps at BC
Edges into erc_eoc         not a model                          203 pins pass, slowest i_rst_n
                                                                41.8 ps at WC, 16.7 ps at BC
Run time                   260 s top synthesis                  1,501 s (top synthesis 978 s, top
                           (``make synth-full-netlist``), then  buffering 211 s, timing 189 s)
                           227 s for the rest
Peak memory                1,397 MB (top buffering)             4,270 MB (top buffering)
=========================  ===================================  ===================================

Without the port buffers the edge check fails as before. On the release
RTL at 1 x 48, ``make synth-full-timing FULL_PORT_UNITS=`` on the same
netlists fails on 20 pins beyond 320 ps, all nine i_ts bits (up to
8,598.6 ps at WC and 3,610.9 ps at BC) and eleven i_bcast bits (up to
6,671.4 ps at WC). Each i_ts pin of that model loads its net with 50 fF,
and the resizer leaves the timestamp flops at 2.4 pF against their
92 fF limit. The run took 238 s and 1,396 MB.

Nothing is placed, so every net is timed with pin loads only. The column
nets of the timestamp, broadcast and reset span 48 core rows in the chip,
and their wires are not in these figures.

The full chip is counted from the two runs by ``syn/cells.py --chip 50``,
as 50 times the matrix of the 1 x 48 run and the 50 x 2 run without its
matrix. The table below compares it with ``make synth-chip``, which takes
the same core column and the periphery of ``make synth-periph``.

=========================  ==================  ====================  ==============
Part                       By the full runs    ``make synth-chip``   Difference
=========================  ==================  ====================  ==============
Matrix, 50 x one column    106,362,300 cells   106,362,300 cells     none
Periphery                  1,685,005 cells     1,686,384 cells       -1,379 cells
Full TRIG chip             108,047,305 cells   108,048,684 cells     -1,379 cells
Full TRIG chip, area       15,507,562 um2      15,507,554 um2        +8 um2
=========================  ==================  ====================  ==============

The matrix is the same column in both counts. The synthesis of
``make synth-periph`` gives 1,686,957 cells and 245,676 um2 on the tree
before fine time,
573 cells more than the figure above, so the periphery has changed since
that figure was taken. The periphery of the 50 x 2 run is 1,952 cells
(0.12 %) below that run, because the flow maps the same
modules differently beside a synthesized matrix than beside a black box.
The merge tree is 1,446 cells smaller, the encoder 633 cells smaller and
erc_trig 357 cells larger. Both counts repeat the matrix root registers and
the readback of one column 50 times, where the chip has them once.


Layout
------

``make pnr`` lays out one block with the stock OpenROAD flow from
``syn/pnr.mk`` and ``syn/pnr.sdc``, and ``syn/pnr_report.tcl`` reads the
result into a table. The report fails on a missing figure, an unrouted net,
a router violation, a negative slack, a wrong macro count or a driver with a
load and no parasitics. Each input and output has a maximum delay of 40 %
and a minimum delay of 5 % of the clock period, and no path is excepted.
The flow repairs hold with a margin of 20 ps (``HOLD_SLACK_MARGIN``). Power
uses the tool's default switching activity.

Both blocks are past 40,000 cells, so each is laid out as the requirements
allow past that size. The trigger table is laid out flat at a reduced size
of 32 tags on 40 DCs with its three 128 x 64 register files
(``make pnr PNR_BLOCK=erc_trig``, where ``PNR_SIZE=reduced`` is the
default), from the same config and SDC as the full size (``PNR_SIZE=full``,
64 tags on 200 DCs). Only the done reduction of the sweep sequencer grows
with N_DC, at about 14 cells a DC, so fewer DCs alone leave the block above
40,000 cells. The reduced size halves the tags, which keeps every
tag-indexed structure with one select level less, so its tag select paths
are one mux level shorter than at full size (:doc:`test_plan`, section on
layout). The core (erc_core, 42,566 cells in the flow's synthesis on a
tree before release 1.0) is laid out unit by unit, its
region (``make pnr PNR_BLOCK=erc_region``) and its spill pool
(``make pnr PNR_BLOCK=erc_pool``) each alone on clk_bx. Its glue, 2,529
cells of the 42,566, is placed and globally routed only in the hierarchical
core below.

The runs that passed ``make pnr`` are listed below. Every net is routed,
the router leaves no violation, and setup and hold are non-negative at WC
and BC. erc_region and erc_pool were laid out on this tree and erc_trig on
commit 542d897. The whole core below was laid out flat on a tree before
release 1.0 whose commit was not recorded, and from the unit abstracts on
commit 8b9bbd5, which also comes before release 1.0. The erc_trig RTL of
542d897 (section 4.3) and the erc_core RTL of both core trees, which lacks
fine time and the guard restart, differ from this tree's, so their figures
are those of the older RTL.

======================  ==============================================  ================================================  ==============================================
Item                    erc_trig reduced                                erc_region                                        erc_pool
======================  ==============================================  ================================================  ==============================================
Make target             ``make pnr PNR_BLOCK=erc_trig PNR_CORES=4``,    ``make pnr PNR_BLOCK=erc_region PNR_CORES=3``,    ``make pnr PNR_BLOCK=erc_pool PNR_CORES=3``,
                        PASS                                            PASS                                              PASS
Clock                   clk_per, 2,500 ps                               clk_bx, 25,000 ps                                 clk_bx, 25,000 ps
Setup, WC and BC        +738.7 ps and +1,102.7 ps                       +4,155.7 ps and +4,608.9 ps                       +3,688.0 ps and +4,408.8 ps
Hold, BC and WC         +2.7 ps and +62.0 ps                            +30.6 ps and +67.0 ps                             +51.6 ps and +104.4 ps
Parasitics              extracted, every driver with a load annotated   extracted, every driver with a load annotated     extracted, every driver with a load annotated
Unrouted nets           0                                               0                                                 0
Router violations       0 after five iterations                         0 after six iterations                            0 after six iterations
Standard cells          28,367                                          2,859                                             7,260
Macros                  3 register files, 128 x 64                      none                                              none
Cell area               4,500.4 um2, macros included                    441.1 um2                                         850.1 um2
Die                     95.36 x 95.36 um                                30.37 x 30.37 um                                  45.47 x 45.47 um
Utilisation             51.8 %                                          55.5 %                                            45.3 %
Power, WC and BC        10.7 mW and 12.9 mW                             0.034 mW and 0.042 mW                             0.134 mW and 0.193 mW
Wall time, memory       49 min 56 s from detailed routing on, 9.1 GB    43 min 58 s from the global routes, 3.98 GB       45 min 26 s, 3.56 GB (detailed routing
                        (detailed routing 46 min 23 s on four threads)  (detailed routing 42 min 20 s beside a CI run)    38 min 18 s, beside other runs)
======================  ==============================================  ================================================  ==============================================

The whole core was also taken through the flow flat and with its 16 regions
and pool as macros from their abstracts. Neither run finished detailed
routing, because each stopped for memory in its first iteration. Their
figures at global routing, with parasitics estimated from the global routes
(``make pnr-report PNR_STAGE=5_1_grt``), are listed below. The hierarchical
core times the macro boundaries with the Liberty models of the units'
abstracts, which ``syn/pnr_abstract.tcl`` writes from their routed layouts.

======================  ==============================================  ==============================================
Item                    erc_core flat                                   erc_core from the unit abstracts
======================  ==============================================  ==============================================
Make target             ``make pnr PNR_BLOCK=erc_core PNR_CORES=6``     ``make pnr PNR_BLOCK=erc_core PNR_HIER=1``
Setup, WC               +3,780.4 ps                                     +3,690.0 ps
Hold, BC                +44.0 ps                                        +39.6 ps
Cells                   42,566                                          4,002 and 17 unit macros
Cell area               7,140.1 um2, 4.5 % of the 400 x 400 um of the   14,649.7 um2 with the macros, 9.2 % of it
                        8 x 8 pixels above the core
Die                     124.73 x 124.73 um                              216.91 x 174.32 um, 23.6 % of it
Detailed routing        11,417 violations at 80 % of the first          stopped at 9 GB, at 10 % of the first
                        iteration when the system killed it at 14.5 GB  iteration on four threads and past 20 % on
                        on six threads                                  two, its memory growing with every part
                                                                        finished
======================  ==============================================  ==============================================

Layout of the periphery
-----------------------

The periphery blocks are laid out by ``make pnr`` from the same
``syn/pnr.mk``, ``syn/common.mk`` and ``syn/pnr.sdc`` as the core's units,
on clk_per at 2,500 ps, with a maximum delay of 40 % and a minimum delay of
5 % of the period on every input and output. Each run used three threads
(``PNR_CORES=3``), but that of erc_guard four, and a build folder of its own, and
``syn/pnr_report.tcl`` gave every figure below. Wall time and peak memory
are those of ``/usr/bin/time`` around the whole ``make pnr``, and the
peak was reached in detailed routing in every run that got there.

The end-of-column buffer of the TRIG build (erc_eoc) is laid out whole.
The event builder (erc_evb) is laid out at N_DC = 8, the default of its
unit tests, because its merge tree alone is 258,968 cells at 200 DCs. The
tree is N_DC - 1 registered nodes of one kind, so the paths between its
stages are those of the full tree.

The shared periphery (erc_periph) and the STREAM sorter (erc_sort) are both
past 40,000 cells at N_DC = 8, so each is laid out unit by unit, as the
table below gives (cell counts of ``make pnr-synth`` on the tree before
fine time). Only erc_guard grows with N_DC in erc_periph, and it is laid
out at N_DC = 8 for the same reason as erc_evb. In erc_sort only the
round-robin input grows with N_DC, so the sorter stays past 40,000 cells at
any size, and its units are laid out at their full size. The glue of both
blocks is not laid out on its own. That
of erc_periph holds the reset synchronizers, the reset stretch, the time
base and the clk_bx port registers, the only logic of the periphery in
clk_bx.

=============  ==================  ======================================
Block          Cells at N_DC = 8   Units laid out
=============  ==================  ======================================
erc_periph     62,111              erc_cmd, erc_cfg, erc_guard, erc_enc,
                                   erc_link
erc_sort       49,617              erc_sort_cal, erc_sort_frame,
                                   erc_sort_group, erc_sort_bcid
=============  ==================  ======================================

``syn/pnr.sdc`` also gives erc_periph both of its clocks, as
``syn/constraints.sdc`` does: clk_per on i_clk_per, clk_bx generated from it
divided by 10 on i_clk_bx, and the reset pins false-pathed. Of its other
ports, i_cmd, o_lane, o_cal, o_rst_bx_n and o_rst_per_pin_n are delayed
against clk_bx and the rest against clk_per. It was checked on the
synthesized netlist of ``make pnr-synth PNR_BLOCK=erc_periph`` only, where
every port but the two reset pins has its delays, and the only
unconstrained endpoint is the first synchronizer flop of the periphery
reset pin.

Whole and reduced blocks
~~~~~~~~~~~~~~~~~~~~~~~~

The two blocks below passed ``make pnr``. erc_eoc was laid out on commit
89dbdf1, whose erc_eoc RTL this tree keeps, and erc_evb on the release 1.0
tree, whose erc_evb RTL lacks the review fixes and fine time of this tree,
so its figures are those of the older RTL.

================================  ===================================  ===================================
Item                              erc_eoc                              erc_evb, N_DC = 8
================================  ===================================  ===================================
Make target                       ``make pnr PNR_BLOCK=erc_eoc         ``make pnr PNR_BLOCK=erc_evb
                                  PNR_CORES=3``, PASS                  PNR_CORES=3``, PASS
Clock                             clk_per, 2,500 ps                    clk_per, 2,500 ps
Setup slack, WC and BC            +652.4 ps and +1,121.1 ps            +97.1 ps and +311.4 ps
Hold slack, BC and WC             +34.6 ps and +39.1 ps                +49.3 ps and +41.1 ps
Parasitics                        extracted, every driver with a       extracted, every driver with a
                                  load annotated                       load annotated
Nets without routing, router      0, 0 after six iterations            0, 0 after five iterations
violations
Standard cells                    7,001                                10,584
Macros                            none                                 none
Cell area, macros included        1,045.6 um2                          1,531.6 um2
Die, utilisation                  47.59 x 47.59 um, 50.6 %             55.52 x 55.52 um, 53.9 %
Power, WC and BC                  1.580 mW and 2.510 mW                2.910 mW and 4.650 mW
Wall time, peak memory            11 min 10 s, 3.15 GB                 30 min 59 s, 3.99 GB (detailed
                                                                       routing 23 min 59 s)
================================  ===================================  ===================================

Units of erc_periph
~~~~~~~~~~~~~~~~~~~

The units of erc_periph are laid out in its TRIG form (STREAM = 0 for
erc_enc). erc_cmd and erc_cfg were laid out on the tree before fine time
and erc_link on release 1.0. Each erc_enc run was made on one of these two
trees, but which one was not recorded. The RTL of erc_cmd and erc_link is
that of this tree. The RTL of erc_cfg and erc_enc differs from this tree's, where erc_cfg has
the ft_en bit of CTRL and VERSION 0x0102 and erc_enc the fine-time option
field, so their figures are those of the older RTL.

The status inputs of erc_guard feed the sample bank behind its clock gate
straight from the ports, and the hold repair of these 940 paths needs more
buffers than the resizer's default allowance of 20 % of the instances.
``syn/pnr_hold.tcl`` raises the allowance, and the unit is laid out at 40 %
utilisation. The run inserted 4,735 hold buffers, nearly a third of its
15,652 cells.

================================  ===================================  ===================================
Item                              erc_cmd                              erc_cfg
================================  ===================================  ===================================
Make target                       ``make pnr PNR_BLOCK=erc_cmd         ``make pnr PNR_BLOCK=erc_cfg
                                  PNR_CORES=3``, PASS                  PNR_CORES=3``, PASS
Clock                             clk_per, 2,500 ps                    clk_per, 2,500 ps
Setup slack, WC and BC            +1,078.1 ps and +1,311.9 ps          +777.4 ps and +1,156.5 ps
Hold slack, BC and WC             +43.7 ps and +32.6 ps                +36.0 ps and +30.1 ps
Parasitics                        extracted, every driver with a       extracted, every driver with a
                                  load annotated                       load annotated
Nets without routing, router      0, 0 after four iterations           0, 0 after eight iterations
violations
Standard cells                    2,506                                6,470
Macros                            none                                 none
Cell area, macros included        370.7 um2                            914.5 um2
Die, utilisation                  28.70 x 28.70 um, 52.6 %             42.71 x 42.71 um, 55.5 %
Power, WC and BC                  0.336 mW and 0.530 mW                0.818 mW and 1.290 mW
Wall time, peak memory            5 min 0 s, 1.83 GB (detailed         25 min 30 s, 4.53 GB (detailed
                                  routing 2 min 20 s)                  routing 20 min 39 s)
================================  ===================================  ===================================

================================  ===================================  ===================================
Item                              erc_guard, N_DC = 8                  erc_link
================================  ===================================  ===================================
Make target                       ``make pnr PNR_BLOCK=erc_guard       ``make pnr PNR_BLOCK=erc_link
                                  PNR_CORES=4``, PASS                  PNR_CORES=3``, PASS
Clock                             clk_per, 2,500 ps                    clk_per, 2,500 ps
Setup slack, WC and BC            +582.5 ps and +1,033.0 ps            +802.6 ps and +1,179.0 ps
Hold slack, BC and WC             +26.7 ps and +53.3 ps                +49.9 ps and +45.4 ps
Parasitics                        extracted, every driver with a       extracted, every driver with a
                                  load annotated                       load annotated
Nets without routing, router      0, 0 after five iterations           0, 0 after seven iterations
violations
Standard cells                    15,652, of which 4,735 hold buffers  12,823
Macros                            none                                 none
Cell area, macros included        2,118.6 um2                          1,796.6 um2
Die, utilisation                  66.04 x 66.04 um, 52.0 %             61.39 x 61.39 um, 51.2 %
Power, WC and BC                  3.000 mW and 4.850 mW                1.760 mW and 2.790 mW
Wall time, peak memory            1 h 12 min 8 s, 5.45 GB (detailed    27 min 43 s, 4.60 GB (detailed
                                  routing 43 min 20 s on four threads  routing 19 min 49 s)
                                  beside gate-level and slice runs)
================================  ===================================  ===================================

erc_enc did not finish. Its detailed routing was killed by the system for
memory at 9.5 GB, after 51 min 46 s, in its fourth iteration, with 2,124
violations left after the third, while other jobs shared the machine. The
figures at global routing are given below
(``make pnr-report PNR_STAGE=5_1_grt``). A second run at 40 % utilisation
and a placement density of 0.50 reached the same stage (setup +19.8 ps and
+270.7 ps, hold +41.0 ps and +76.9 ps, 30,703 cells) and was stopped
halfway through its first routing iteration at 7.3 GB, after 21 minutes. Its setup
margin of about 20 ps at global routing leaves a routed erc_enc open to a
miss.

================================  ===================================
Item                              erc_enc, global routing
================================  ===================================
Make target                       ``make pnr PNR_BLOCK=erc_enc
                                  PNR_CORES=3``, FAIL (memory)
Clock                             clk_per, 2,500 ps
Setup slack, WC and BC            +23.2 ps and +275.0 ps
Hold slack, BC and WC             +46.6 ps and +50.3 ps
Parasitics                        estimated from the global routes
Nets without routing, router      not reached, 2,124 violations after
violations                        the third iteration
Standard cells                    30,341
Macros                            none
Cell area, macros included        3,901.9 um2
Die, utilisation                  90.67 x 90.67 um, 49.7 %
Power, WC and BC                  6.120 mW and 10.000 mW
Wall time, peak memory            1 h 2 min 51 s to the kill, 9.51 GB
                                  (global routing 4 min 11 s)
================================  ===================================

Units of erc_sort
~~~~~~~~~~~~~~~~~

The four units were laid out on the tree before fine time, except the first
run of erc_sort_cal. The RTL of erc_sort_bcid is that of this tree. The
RTL of erc_sort_group, erc_sort_cal and erc_sort_frame differs from this
tree's, where each carries fine time, so their figures are those of the
older RTL. erc_sort_group and erc_sort_bcid passed. The BCID table unit
takes the sorter's BCR lag (LAG = 4), and it is laid out at 35 % utilisation, because at 50 % the core (35.4 um) is lower
than its register file with halo (37.6 um) and macro placement fails.

================================  ===================================  ===================================
Item                              erc_sort_group                       erc_sort_bcid
================================  ===================================  ===================================
Make target                       ``make pnr PNR_BLOCK=erc_sort_group  ``make pnr PNR_BLOCK=erc_sort_bcid
                                  PNR_CORES=3``, PASS                  PNR_CORES=3``, PASS
Clock                             clk_per, 2,500 ps                    clk_per, 2,500 ps
Setup slack, WC and BC            +316.6 ps and +418.0 ps              +518.5 ps and +921.0 ps
Hold slack, BC and WC             +51.5 ps and +33.5 ps                +14.7 ps and +35.8 ps
Parasitics                        extracted, every driver with a       extracted, every driver with a
                                  load annotated                       load annotated
Nets without routing, router      0, 0 after four iterations           0, 0 after four iterations
violations
Standard cells                    4,287                                2,710
Macros                            none                                 1 register file, 128 x 64
Cell area, macros included        592.9 um2                            646.3 um2
Die, utilisation                  35.26 x 35.26 um, 54.2 %             44.63 x 44.63 um, 35.8 %
Power, WC and BC                  0.855 mW and 1.370 mW                2.710 mW and 2.970 mW
Wall time, peak memory            11 min 52 s, 2.42 GB (detailed       7 min 47 s, 2.25 GB (detailed
                                  routing 7 min 8 s)                   routing 4 min 11 s)
================================  ===================================  ===================================

erc_sort_cal and erc_sort_frame miss setup at WC on a combinational path
from an input port to an output port. Such a path has 20 % of the period
(500 ps) between the input and output delays of the SDC. In erc_sort_cal it
runs from the slot bits of ``i_ins_xing`` through the 128-way slot select
into ``o_busy`` (-140.2 ps at synthesis, ideal clock). In erc_sort_frame it
runs into ``o_dropped``, from ``i_bx_count`` at synthesis (-96.4 ps) and
from ``i_grp_xing`` in layout. Inside erc_sort both paths run between flops
in one clk_per period. Neither utilisation nor density changes the logic
depth of such a path, so neither unit was taken through detailed routing.
The fix is in the RTL: a registered ``o_busy`` and ``o_dropped``, or a cut
of erc_sort into units at registered ports.

The first run of erc_sort_cal was made on release 1.0 (27,927 cells there,
28,588 on the tree before fine time), the second on the tree before fine
time at 40 % utilisation and a placement density of 0.50.

================================  ===================================  ===================================
Item                              erc_sort_cal, first run              erc_sort_cal, second run
================================  ===================================  ===================================
Make target                       ``make pnr PNR_BLOCK=erc_sort_cal    ``make pnr PNR_BLOCK=erc_sort_cal
                                  PNR_CORES=3``, FAIL (setup)          PNR_CORES=3 CORE_UTILIZATION=40
                                                                       PLACE_DENSITY=0.50``, FAIL (setup)
Stage of the figures              global routing, parasitics           clock tree, parasitics estimated
                                  estimated from the global routes     from placement
Clock                             clk_per, 2,500 ps                    clk_per, 2,500 ps
Setup slack, WC and BC            -349.3 ps (``o_busy``) and +56.7 ps  -249.7 ps (``o_busy``) and +118.2 ps
Hold slack, BC and WC             +20.7 ps and +65.1 ps                +20.6 ps and +25.3 ps
Nets without routing, router      not reached                          not reached
violations
Standard cells                    28,064                               28,953
Macros                            6 register files, 128 x 64           6 register files, 128 x 64
Cell area, macros included        5,909.4 um2                          6,013.2 um2
Die, utilisation                  109.01 x 109.01 um, 51.7 %           122.51 x 122.51 um, 41.4 %
Power, WC and BC                  20.000 mW and 23.900 mW              20.200 mW and 24.200 mW
Wall time, peak memory            23 min to global routing, 1.10 GB;   20 min to the clock tree, 0.91 GB;
                                  stopped in detailed routing          stopped in global routing
================================  ===================================  ===================================

Both runs of erc_sort_frame were made on the tree before fine time, the
second at 40 % utilisation and a placement density of 0.50.

================================  ===================================  ===================================
Item                              erc_sort_frame, first run            erc_sort_frame, second run
================================  ===================================  ===================================
Make target                       ``make pnr PNR_BLOCK=erc_sort_frame  ``make pnr PNR_BLOCK=erc_sort_frame
                                  PNR_CORES=3``, FAIL (setup)          PNR_CORES=3 CORE_UTILIZATION=40
                                                                       PLACE_DENSITY=0.50``, FAIL (setup)
Stage of the figures              global routing, parasitics           global routing, parasitics
                                  estimated from the global routes     estimated from the global routes
Clock                             clk_per, 2,500 ps                    clk_per, 2,500 ps
Setup slack, WC and BC            -153.7 ps (``o_dropped``) and        -173.1 ps (``o_dropped``) and
                                  +184.2 ps                            +178.8 ps
Hold slack, BC and WC             +50.2 ps and +32.3 ps                +49.6 ps and +35.7 ps
Nets without routing, router      not reached                          not reached
violations
Standard cells                    14,567                               14,669
Macros                            none                                 none
Cell area, macros included        2,069.8 um2                          2,079.1 um2
Die, utilisation                  65.35 x 65.35 um, 51.8 %             72.83 x 72.83 um, 41.5 %
Power, WC and BC                  3.320 mW and 5.450 mW                3.370 mW and 5.520 mW
Wall time, peak memory            10 min to global routing, 0.72 GB;   9 min to global routing, 0.82 GB;
                                  stopped in detailed routing          stopped in detailed routing
================================  ===================================  ===================================

Gate-level runs
---------------

The runs of synthesized netlists and of the flip-flop and clock gate models
are listed below. Every netlist run simulates the flip-flops with
nonblocking models (section 4.3).

======================  ================================================================================================
Make target             Run
======================  ================================================================================================
``make gate-trig``      The erc_trig netlist (45,628 cells at 64 tags) runs under the unit-trig testbench, with the
                        flip-flops simulated by ``dv/gate/cells_dff.v``. All 12 lines of 64 tags and all 7 of 4 tags
                        pass, each with the check count of the RTL run of the same line (26,667 to 138,895 checks,
                        compared by hand outside the target with the RTL run of the same tree), and from X in Icarus
                        every control output is known after reset. The ``+upset`` lines need RTL signal names and are
                        left out. On an earlier tree the platform's flip-flop models passed the same lines, but seeds 61
                        and 62 (``+done_skew``) made fewer checks than the RTL run (section 4.3). 21 min 56 s for the
                        target with its synthesis and builds beside layout and CI runs, 0.85 GB.
``make gate-core``      From X in Icarus every control output of the erc_core netlist (46,335 cells) is known after
                        reset. The double-column test on that netlist, with the flip-flops simulated by
                        ``dv/gate/cells_dff.v``, passes seeds 1 to 5, each with the check count of the RTL run of the
                        same tree (32,032 to 33,475 checks, compared by hand outside the target), in 3.6 to 6.0 min and
                        19 MB a seed with two seeds at once (``GATE_PAR=2``). 40 min 27 s for the target with its
                        synthesis, builds and reset check beside layout runs, 2.42 GB. The release 1.0 netlist with the
                        platform's UDP flip-flops failed every seed at cycle 11 (section 4.3).
``make gate-top``       The netlist of erc_top at the size of the top-level tests (2 x 2 cores, 64 tags, 189,966
                        cells), synthesized with erc_core as a black box and the erc_core netlist in its four places,
                        plays the case nominal with the eight-edge power-up reset of the interface, and the RTL plays
                        the same files. The PASS line (430 events, 7 readbacks) and every
                        event, readback, block and departure crossing are equal. From X in Icarus every control output
                        of the top netlist is known in all 2,000 cycles after reset. 34 min 19 s with synthesis and
                        builds beside layout, slice and CI runs, 5.39 GB, of which the netlist run 229 s.
``make gate-stream``    The netlist of erc_stream_top at the size of the case late64 (2 x 4 cores, 191,807 cells), with
                        the STREAM erc_core netlist (21,745 cells) in its eight places and the seven register files of
                        erc_sort on their model, plays late64 with the eight-edge power-up reset. Its frames, readbacks, results and the lane words of every crossing
                        equal those of the RTL run byte for byte (203 frames, 453 hits, 14 readbacks, no error block).
                        From X in Icarus every control output is known after reset. 27 min 12 s for the target with its
                        synthesis and builds beside CI runs, 5.11 GB, of which the netlist run 42 s.
``make gate-cg``        The clock-gated bank with the ASAP7 ICG cell model matches an enable flop in Icarus (5,978
                        checks) and in Verilator (5,979 checks), for three pairings of clk_per and clk_bx over 2,000
                        cycles (69 s beside other runs, 0.31 GB).
``make gate-dff``       A chain of each flip-flop cell of ``dv/gate/cells_dff.v``, the asynchronous set and reset cell
                        (``DFFASRHQNx1``) among them, releases one stage a clock edge in Verilator, and the platform's
                        models do so in Icarus (19,950 checks each, 130 s beside other runs, 0.32 GB). Verilator on the platform's model of
                        that cell is run and reported without a verdict, because it releases a whole chain on one edge
                        (107 of 19,950 checks failed, section 4.3).
======================  ================================================================================================

Release conditions
==================

A release must pass the CI targets, synthesize and time the full-size
design, pass ``make pnr``, run its synthesized netlist through a top-level
test and from X, and have all its features and no known data corruption or
hang. The state of each condition on this tree is listed below.

======================  =============  =================================================
Condition               State          Reason
======================  =============  =================================================
CI targets pass         held           every target of ``make ci`` passes in
                                       ``bash .ci/run`` on a clean clone (section 2.2)
Coverage goal           held           ``make coverage`` reaches 90 % of the lines and
                                       of the branches of the design and every cover
                                       point bin
Mutant survivors        in part        of the 233 rows of the mutant table, 203 are
                                       killed, 27 proved equivalent and 2 waived,
                                       and M77 is open (section 4.5)
Full-size synthesis     not held       ``make synth-full`` times erc_top in one run at
                                       one column of 48 core rows and at 50 columns of
                                       two rows, with the core as a model, and passes
                                       at both before placement. At 50 x 48 its
                                       synthesis has not run to the end on this
                                       machine
``make pnr`` passes     in part        erc_region, erc_pool, erc_eoc, erc_guard,
                                       erc_cmd, erc_link and erc_sort_bcid pass as the
                                       units of this tree. erc_trig at its reduced
                                       size (commit 542d897, section 4.3), erc_evb,
                                       erc_cfg and erc_sort_group pass on RTL that
                                       differs from it. erc_enc, erc_sort_cal,
                                       erc_sort_frame and the whole erc_core, on such
                                       older RTL, do not pass, so the glue of 2,529
                                       cells of erc_core is routed by no finished run
                                       (sections 2.5 and 2.6)
Netlist top-level test  held           the erc_top netlist plays ``nominal`` and the
                                       erc_stream_top netlist ``late64`` as their RTL
                                       does (``make gate-top``, ``make gate-stream``)
Netlist reset from X    held           erc_trig, erc_core, erc_top and erc_stream_top
                                       leave reset from X with every control output
                                       known
All features            no gap known   every unit of the requirements is in the source
                                       lists, and no known issue is a feature left out
No corruption or hang   no case known  no known fault of the design corrupts data or
                                       hangs. Upsets beyond the protection listed in
                                       section 4.4 give a wrong BCID without a flag
======================  =============  =================================================


Known issues
============

The known issues of this tree are listed below, grouped by kind.

Targets and load
----------------

- The targets are measured as four seeds of 12,500 crossings rather than
  one run of 50,000, and the STREAM slice as four seeds of 5,000 crossings
  a case. ``make slice-short``, ``make targets`` and the STREAM slice
  targets stay outside ``make test``, because each slice build takes about
  30 processor minutes.
- At twice the rated flow the STREAM slice sends fewer hits than at the
  rated flow (3.5 against 7.6 pixel hits per measured crossing in
  ``make stream-slice``, with the late buffer). The link is full, every
  frame after the warm-up is a late frame of about two hits, and a link
  word carries 0.974 hits instead of 2.409.
  Late entries of one crossing that arrive one after another share a late
  frame, which on the 2 x 4 overload case (``make stream-overload``) changed
  2,622 late frames and 1.409 hits per link word into 2,483 and 1.435. Late
  entries of alternating crossings still cost three output items each.
- erc_sort drops a frame that would load 512 or more crossings after its
  crossing and counts its entries in SORT_DROP_AGE. No STREAM top-level case
  reaches that age (the largest load age in ``make stream-overload`` on
  2 x 4 cores is 368 crossings, measured on a copy with a monitor), so the
  drop is tested by ``make unit-sort`` and the sorter proofs only. The
  erc_sort figures of ``make synth-periph`` were taken before the drop,
  which adds a 16-bit age compare to the output buffer load. Those of
  ``make synth-sort`` include it.

Synthesis and timing
--------------------

- The TRIG region is 2,333 cells alone on ASAP7 with the entry banks
  behind ICG cells and fine time (``make synth-region``, 2,623 without fine
  time before the reductions in :doc:`region`), about 2.6 times the
  specification's budget of about 900 cells and 330 flops per region (it
  has 455 flops). The entries alone hold 328 flops, 48 ICG cells and two
  9-bit comparators each. Going
  further would change what a region holds, by keeping ToT outside the
  entries, by fewer entries with a larger shared pool, or by moving the
  alias check out of the entries.
- Inside a unit the leaf reset flop still drives every reset gate of that
  unit. The largest such loads are erc_guard and the merge tree of erc_evb,
  which meet timing in the TRIG periphery as they are. A third row inside a
  unit has not been built.
- The decision history macro's write enable (TRIG) and the BCID table
  macro's write enable of erc_sort (STREAM) fail hold by 2.3 ps at the fast
  corner before placement, each driven straight from a flop, and are left to
  hold repair in layout. The TRIG figure was measured with the reset tree.
  No RTL change was made for it, because only a delay cell, which the flow's
  hold repair places, adds the missing 2.3 ps. The routed erc_trig meets
  hold at the fast corner after that repair (section 2.5).
- The DC bus chain meets the 25 ns crossing only with the wiring the column
  requires of the chip integration, its nets on M7 with a
  BUFx12f_ASAP7_75t_R repeater every 200 um (``make synth-dcbus``,
  :doc:`readout`, section 2.5). The layout of erc_core does not route these
  nets across the core and no constraint of the block flow places them, so
  the requirement must be carried into the floorplan and routing of the
  chip. The margin is thin, +1,553 ps in TRIG and +1,292 ps in STREAM at
  WC, and rests on Elmore pi segments, the timing model of erc_core, ideal
  clocks and pins at the middle of each core row. None of these has been
  compared with a routed column. On M5 the TRIG chain takes 30.7 ns with
  BUFx12f repeaters and 41.4 ns with BUFx4. The RTL has not been changed.
  If the wiring cannot be met, a register stage every 16 core rows in the
  request line and the bus word, with the broadcast delayed to match,
  would cut the path to a third of the column, and needs a new grant
  bound, credit for the words held in the stages, and new runs of
  ``formal-dcol_bus``, ``unit-dcol`` and the reference model.
- The full matrix is not synthesized in one run. ``make synth-full`` times
  erc_top with the core as a Liberty model in one run at one column of 48
  core rows and at 50 columns of two rows, but at 50 x 48 it has not run to
  the end (section 2.4). Its timing would need about 10 GB.
  ``make synth-chip`` counts the full chip as 50 times the one-column matrix
  plus the TRIG periphery. The STREAM matrix is synthesized only as the
  one-column matrix of ``make synth-dcbus DCBUS_BUILD=stream``, with the
  core and the slice as black boxes, and is not counted.
- ``make synth-full`` passes at both sizes it runs only before placement,
  with pin loads and no wires. Every core column has its own broadcast,
  configuration and timestamp registers and its own leaf of the clk_bx
  reset tree, so no clk_bx net spans the matrix, but each still runs up
  the whole column of 48 core rows, whose wires are not in the figures. The
  column nets are timed with wires only by ``make synth-dcbus`` for the
  broadcast, with the wiring the chip integration must provide. The pass
  rests on the buffers on the core's ports: without them the same netlists
  fail on 20 model pins, up to 8.6 ns on i_ts. The repeater root drives the
  25 group registers along the 20 mm foot within one clk_per cycle, which
  is also timed without wires. Its rows settle by the fifth clk_per edge of
  a crossing, so a third row would fit if a layout needs it.
  ``write_timing_model`` leaves the clock-to-output arc of o_bus[0] out of
  the erc_core_bus model, so the slice is linked as its netlist.
- ``make synth-periph`` leaves the matrix a black box, so the crossings
  between the DC feet and the periphery are timed only at one core column
  by ``make synth``. It runs at N_CROW=2, because the core rows only widen
  the pixel ports of the black box, and at 48 rows the front end passed
  13 GB. Yosys takes the round-robin pointer of erc_sort for a state
  machine, and its extraction takes most of the STREAM periphery
  synthesis.
- Synthesis merged the three copies of every global register of erc_cfg into
  one until they were held in ``erc_tmr_reg``, whose copies carry keep
  attributes, so the netlists of earlier trees had no upset protection of
  the configuration. The figures of ``make synth``, ``make synth-periph``
  and ``make synth-chip`` were taken with the kept copies, except the rows
  that section 2.3 names, and ``make synth-sort`` holds the line code of the
  STREAM BCID table. The flow's synthesis of the reduced erc_trig grew from
  25,622 to 26,821 cells with the walk copies (``make pnr-synth``).
- The SDC of the layout runs covers erc_trig and erc_core, which do not
  hold the periphery reset stretch. Its hold flop in clk_bx drives the
  asynchronous clears of the reset tree, a path that no SDC names. The
  synthesis runs time it as a clock crossing with recovery and removal
  checks, and it passes (+1,157.6 ps and +399.5 ps at the full-width
  periphery). The summary lines of ``syn/report.tcl`` that give the worst
  path "from all" and the clk_bx hold print the first path group, which is
  this asynchronous group, and not the worst path. The figures of this
  document were read from the per-group reports of the timing files.
- The guard samples about 62 bits of status per DC into flops, about
  12,400 flops at full size.
- With fine time the encoder loses about 71 ps of its setup margin before
  placement (``make synth`` on the fine-time tree), and its layout has not
  been run to the end.
- The TRIG slice with fine time at 1.15 times the hit rate
  (``make targets FT_EN=1 SLICE_RATE=1.15``) gave 15.15 bits per pixel hit
  and 83.4 % full-chip link load on one seed, measured on the fine-time
  tree. The other seed stopped in the model, because a region could reach
  RATE_THR.

Layout and netlists
-------------------

- erc_core is laid out unit by unit, and its glue of 2,529 cells (address
  decode, the count sums of each DC slice and the pixel configuration
  readback) is not laid out to the end by any run. Flat at 59 % utilisation
  the router left 19,101 violations after its first iteration, at 47.5 %
  it was killed by the system at 14.5 GB and 80 % of the first iteration
  with 11,417 violations, and from the unit abstracts it grew past 9 GB
  within 10 to 20 % of its first iteration. The best figures are those of
  global routing in section 2.5. The hierarchical core's power grid has M6
  and M7 wires of the units partly covering their M5 power pins (1.8 % of
  each region's, about 12 % of the pool's), which the report does not check,
  and no DRC of its merged layout was run.
- The erc_trig layout was made on commit 542d897, whose erc_trig RTL
  differs from this tree's. The BCID table of this tree flags double
  errors, which adds bcid_err to ``o_evq`` and bcid_derr to ``o_stat``, and
  ``i_cfg`` is one bit wider for ft_en, which erc_trig does not use. erc_trig
  at full size was laid out only on an earlier tree and stopped in global
  routing, and its tag select paths are one mux level longer than at the
  reduced size.
- The layout report checks that every driver with a load has extracted
  parasitics, and it counts a net as unrouted only if it has no wire at
  all. An earlier version of the report read the extracted parasitics under
  a name of their own, which the timing did not use, so the slack it gave
  for a routed layout was that of unannotated wires. No figure of that
  version was published.
- ``make gate-core`` simulates the core netlist's flip-flops with the
  nonblocking models of ``dv/gate/cells_dff.v`` instead of the platform's
  UDP models. With the UDP models every seed failed in Verilator at cycle
  11, with fewer accepted hits in the first status after reset than the RTL
  run. Replayed in Icarus from the core ports of the RTL runs, the netlist
  gave the RTL's outputs on every crossing, and each failure was what a
  netlist that takes the testbench's inputs one clk_bx edge early would
  give. Verilator runs each UDP flip-flop as a process that writes its
  output at once, and leaves its order against the testbench's writes of
  the same edge to its scheduling. The early take was inferred from the
  replay and the counts and was not watched inside the Verilator build. No
  RTL was changed. The trigger table build uses the same models. With the
  platform's flip-flops its runs passed too, but seeds 61 and 62 made fewer
  checks than the RTL run (133,293 against 138,083 and 97,007 against
  107,787), because one sweep ended a cycle early, which fits the same
  scheduling fault. The gate-level targets require a PASS line, and the
  counts of checks were compared with the RTL runs by a script outside the
  targets. In a small
  Verilator test the cell models changed the values that ``$urandom`` gave
  the testbench, so a netlist run need not see the stimulus of the RTL run
  of the same seed. The double-column runs print the RTL runs' counts of
  checks, words, markers and sweeps, but their stimulus was not compared.

Data outcomes
-------------

- The dropped-hit count of the end-of-column marker is 14 bits wide and
  wraps, so a sweep that dropped exactly 16,384 hits of one tag would
  report none. A double column holds at most 192 x 8 region entries of 4
  hits and its pools' share, 6,144 and a few more, so no sweep reaches it.
- A misaligned window that decodes as a command between a nibble slip and
  the move of the lock is reported by a CMD_SLIP error block, but only
  events that have not left by the move carry the cmd_slip flag. An event
  leaves within a few tens of crossings of its trigger, and the move comes
  129 to 257 crossings after the last good sync, so most events of the
  interval, the empty events of rejected triggers and every STREAM frame
  rely on the error block alone. A slip and a slip back within one sync
  interval leave the lock in place. Such an interval is reported by a
  held-lock CMD_SLIP block, and its waiting events flagged, when one of its
  windows was not a codeword and a command acted in it
  (``top-cmd_slip_back``, ``make unit-cmd``). If every misaligned window
  happens to be a codeword, which the code cannot tell from an error of
  four or more bits, the slip is not reported. At a bit-error rate of 1e-4
  about 5 % of sync intervals hold an invalid symbol, so those with a
  command are reported and their waiting events flagged. That share is
  estimated from the error rate and was not measured.
- When the error queue is full, an EVQ_OVF block is dropped with its count,
  as :doc:`guard` allows, and only an ERRQ_OVF block reports the loss. In
  ``top-evq_overflow`` the EVQ_OVF blocks carried 22 of the 90 lost
  triggers. TRIG_EVQ_OVF and the evq_lost fields of the events hold the
  full count. That case cannot predict which triggers find the event queue
  full, so those triggers are optional events, checked by the evq_lost
  accounting and the counters.
- A periphery reset sampled low at fewer than eight edges is held inside to
  the seventh edge after its first low edge (erc_rst_stretch), because the
  counts of its first flush would otherwise reach the counters after they
  restart, and DROP_FLUSH would count hits from long before the reset. Such
  a reset frees the hits of up to seven more crossings than its pin shows.
  ``top-reset_per_short``, ``stream-reset_per_short`` and their three-group
  copies run resets of 1 to 7 edges against the model. A second reset that
  starts while the first is held is specified but refused by the model, so
  no case makes one. In no run did a crossing from before a short reset
  reach a frame, which the interface document had allowed.
- The reset stretch takes the pin through a two-flop synchronizer, and the
  interface asks for two high samples between periphery resets, because its
  gap flops take a fall only once the synchronized pin is high. A reset that
  follows a single high sample, is low at one edge only and rises within a
  clock-to-output delay of that edge would release the output from its rise
  until the hold flop is set two edges later. ``formal-rst_stretch`` assumes
  the rule and fails without it, the model refuses a case that breaks it,
  and the unit test keeps it when the pin changes just after the edges. A
  pulse that is low at no edge is held to the third edge after it rises.
- After a periphery reset TRIG records pixel hits from the fifth edge after
  the last low edge and STREAM from the third, so a TRIG event loses two
  crossings more. :doc:`interface` states both, TRIG from the flush rule of
  :doc:`trigger`, and ``top-reset_per`` and ``stream-reset_per`` check
  them. The TRIG edge was written into the interface document after a probe
  run of the RTL had shown it. The interface document gives DROP_FLUSH
  around a periphery reset for both builds, in TRIG the hits sampled from
  e - 4 to e + 4, and after a low pulse sampled at no edge also the earlier
  hits that the reset frees. ``top-reset_per_windows``, ``top-reset_per_flush`` and
  ``top-reset_per_counts`` read it after each reset.
- The BCID table walk is held in three copies with a majority vote
  (``erc_tmr_reg``), so an upset of one copy is corrected in the next cycle
  and counted in SEU_CORR. The ``+upset`` seeds of ``make unit-trig`` flip
  one copy of random walk fields 40 times a run and check every event and
  every correction. An upset of the same bit in two copies in one cycle is
  recovered only when it puts the walk ahead of its target, after which
  triggers of up to 503 earlier crossings carry x mod 4096 as their BCID,
  and one that moves the walk back is not recovered. Each line of the table
  RAM holds an extended Hamming code over its four BCIDs, and each BCID of
  the line buffer its own check bits, so one flipped bit of a line is
  corrected on read and counted in SEU_CORR (``+upset_ram`` and
  ``+upset_buf`` seeds of ``make unit-trig``), and two are detected, set
  bcid_err on the event and are counted in BCID_DERR (seeds 56 and 57).
  Three or more flipped bits of one line can give a wrong BCID with no
  flag. The RAM is not written back, so a flipped line is corrected or
  flagged and counted at every read until it is written again. No
  top-level case flips a table bit, so the bcid_err flag is set only in the
  unit tests and in the decoder vectors of ``tb-lanes`` and
  ``stream-lanes``. The STREAM BCID table of erc_sort_bcid has the same
  line code (``+seed=21`` to ``25`` of ``make unit-sort``), with its BCR
  queue, count and base in three copies. A STREAM frame takes its BCID and
  bcid_err from one read, that of the first entry of its slot or of the
  last entry of a late frame, so a double error that another entry of the
  crossing reads is counted but does not flag the frame.
  Its write pipeline and registered read slot are single flops, so an upset
  there in the wrong cycle gives a frame a wrong BCID with no report, and
  after the table the BCID travels unprotected through the sorter. The
  correction lengthens the STREAM table read by 441 ps (erc_sort_bcid
  alone, WC, before placement). Nothing places the three copies of a
  register apart in a layout, so one particle that upsets neighbouring
  flops of two copies is not corrected.

- A pixel configuration request that arrives while the matrix is in reset
  waits until the matrix leaves it, and a later request replaces a waiting
  one, so only the last request written during a matrix reset is sent. A
  request sent in the crossing in which a matrix reset starts is lost. The
  model refuses stimulus that would show either rule, so no case tests
  them.

Verification
------------

- The TRIG matrix reset cases other than ``reset_bx_leaf`` keep quiet
  margins around the reset that would hide a move of its release by two
  edges. ``top-reset_bx_leaf`` and the STREAM ``reset_bx`` cases catch
  such a move, and did on the RTL before the clk_bx reset tree.
- The layout runs give the flow's synthesis no clock target, because the
  flow cannot read the period from ``syn/pnr.sdc``, which gives it as a
  variable, so its ``clock_period.txt`` is empty. This holds for every
  layout block. The erc_guard layout raises the hold repair allowance
  through ``syn/pnr_hold.tcl``, which wraps a procedure of the flow, and a
  newer flow could break it. Its hold buffers come from the unit laid out
  alone, with its status inputs straight from the ports. The glue of
  erc_periph (reset synchronizers, reset stretch, time base and the clk_bx
  port registers) has no layout, so its two-clock SDC was checked only on
  the synthesized netlist.
- In STREAM the end-of-column groups carry only the reset, and every root
  flop of the reset tree holds the same value, so no test at the ports sees
  which group a FIFO belongs to. ``make stream-reset_per_groups`` runs
  erc_stream_top with three groups against the model, and a copy of
  erc_rst_tree with the group count rounded down passed it. ``make lint``
  catches that copy, because it also reads both tops with slang at groups
  of 3, where the copy indexes past its root flops. In TRIG,
  ``make top-reset_per_groups`` and ``make top-lanes_bx_groups`` run the
  reset tree and the sweep copies with three groups.
- A trigger testbench run much shorter than the default 12,000 crossings
  can fail its own coverage checks, because it may see no command slip
  while a symbol is taken (seed 2 at ``+crossings=600`` sees none). Such a
  run is no test of erc_trig and none is in the seeds file. The
  1,000-crossing run of seed 2 passes.
- The erc_sort proofs run at a small sorter (four slots and entries) and
  hold the crossing count while a crossing on the ordered path is 32,767
  crossings old. ``a_frame_order`` in erc_sort would fire on frames held
  back 65,536 crossings or more, which still leave in release order. The
  hit and word counts of the end-of-column marker are bounded at depth 28,
  far below the completeness threshold of their harness (:doc:`test_plan`),
  because the induction step with the count invariants did not finish.
  Marker order and the overflow check are proved unbounded. The
  decision-count proof runs at four tags, and the eight-tag list at 64 tags
  is shown only in simulation.
- The hit property at one core and four tags is proved by parts
  (``make formal-region_contract`` and ``make formal-core_split``), with
  the regions cut at their core ports. The whole-core task
  (``make formal-core_hits``, with 16 regions, the pool and the bus slices
  of four DCs) is still undecided by every engine tried, so it runs outside
  ``make formal``. The tally check, which shows that every count field adds
  each entry flag exactly once, and the region port rules run only in the
  split proofs, because the cut of the regions exists only in the Yosys
  script. The whole-core simulation (``make unit-core_hits``) runs the
  other checks. The proof assumes that erc_trig decides every crossing at
  the latency in force or flushes it, which no proof covers.
- The region proofs take a broadcast that decides every crossing that
  carries no flush (``dv/formal/bcast_rules.sv``), while erc_trig decides
  no crossing before the history-lost point for a latency after each
  flush. The entries of the crossing allocated where the first
  ``flush_wait`` acts, which erc_trig left neither decided nor freed until
  it sent ``flush_wait`` in a second crossing, therefore lay outside every
  proof. Only the unit test of erc_trig and ``top-reset_per_flush``,
  ``top-reset_per_counts``, ``top-flush_wrap`` and ``top-reset_bx_wrap``
  check that second crossing, and no proof covers erc_trig and the regions
  together.
- Of the tags in flight at a periphery reset, only those whose last window
  crossing is decided after the reset starts are checked, and their events
  must not appear. A tag that is being swept, or whose event is being built
  or sent, when the reset starts is refused by the model, so no case checks
  that such an event is lost whole rather than sent in part.
- erc_pkg is the one file below 90 % of lines in ``make coverage`` (20 of
  30). The function that gives the code position of each bit of the BCID
  line code is called only for a localparam, so it runs at elaboration and
  never in simulation. The check reports the file and does not fail on it,
  because the goal binds the lines and branches of the design as a whole.
- The mutant table has changed since its draws. Eight replacement rows (M44
  to M51) were drawn when eight rows first left it, and five of those came
  back on their moved lines. Eleven rows are rewritten on the text of a line
  that moved (``dv/mutants/moved.tsv``). M174 and M175 bring back the faults
  of M109 and M34. M22 and M25 stay out, because the pending BCR queue
  replaced the logic they mutated and no result of theirs was recorded, and
  M27 does not build. ``make mutants`` makes CI about 45 minutes longer on
  a loaded machine.
- M104 is killed only by the ``unit-trig`` seeds 61 and 62, whose column
  reports are delayed by 0 to 9 cycles. With reports at the crossing
  strobe, as in every other seed, the first sweep after an aborted tag
  should start at one fixed phase of the crossing, which is not the strobe
  (read from the RTL and the testbench, not traced). The real end-of-column
  block reports at any clk_per cycle, but no top-level case was checked for
  the phases it reaches.
- ``make mutant-equiv`` runs within ``make mutants`` and so within
  ``make ci``. The netlist equivalence check of
  ``scripts/mutants_netlist.sh`` printed ``FAIL M02`` for both builds on
  M02, a killed row in the same file as M81 and M95, at the first point
  tried after ``opt_merge`` (760 s, 2.5 GB), so the check can fail.
- The M84 proof runs two copies of the configuration register written as
  erc_matrix writes pcfg_r, not erc_matrix itself, and its script only
  checks that the mutant line holds the same reset value. Its harness was
  seen to fail only in a bounded run of a copy whose mutant register resets
  to a write to every region, on TRIG cores.
- M169 is proved equal to the design from the cycle after the first
  periphery reset ends. In that cycle the mutant count still holds its
  power-up value. A status read should not reach it, because the command
  decoder leaves the same periphery reset within a few cycles and must lock
  on sync symbols before it decodes a read, but this was only reasoned from
  the RTL, not simulated or proved. The proof runs a copy of the foot
  credit registers of erc_matrix, not the matrix itself.
- M55 and M133 are waived. Each lets a loop read one bit past the end of a
  vector, which is X in the language, and no proof can call the mutant
  equivalent.
- M77 is open. It lets the output loop of erc_pool read one entry past the
  4 pool entries, which is X in the language as in M55 and M133. It was
  killed before the fine-time fields were added. Since then Verilator's
  two-state model adds nothing from that entry, in the 30 runs of
  ``unit-region`` and in runs full and basic from start seeds 1 to 8, so
  no run kills it. No proof can call it equivalent, and the waiver list is
  full.
- M230 and M231, drawn over the done rule of the DC foot in matrix reset,
  are killed by ``top-reset_both`` in ``make mutants`` only through the
  design assertion a_word_in_sweep of erc_eoc_trig. With assertions off
  the event compare of the case fails as well.
- The guard_off cases check that the rate window starts at the write of
  GUARD_WINDOW from 0 only within the margins of the reference model, so a
  first window strobe up to about 8 to 16 crossings late would pass. The
  window-off rules of erc_guard are checked in ``make unit-guard`` and
  proved in ``make formal-guard_window``.
- The rule that a restart strobe sets no stuck flag and re-arms the check
  is checked in erc_region by ``make unit-region``, ``make unit-dcol`` and
  the guard_restart cases of both builds, and is not proved. The proof
  ``formal-guard_window`` reads the window count and on flag of erc_guard
  by their internal names.
- The STREAM cases guard_restart_reset and guard_restart_reset_ft0 compare
  the frames as a set of hits, each sent once, and not line by line,
  because the reset loses the hit of the long pulse. The error blocks and
  readbacks are compared in full.
- The stuck rule of the reference model refuses stimulus with a pixel high
  for a window of the shortest GUARD_WINDOW written in the case, masked
  pixels included, and the STREAM generator does not end a level at a
  periphery reset, so both refuse more stimulus than the design flags.
- The cover bin guard_restart_high counts a pixel high at every edge of a
  span of 12 crossings after the end of a periphery reset or the write of
  GUARD_WINDOW from 0, in which the testbench takes the restart strobe to
  fall. No document gives that span.
- The STREAM model bounds the auto-mask count while the guard is off with
  DECISION_LAG, 32 crossings from a hit to the decision that adds it to the
  rate count of its region (:doc:`reference_model`). The figure is an
  assumption of the model and was not measured on the RTL.
- No test checks the readout rate that :doc:`interface` states, 3 + N
  crossings a frame, so one trigger every 3W + 1 crossings for a window of
  W frames without hits. The TRIG model estimates a sweep at max(1, N)
  crossings a frame, below the 3 + N of the RTL, and takes the end of each
  sweep, from which it predicts the hist_lost flag, from that estimate.
- M154 is proved equal to the design only on the BCIDs that the
  specification defines. It changes the BCID of the crossing written last
  before a periphery reset, which a frame leaving after the reset can
  carry.
- Unit-test models of the command decoder, configuration, region,
  end-of-column buffer, sorter and the STREAM encoder decoder were written
  with their RTL, so they are not independent. The top-level models and
  testbenches are.
- The Yosys check of ``make elab`` does not find an undriven top-level
  output. The Verilator lint of ``make lint`` does.

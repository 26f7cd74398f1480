=================================
Electrum-ROC Release 1.0
=================================

.. sectnum::

Release 1.0 is the design whose VERSION register reads 0x0100. It holds the
two builds of Electrum-ROC, TRIG (top ``erc_top``, source list
``rtl/erc_trig.f``) and STREAM (top ``erc_stream_top``, source list
``rtl/erc_stream.f``), which share the matrix, command, configuration,
guard, encoder and link units. This tree does not yet meet the release
conditions of section 3, so release 1.0 has not been made, and the number
names the design that the release will hold.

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

===========  ===  ===================  =====================================
Port         Dir  Width                Description
===========  ===  ===================  =====================================
i_clk_per    in   1                    periphery clock, 400 MHz
i_clk_bx     in   1                    crossing clock, 40 MHz, edges aligned
i_rst_per_n  in   1                    periphery reset, active low
i_rst_bx_n   in   1                    matrix reset, active low
i_disc       in   8*N_CROW x 8*N_CCOL  discriminator of each pixel
o_inj        out  8*N_CROW x 8*N_CCOL  injection enable of each pixel
o_cal        out  1                    calibration strobe
i_cmd        in   4                    command nibble, one per crossing
o_lane       out  4 x 32               lane words, one per crossing per lane
===========  ===  ===================  =====================================

The product sizes of the two builds are listed below.

=========  ====  ======
Parameter  TRIG  STREAM
=========  ====  ======
N_CCOL     50    50
N_CROW     48    48
TAG_BITS   6     none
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

=====  ====  ===========
Field  Bits  Release 1.0
=====  ====  ===========
major  15:8  0x01
minor  7:0   0x00
=====  ====  ===========

Measured results
================

The targets of the requirements were measured on the RTL of this tree and
are listed below with the make target that measured each. The TRIG targets are taken
on a slice of 48 x 384 pixels (N_CCOL = 6, N_CROW = 48) at 3 GHz/cm2, mean
cluster size 4, 1 MHz Poisson triggers and latency 500, over 50,000
measured crossings run as four seeds of 12,500 (section 4.1). The STREAM
flow is taken on the same slice size over four seeds of 5,000 measured
crossings, and the link load of the full chip on the reference model.

====================  ===========================  ====================================  =====================
Target                Required                     Measured                              Make target
====================  ===========================  ====================================  =====================
Digital inefficiency  below 0.1 % of pixel hits    0 of 38,865 hits in measured windows  ``make targets``
                                                   lost, and 9 of 1,909,425 pixel hits
                                                   (0.0005 %, DROP_FULL) on the matrix
                                                   counters of the whole runs
Encoded bits          at most 14 per pixel hit     12.19 (12.16 on the reference model)  ``make targets``
Latency               under 25 us at the 99.9th    0.950 us over 1,146 events            ``make targets``
                      percentile
Command relock        within two sync intervals    worst 132 crossings over three runs   ``make unit-cmd``
                      (256 crossings) at BER 1e-4  of 100,000 symbols
STREAM rated flow     80 MHz/cm2, every hit in     every one of 198,072 hits of the      ``make stream-slice``
                      time order                   slice sent in its own crossing's
                                                   frame, in order, 80.10 % of the link
STREAM link load      full chip at 80 MHz/cm2      82.5 % of the link on the reference   ``make stream-load``
                                                   model
====================  ===========================  ====================================  =====================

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

The results of the CI targets are listed below. They were taken by
``bash .ci/run`` on a clean clone of this tree before its last changes,
which touch the documents, the result column of the mutant table, the
recipe of ``make gate-top`` and a model option that only that recipe uses.
``make lint``, the model unit tests and ``make test`` passed after them.
It passed every target in 62.7 minutes on a machine shared with a layout, a
gate-level build and a synthesis.

=================  ===============================================================
Make target        Result
=================  ===============================================================
``make lint``      Verilator -Wall and slang clean on both builds
``make test``      15 unit testbenches (126 seeded runs), 39 TRIG and 25 STREAM
                   top-level cases, the lane and frame decoder self-tests and the
                   reference-model unit tests pass
``make elab``      no latch, loop, undriven or multiply driven net in either build
``make formal``    29 tasks, none failed, 27 proved and 2 bounded at depth 28.
                   The whole-core task ``formal-core_hits`` is undecided and runs
                   outside ``make formal``
``make coverage``  99.0 % of lines and 98.1 % of branches, 37 of 37 cover point
                   bins, every file but erc_pkg at or above the goal of 90 %
``make mutants``   all 170 rows, 147 killed, 21 proved equivalent, 2 waived,
                   none open, and every proof of ``make mutant-equiv``
=================  ===============================================================

Synthesis
---------

The synthesis figures are listed below. All are before placement, with
ideal clocks, setup at the slow corner (WC) and hold at the fast corner
(BC), at clk_per 2.5 ns and clk_bx 25 ns. They were taken on this tree,
except the STREAM periphery row, which comes from the tree just before the
line code of the STREAM BCID table, and the DC bus chain row, which was not
taken again.

==================  =====================================  =======================================
Item                Figure                                 Make target
==================  =====================================  =======================================
Core column, setup  +1,294.6 ps within clk_per             ``make synth``
Core column, hold   -2.3 ps (clk_per, decision history     ``make synth``
                    write enable), +30.8 ps (clk_bx)
Core alone          setup +23,146 ps and hold +48.9 ps     ``make synth``
                    in clk_bx
Core                42,621 cells                           ``make synth``
Core column         2,268,396 cells and 324,665 um2,       ``make synth``
                    erc_top at one column of 48 cores
DC bus chain        +1,553 ps (TRIG) and +1,292 ps         ``make synth-dcbus``
                    (STREAM) at WC over 48 core rows,
                    on M7 with BUFx12f every 200 um
TRIG periphery      1,686,384 cells at N_DC = 200, setup   ``make synth-periph BUILD_KIND=trig``
                    +347.6 ps, hold -2.3 ps
STREAM periphery    1,196,200 cells at N_DC = 200, setup   ``make synth-periph BUILD_KIND=stream``
                    +738.1 ps, hold -2.3 ps
Full TRIG chip      108,048,684 cells and 15,507,554 um2,  ``make synth-chip``
                    counted from the core column and the
                    periphery
erc_sort alone      61,239 cells at N_DC = 200, setup      ``make synth-sort``
                    +606.2 ps at o_ready, hold -1.7 ps
==================  =====================================  =======================================

Each negative hold slack is a register-file write enable or read address
driven straight from a flop, which is left to the hold repair of the layout
flow.

Layout
------

The layout runs of this tree's RTL are listed below. erc_trig was laid out
at its reduced size of 32 tags on 40 DCs and passed ``make pnr``, on the
tree one merge before this one, whose synthesized erc_trig netlist is the
same but for source-line attributes. The
detailed routing of erc_core was killed for memory in its first iteration,
so its figures are those of global routing, with estimated parasitics.

=====================  ===============================  ===============================
Item                   erc_trig                         erc_core
=====================  ===============================  ===============================
Make target            ``make pnr PNR_BLOCK=erc_trig``  ``make pnr PNR_BLOCK=erc_core``
Last stage finished    final, extracted parasitics      global routing
Setup slack, WC        +738.7 ps                        +3,780.4 ps
Hold slack, BC         +2.7 ps                          +44.0 ps
Router DRC violations  0                                11,417 at 80 % of the first
                                                        iteration, not finished
Standard cells         28,367 and 3 register files      42,566
Die                    95.36 x 95.36 um                 124.73 x 124.73 um
=====================  ===============================  ===============================

Gate-level runs
---------------

The runs of synthesized netlists are listed below.

======================  ===============================================  ==================
Run                     Result                                           Make target
======================  ===============================================  ==================
erc_trig, unit-trig     every line of the seeds file but the upset runs  ``make gate-trig``
                        passes, with the RTL runs' counts of checks, on
                        the netlists of the tree one merge before this
                        one
erc_trig, reset from X  every control output known after reset           ``make gate-trig``
erc_core, unit-dcol     seeds 1 to 5 pass with the RTL runs' counts      ``make gate-core``
erc_core, reset from X  every control output known after reset           ``make gate-core``
erc_top, top-level      passes with the eight-edge power-up reset, and   ``make gate-top``
case nominal            every event, readback, block, departure
                        crossing and lane word equals the RTL run's, on
                        the netlists of the tree one merge before this
                        one
erc_top, reset from X   fails, o_cal and o_lane stay unknown, because    ``make gate-top``
                        the reset stretch flops have no reset
======================  ===============================================  ==================

Every netlist run simulates the flip-flops with nonblocking models.

Release conditions
==================

A release must pass the CI targets, synthesize and time the full-size
design, pass ``make pnr``, run its synthesized netlist through a top-level
test and from X, and have all its features and no known data corruption or
hang. The state of each condition on this tree is listed below.

======================  =============  =================================================
Condition               State          Reason
======================  =============  =================================================
CI targets pass         held           lint, test, elab, formal, coverage and the whole
                                       mutant table, as measured in section 2
Coverage goal           held           99.0 % of lines and 98.1 % of branches, and
                                       every bin, with erc_pkg the one file below 90 %
Mutant survivors        held           of the 170 rows, all run in CI, 147 are
                                       killed, 21 proved equivalent and 2 waived,
                                       none open
Full-size synthesis     in parts       ``make synth-periph`` runs the periphery at full
                                       width with the matrix a black box, ``make synth``
                                       one core column with the core timed apart, and
                                       ``make synth-chip`` counts the full chip from
                                       them
``make pnr`` passes     in part        erc_trig passes at its reduced size, and erc_core
                                       has not been routed to the end in four starts
Netlist top-level test  held           the erc_top netlist plays ``nominal`` as the RTL
                                       does, on the netlists of the tree one merge
                                       before this one
Netlist reset from X    not held       erc_trig and erc_core pass, but erc_top leaves
                                       o_cal and o_lane unknown, because the flops of
                                       the periphery reset stretch have no reset
All features            no gap known   every unit of the requirements is in the source
                                       lists, and no known issue is a feature left out
No corruption or hang   no case known  no known fault of the design corrupts data or
                                       hangs. Upsets beyond the protection listed in
                                       section 4.4 give a wrong BCID without a flag
======================  =============  =================================================

Known issues
============

Every known issue of the README is listed below in short, grouped by kind.
The README gives each in full.

Targets and load
----------------

- The TRIG targets are measured as four seeds of 12,500 crossings, not one
  run of 50,000, and ``make targets`` and ``make slice-short`` stay outside
  ``make test`` because the slice build is long.
- At twice the rated flow the STREAM slice sends fewer hits than at the
  rated flow, with every frame late after the warm-up. A frame that would
  load 512 or more crossings after its crossing is dropped and counted in
  SORT_DROP_AGE, and no top-level case reaches that drop.

Synthesis and timing
--------------------

- The TRIG region is 2,091 cells, about 2.3 times the budget of about 900
  cells in the specification.
- Inside a unit one leaf reset flop drives every reset gate of the unit.
- Two macro write enables fail hold by 2.3 ps before placement and are left
  to hold repair, which met hold in the routed erc_trig.
- The STREAM periphery figures come from the tree just before the line
  code of the STREAM BCID table, and the DC bus chain figures were not taken
  again on this tree.
- The hold flop of the periphery reset stretch drives the asynchronous
  clears of the reset tree, a path that no SDC names. Synthesis times it as
  a clock crossing, and it passes.
- The summary lines of ``syn/report.tcl`` for the worst path from all
  inputs and for clk_bx hold print the first path group, not the worst.
- The DC bus chain meets the crossing only with the wiring it requires of
  the chip integration (M7, BUFx12f every 200 um), which no routed column
  has confirmed, and misses it on M5.
- The full matrix is not synthesized in one run, and the port paths of the
  core outside the DC bus chain and the broadcast are timed by no run.
- ``make synth-periph`` leaves the matrix a black box and runs at two core
  rows.
- The guard samples about 12,400 status flops at full size.

Layout and netlists
-------------------

- ``make pnr`` passes for erc_trig at its reduced size of 32 tags on 40 DCs
  only. The detailed routing of erc_core did not finish in four starts, the
  last killed for memory in its first iteration with 11,417 violations at
  80 %.
- ``make gate-top`` holds the power-up reset for eight edges. With the four
  edges of the other testbenches, the crossing at which each event leaves
  depends on the start state of the reset stretch, in the RTL as well.
- The gate-top netlists and the erc_trig layout come from the tree one
  merge before this one.
- From X in Icarus the erc_top netlist keeps o_cal and o_lane unknown after
  reset, because the flops of the periphery reset stretch have no reset and
  never leave X while the pin is low from power-up.
- The netlists pass their tests only with nonblocking models of the
  flip-flops in Verilator.
- Every testbench holds the power-up periphery reset for four edges, shorter
  than the eight the interface requires.

Data outcomes
-------------

- The 14-bit dropped-hit count of the end-of-column marker wraps at 16,384,
  which no sweep can reach.
- After a nibble slip, events that leave before the lock moves carry no
  cmd_slip flag and rely on the CMD_SLIP error block. A slip and a slip back
  within one sync interval are reported only when a misaligned window was an
  invalid symbol and a command acted in the interval.
- With the error queue full, an EVQ_OVF block is dropped and only an
  ERRQ_OVF block reports the loss.
- A periphery reset shorter than eight crossings is held to eight inside,
  so it frees the hits of up to seven more crossings than its pin shows.
- After a periphery reset TRIG records pixel hits two crossings later than
  STREAM.
- The BCID table walk corrects an upset of one copy. After an upset of the
  same bit in two copies in one cycle, triggers can carry a wrong BCID with
  no flag for up to 503 crossings, and such an upset that moves the walk
  back is not recovered. The table RAM and its line buffer correct one
  flipped bit of a line, and two flipped bits in one line give a wrong BCID
  with no flag. The STREAM BCID table has the same line code and its BCR
  state three copies, but an upset of its write pipeline or registered read
  slot gives a frame a wrong BCID with no report, and after the table the
  BCID is not protected in either build.
- The three copies of a triplicated register are not placed apart, so one
  particle that upsets neighbouring flops of two copies is not corrected.

Verification
------------

- The STREAM top-level tests run at one or two core columns, so the reset
  copies of erc_stream_top for several groups run only in lint, elab and
  synthesis.
- A trigger testbench run much shorter than 12,000 crossings can fail its
  own coverage checks.
- The erc_sort proofs run at a small sorter, and the marker counts of the
  end-of-column buffer are bounded at depth 28.
- The hit property is proved by parts, and the whole-core task is
  undecided. That erc_trig decides every crossing at the latency in force
  is assumed and not proved.
- M104 is killed only by the unit-trig seeds with skewed column reports.
- erc_pkg is below 90 % of lines in ``make coverage``, because the function
  that builds the position table of the BCID line code runs only at
  elaboration.
- M169 is proved equal from the cycle after the first periphery reset only,
  M154 only on the BCIDs that the specification defines, and M55 and M133
  are waived.
- The unit-test models of several units were written with their RTL and are
  not independent.
- The Yosys check of ``make elab`` does not find an undriven top-level
  output, which the lint does.

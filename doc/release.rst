=================================
Electrum-ROC Release 1.0
=================================

.. sectnum::

Release 1.0 is the design whose VERSION register reads 0x0100. It holds the
two builds of Electrum-ROC, TRIG (top ``erc_top``, source list
``rtl/erc_trig.f``) and STREAM (top ``erc_stream_top``, source list
``rtl/erc_stream.f``), which share the matrix, command, configuration,
guard, encoder and link units. Release 1.0 is made on this tree with two
release conditions of section 3 unmet, the layout of the core's glue and
the full-size synthesis, each listed with its best figure in section 4.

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
which touch the documents and the STREAM stimulus generator, whose
power-up reset length now reaches its builder as an argument with the
default output unchanged. It passed every target in 27.9 minutes and 2.5 GB
at most, and ``make lint`` and ``make test`` passed again after those
changes.

=================  ===============================================================
Make target        Result
=================  ===============================================================
``make lint``      Verilator -Wall and slang clean on both builds
``make test``      15 unit testbenches (126 seeded runs), the reset stretch from
                   X in Icarus, 39 TRIG and 25 STREAM top-level cases, nominal and
                   late64 from eight more start states, the lane and frame
                   decoder self-tests and the reference-model unit tests pass
``make elab``      no latch, loop, undriven or multiply driven net in either build
``make formal``    30 tasks, none failed, 28 proved and 2 bounded at depth 28.
                   The whole-core task ``formal-core_hits`` is undecided and runs
                   outside ``make formal``
``make coverage``  99.0 % of lines (1,340 of 1,354) and 98.1 % of branches
                   (1,096 of 1,117), 37 of 37 cover point bins, every file but
                   erc_pkg at or above the goal of 90 %
``make mutants``   all 184 rows, 161 killed, 21 proved equivalent, 2 waived,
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
One timing run      fails at 1 x 48 and 50 x 2 core        ``make synth-full``
                    columns and rows on edges into the
                    core models, not run to the end at
                    50 x 48, see below
erc_sort alone      61,239 cells at N_DC = 200, setup      ``make synth-sort``
                    +606.2 ps at o_ready, hold -1.7 ps
==================  =====================================  =======================================

Each negative hold slack is a register-file write enable or read address
driven straight from a flop, which is left to the hold repair of the layout
flow.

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

The product size has not run to the end on this machine. Its front end
took 254 s and 3,443 MB. One synthesis was stopped in its technology
mapping after 1,196 s at 7,858 MB, and a second reached the ABC mapping of
the periphery modules after 45 minutes at about 9 GB and was stopped to
leave memory for a CI run, so no full-size netlist exists. Outside the units the
matrix holds 34,398 cells per core column, so the full-size timing run
would hold about 2.2 million instances, about 10 GB at the 4.4 kB per
instance measured below. The runs at one column of 48 core
rows and at 50 columns of two rows are listed below. The first has the full
column height, the second the full periphery and the matrix root at full
width.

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
``make synth-periph`` gives 1,686,957 cells and 245,676 um2 on this tree,
573 cells more than the figure above, so the periphery has changed since
that figure was taken. The periphery of the 50 x 2 run is 1,952 cells
(0.12 %) below the run on this tree, because the flow maps the same
modules differently beside a synthesized matrix than beside a black box.
The merge tree is 1,446 cells smaller, the encoder 633 cells smaller and
erc_trig 357 cells larger. Both counts repeat the matrix root registers and
the readback of one column 50 times, where the chip has them once.

Layout
------

Both blocks are past 40,000 cells. erc_trig is laid out at its reduced size
of 32 tags on 40 DCs, on a tree whose synthesized erc_trig netlist is the
same as this tree's but for source-line attributes. erc_core is laid out
unit by unit, its region and its spill pool each alone, on this tree. The
runs that passed ``make pnr`` are listed below.

=====================  ===================  ===================  ===================
Item                   erc_trig reduced     erc_region           erc_pool
=====================  ===================  ===================  ===================
Clock                  clk_per, 2,500 ps    clk_bx, 25,000 ps    clk_bx, 25,000 ps
Setup slack, WC        +738.7 ps            +4,120.8 ps          +3,788.0 ps
Hold slack, BC         +2.7 ps              +36.7 ps             +53.8 ps
Router DRC violations  0                    0                    0
Standard cells         28,367               2,489                6,083
Macros                 3 register files     none                 none
Die                    95.36 x 95.36 um     27.89 x 27.89 um     41.43 x 41.43 um
=====================  ===================  ===================  ===================

The whole core did not finish detailed routing, flat (``make pnr
PNR_BLOCK=erc_core``) or with its 16 regions and pool as macros from their
abstracts (``PNR_HIER=1``). At global routing the flat core had setup
+3,780.4 ps and hold +44.0 ps on 7,140 um2, and the hierarchical core
+3,690.0 ps and +39.6 ps on a die of 216.91 x 174.32 um. Its glue of 2,529
cells is therefore laid out by no finished run.

Gate-level runs
---------------

The runs of synthesized netlists are listed below.

======================  ===============================================  ==================
Run                     Result                                           Make target
======================  ===============================================  ==================
erc_trig, unit-trig     every line of the seeds file but the upset runs  ``make gate-trig``
                        passes, with the RTL runs' counts of checks, on
                        a netlist equal to this tree's but for
                        source-line attributes
erc_trig, reset from X  every control output known after reset           ``make gate-trig``
erc_core, unit-dcol     seeds 1 to 5 pass with the RTL runs' counts      ``make gate-core``
erc_core, reset from X  every control output known after reset           ``make gate-core``
erc_top, top-level      passes with the eight-edge power-up reset, and   ``make gate-top``
case nominal            every event, readback, block and departure
                        crossing equals the RTL run's
erc_top, reset from X   every control output known after reset           ``make gate-top``
erc_stream_top, case    passes with the eight-edge power-up reset, and   ``make gate-stream``
late64                  every frame, readback, result and lane word
                        equals the RTL run's
erc_stream_top, reset   every control output known after reset           ``make gate-stream``
from X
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
Mutant survivors        held           of the 184 rows, all run in CI, 161 are
                                       killed, 21 proved equivalent and 2 waived,
                                       none open
Full-size synthesis     not held       ``make synth-full`` times erc_top in one run at
                                       one column of 48 core rows and at 50 columns of
                                       two rows, with the core as a model, and fails
                                       on the edges of the timestamp, broadcast and
                                       reset nets into the core models. At 50 x 48 its
                                       synthesis has not run to the end on this
                                       machine
``make pnr`` passes     in part        erc_trig passes at its reduced size, and erc_core
                                       unit by unit for its region and spill pool. Its
                                       glue of 2,529 cells is routed by no finished run
Netlist top-level test  held           the erc_top netlist plays ``nominal`` and the
                                       erc_stream_top netlist ``late64`` as their RTL
                                       does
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
- The full matrix is not synthesized in one run. ``make synth-full`` times
  the port paths of the core with a model of it at one column of 48 rows
  and at 50 columns of two rows, but not at 50 x 48. One synthesis there passed
  7.7 GiB in technology mapping, and a second reached the ABC mapping of
  the periphery after 45 minutes at about 9 GB and was stopped to leave
  memory for a CI run. Its timing would need about 10 GB.
- ``write_timing_model`` leaves the clock-to-output arc of o_bus[0] out of
  the erc_core_bus model, so the slice is linked as its netlist.
- ``make synth-full`` fails at both sizes it runs, because the timestamp,
  broadcast and clk_bx reset nets reach the core models with edges of up
  to 17.9 ns after the resizer's pre-placement buffering, beyond the
  320 ps for which the models hold. The resizer sees pin loads only and
  sizes the reset driver up to one INVx13 for every core. Before buffering
  the core netlist alone lost 9.4 ns of setup slack from i_rst_n at the
  edge of 50 x 2, which puts that reset path at about -3.0 ns. A layout of
  the matrix would have to build the trees of these nets.
- ``make synth-periph`` leaves the matrix a black box and runs at two core
  rows.
- The guard samples about 12,400 status flops at full size.

Layout and netlists
-------------------

- ``make pnr`` passes for erc_trig at its reduced size of 32 tags on 40 DCs,
  and for erc_core unit by unit, its region and its spill pool each alone.
  The glue of erc_core (2,529 cells) is routed by no finished run. Whole,
  the core stopped in the first iteration of detailed routing in four flat
  starts, the last killed for memory at 14.5 GB, and in two starts from the
  unit abstracts, whose router passed 9 GB within 10 to 20 % of that
  iteration.
- The erc_trig layout comes from a tree whose synthesized erc_trig netlist
  equals this tree's but for source-line attributes.
- ``make gate-top`` and ``make gate-stream`` hold the power-up reset for
  eight edges. With the four edges of the other testbenches, the crossing
  at which each event leaves depends on the start state of the reset
  stretch, in the RTL as well.
- The netlists pass their tests only with nonblocking models of the
  flip-flops in Verilator.
- Every testbench but those of the gate-level tops holds the power-up
  periphery reset for four edges, shorter than the eight the interface
  requires.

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

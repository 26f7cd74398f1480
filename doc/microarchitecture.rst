===================================
Electrum-ROC Microarchitecture
===================================

.. sectnum::

This document fixes the units of both builds, the signals between them and
the timing rules that every unit relies on. Types and widths are those of
``erc_pkg``. What is visible at the chip ports is specified in
:doc:`interface`.

Units and clock domains
=======================

The units of both builds and their clock domains are listed below.

================  =========  ==========================================================
Module            Domain     Contents
================  =========  ==========================================================
erc_top           both       wiring only, TRIG build
erc_stream_top    both       wiring only, STREAM build
erc_periph        both       wiring only, units shared by both builds
erc_tbase         both       crossing strobe, timestamp seed, crossing count
erc_bcast_tree    clk_per    repeater rows of the broadcast, request and seed
erc_bx_io         clk_bx     command nibble register, lane word registers, calibration
erc_matrix        clk_bx     edge registers, cores, DC buses, status chains, feet
erc_core          clk_bx     16 regions and the spill pool of one 8x8 core
erc_region        clk_bx     one 2x2 region, TRIG or STREAM
erc_entry         clk_bx     one buffer entry of a region or the spill pool
erc_pool          clk_bx     4-entry spill pool of one core
erc_core_bus      clk_bx     one DC slice of one core: arbiter and token chain element
erc_eoc           clk_per    end-of-column buffer of one DC, TRIG or STREAM
erc_trig          clk_per    trigger table, event queue, decisions, sweeps, TRIG
erc_sort          clk_per    BCID table, calendar, insertion sorter, frames, STREAM
erc_evb           clk_per    merge tree and event builder, TRIG
erc_enc           clk_per    core and event encoder
erc_cmd           clk_per    command decoder
erc_cfg           clk_per    triplicated registers, pixel configuration, readback queue
erc_guard         clk_per    status sums, storm detector, flagged regions, error blocks
erc_guard_dec     clk_per    storm decisions and flush to the matrix broadcast, STREAM
erc_link          clk_per    packer, control blocks, scramblers, gearboxes
================  =========  ==========================================================

Each top holds erc_matrix, erc_periph, the reset trees of both clocks,
erc_bcast_tree and the units of its own build.
erc_periph contains the reset stretch and synchronizers, erc_tbase,
erc_bx_io, erc_cmd, erc_cfg, erc_guard, erc_enc and erc_link. The TRIG top
adds the end-of-column buffers, erc_trig and erc_evb, and the STREAM top
adds the end-of-column FIFOs, erc_guard_dec and erc_sort.

Wrappers ``erc_sync``, ``erc_rst_sync``, ``erc_cg_reg`` and ``erc_ram_1r1w``
hold every synchronizer, clock gate and RAM, ``erc_tmr_reg`` holds every
triplicated register with its vote, and ``erc_rst_pipe`` holds every flop of
both reset trees. ``erc_ram_1r1w`` maps arrays over 4,096 bits onto the
ASAP7 ``fakeregfile_128x64`` register file, whose behavioural model is
``erc_ram_fakeregfile_128x64``.

Timing rules
============

The rules below fix the crossings of both clocks, the decision pipeline, the
sweep keys and the resets for every unit.

Crossings
---------

Both clocks come from one PLL with aligned rising edges, and clk_per is ten
times clk_bx. Edge *E* is a rising edge of clk_bx. The matrix timestamp
``ts`` changes at every edge, and T(E) is its value in the clk_bx cycle that
follows E.

* A pixel hit of crossing T(E) is a discriminator that is sampled high at
  edge E after being sampled low at the edge before. Its entry stores T(E).
* The crossing strobe ``bx_stb`` is high in exactly one clk_per cycle of
  every crossing. It is derived from a clk_bx toggle flop and is high in the
  third clk_per cycle after edge E. ``bx_count`` changes at the clk_per edge
  at which ``bx_stb`` rises, and from then until the next such edge it holds
  the crossing count C whose low 9 bits equal T(E).
* Every clk_bx register read by the periphery is sampled only in a
  ``bx_stb`` cycle, when it has been stable for at least one clk_per period.
* Every clk_per register read by the matrix changes only at the clk_per edge
  that ends a ``bx_stb`` cycle, except the timestamp seed, which changes at
  the edge at which ``bx_stb`` rises. It passes the two clk_per rows of
  ``erc_bcast_tree``, and the column registers at the matrix foot
  (:doc:`readout`) take it into clk_bx at exactly one clk_bx edge, so a
  one-crossing pulse acts exactly once, one crossing after it would act
  unregistered. The last row changes at the fifth clk_per edge after edge E
  at the latest and is sampled at edge E + 1, the tenth. Every path between
  the clocks is a single-cycle path from one flop to one flop, and no
  multicycle exception is used.

Decision pipeline
-----------------

The ``LATENCY`` register L is the age of an entry when it is decided. In the
crossing with count C, erc_trig drives the broadcast for expiring timestamp
(C + EDGE_PIPE - L) mod 512, where EDGE_PIPE is 1. The matrix edge register
takes it at the next clk_bx edge and the regions apply it at the edge after,
so the entry is decided at age L. Every other broadcast field reaches the
regions with the same delay, and a flush moves the history-lost point by
EDGE_PIPE as well. Pattern bit k
of a trigger symbol (bit 0 for the first nibble) selects the crossing
T(E\ :sub:`k`) - (L - DEC_PIPE), where E\ :sub:`k` is the edge that sampled
nibble k. DEC_PIPE is 8 crossings and includes EDGE_PIPE, so the latency
rule at the command input is that of a matrix without edge registers. An
accepted trigger is in the tag table at least one crossing before the
decision pipeline reads the table for its first crossing. erc_cmd gives each
trigger symbol the crossing count of its first nibble, and erc_trig adds k.

A tag accepted for crossing x covers crossings x to x + W - 1, where W is the
window in force when it was accepted.

Sweep keys
----------

A crossing that is kept is given the next 9-bit sweep key, a serial number of
kept crossings, and its entries store that key in place of the timestamp.
Sweeps and purges address entries by key. A tag's window crossings are kept
in consecutive crossings, so they hold consecutive keys, and erc_trig stores
only the key of the first. At most 64 tags of 8 crossings are in flight, so
at most 512 keys are outstanding and keys never alias. Entries that are
waiting compare the decision timestamp, and entries that are triggered
compare the sweep key, so a waiting entry and a triggered entry never
compete.

Resets
------

Only the reset synchronizers and the flops of the reset tree
(``erc_rst_sync``, ``erc_rst_pipe`` and ``erc_rst_tree``) are cleared
asynchronously from the reset pin, and all of them release synchronously.
Every functional flop has the synchronous active-low reset of the house
style. The asynchronous clear puts a domain in reset at once, also without a
running clock and before its first edge. A tree flop's data input is still
low when the pin rises, so its release from the pin is not timed. Functional
flops take the reset as a data input, timed like any other, so no recovery or
removal check applies to them.

``i_rst_bx_n`` and ``i_rst_per_n`` are synchronized by ``erc_rst_sync`` in
their own domain. While the matrix is in reset its timestamp is loaded every
crossing from the periphery, so the crossing count runs on unbroken and no
BCID moves. After a periphery reset the crossing count jumps forward once to
realign its low bits with the matrix timestamp. The periphery reset is also synchronized into clk_bx, and
that copy, not the matrix reset, resets the strobe toggle flop, the command
nibble register, the calibration register and the lane word registers, so
a matrix reset alone leaves the command input and the lanes running.

Before its synchronizers the periphery reset passes ``erc_rst_stretch`` in
clk_bx. A pin sampled low at fewer than eight edges is held low inside until
the seventh edge after its first low edge. The first flush of a periphery
reset frees every waiting entry of the matrix at once, and the hold lets the
counts of that flush reach the periphery while its counters are still in
reset. The stretched pin replaces ``i_rst_per_n`` at both synchronizers and
at every flop of the clk_per reset tree, so every unit still leaves reset on
the same edge.

The pin asserts the output of the stretch at once. The hold logic sees the
pin only through ``erc_sync``, a two-flop synchronizer, so a pin that
changes near an edge can leave only the first synchronizer flop metastable.
The synchronized fall reaches the hold two edges after the first low sample,
and the count starts two edges on, so the hold flop still releases a short
reset just after the seventh edge after that sample. Three gap flops in an
``erc_rst_sync`` keep a pin that rises within those two edges from releasing
the output. The pin clears them at once while the synchronized pin is still
high, and they release three edges after the pin rises or the synchronized
pin falls. That is one edge after the hold flop is set at the earliest and
before it clears. The output is the AND of the pin, the last gap flop and
the inverted hold flop, so it never glitches high, and a short reset is
released just after a clk_bx edge, which meets the 15 ns rule below. A
reset of eight or more edges is released by the pin itself and synchronized
downstream.

The gap flops take a fall only once the synchronized pin is high, which is
why the interface asks for two high samples between periphery resets. After
a single high sample, a reset that is low at one edge only and rises within
a clock-to-output delay of that edge would not clear them, and the output
would rise with the pin and fall again when the hold flop is set two edges
later.

The synchronizer, hold and count flops of ``erc_rst_stretch`` have no reset,
because they count while the pin is low. A state they wake up in ends its
hold within eight edges, so a power-up reset shorter than eight edges ends
anywhere from its last low edge to the seventh edge after its first.

Every clk_per flop of the periphery takes its reset as a synchronous data
input, which one net from the synchronizer could not reach in a 2.5 ns
period. The reset therefore passes two rows of ``erc_rst_pipe`` flops after
the synchronizer before it reaches any unit. ``erc_rst_tree`` builds the
rows in each top, where the buffers form N_GROUP groups of EOC_GROUP
(N_DC / EOC_GROUP rounded up, 25 at N_DC = 200). EOC_GROUP is a parameter
of both tops with a default of 8. The rows are listed below.

=====  ===========================================  ===========================================
Row    Flops                                        Load of each flop
=====  ===========================================  ===========================================
sync   ``erc_rst_sync`` in erc_periph               every root flop (6 in erc_periph, and
                                                    N_GROUP + 2 in erc_top or N_GROUP + 3 in
                                                    erc_stream_top)
root   one per unit, one per group of EOC_GROUP     one leaf, or the leaves of its group
       end-of-column buffers
leaf   one per unit, one per end-of-column buffer   the reset of that one unit or buffer
=====  ===========================================  ===========================================

Every tree flop is also cleared by the stretched pin at once, as the
synchronizer is, so the periphery is in reset before the first clock edge and
only the release passes through the rows. Every clk_per unit therefore leaves
reset on the same edge, two clk_per cycles after the synchronizer releases
and four clk_per edges after the input rises. The crossing rules of
:doc:`interface` hold as long as that edge falls before the next clk_bx edge,
which is the case when ``i_rst_per_n`` rises within 15 ns of a clk_bx edge.
Two rows are the fewest that separate the 200 buffers from one another and
from the units. A third row would bound the load inside a unit too, and is
left out while every leaf meets timing. The leaf of erc_trig also resets the
sweep copies below.

The matrix reset passes a tree of the same two rows in clk_bx after its
synchronizer, built by ``erc_rst_tree`` in each top. Its groups hold
CCOL_GROUP core columns, EOC_GROUP / 4 rounded up (2 at the default
EOC_GROUP, so 25 groups at N_CCOL = 50). The rows are listed below.

=====  ===========================================  ===========================================
Row    Flops                                        Load of each flop
=====  ===========================================  ===========================================
sync   ``u_rst_bx`` in erc_periph                   every root flop (one per group and one
                                                    for the tap)
root   one per group of CCOL_GROUP core columns,    the leaves of its group, or the tap
       one for the tap
leaf   one per core column                          the cores, bus slices, feet and column
                                                    registers of that column
tap    one, the leaf of the periphery               ``mat_run_r`` and the timestamp copy of
                                                    erc_tbase, the readback root register
                                                    of erc_matrix
=====  ===========================================  ===========================================

Every flop of the tree is cleared at once from ``i_rst_bx_n``, so the
matrix enters reset as it did from the synchronizer alone, and only the
release passes the rows. When the last edge at which ``i_rst_bx_n`` is
sampled low is b, the synchronizer releases after edge b + 2 and every leaf
and the tap after edge b + 4, so the matrix leaves reset after edge b + 4
and samples pixel inputs from edge b + 5 (:doc:`interface`).

The periphery's view of the matrix reset (``mat_rst``) is ``mat_run_r`` of
erc_tbase, which samples the tap in clk_per, from one flop to one flop. The
tap releases at the same edge as every leaf, so ``mat_rst`` is high in the
strobe cycle of every crossing whose edge left the columns in reset. erc_trig
(the flush at its falling edge and the history-lost point), erc_sort (the
hist_lost marks) and erc_cfg (which holds pixel configuration requests, see
:doc:`registers`) read it. The periphery reset in clk_bx stays a single net,
because it reaches only the strobe toggle, the command, calibration and lane
registers.

Broadcast to the matrix
=======================

erc_top joins ``bc_trig_t`` from erc_trig and ``bc_guard_t`` from erc_guard
into ``bcast_t``. Both are registered in clk_per and change once per
crossing. ``erc_bcast_tree`` repeats the joined value in clk_per, and
erc_matrix registers it in clk_bx at the foot of every core column
(:doc:`readout`). The table gives the action of each field at a region, at
the clk_bx edge after the one at which the matrix edge takes it.

==============  =============================================================
Field           Action
==============  =============================================================
dec_valid       Entries in state WAIT with timestamp dec_ts are decided.
dec_keep        Kept entries become TRIG with key dec_key and read count
                dec_nm1 + 1, served clear. Otherwise they are freed.
dec_storm       The decided crossing was a storm crossing. Its hits are not
                added to the rate counter.
sw_start        Every served bit in the region and pool is cleared.
sw_en           A TRIG entry with key sw_key and served clear requests.
sw_abort        The sweep ends. Requests stop, and every DC reports done.
purge           Every TRIG entry with key sw_key and served clear takes one
                read without the bus, and its pixel hits count as purged.
flush_wait      Every WAIT entry is freed, and its pixel hits count as
                flushed.
flush_all       Every entry is freed, and its pixel hits count as flushed.
                Every DC reports the sweep done.
win_stb         End of a guard window for the rate counter and stuck check.
win_restart     With win_stb, the windows start here. The rate counter and
                stuck check restart, and no pixel is flagged stuck.
automask_en     Hot and stuck detection may set auto-mask bits.
flag_clr        The hot and stuck flags of the region at flag_clr_dc,
                flag_clr_row are cleared.
==============  =============================================================

A grant sets the entry's served bit and takes one read. The entry is freed
after its last read. A purge does not change the served bit, and no entry
requests while ``flush_all`` is set. Every waiting entry must be decided or
flushed within 511 crossings of its hit, which erc_trig guarantees by
deciding every crossing at the latency in force or flushing when the latency
changes. A flush carries ``flush_wait`` in two crossings, because the entry
allocated at the edge where the first acts is left waiting.

Expiry counts the entry's hits into the region's rate counter unless
dec_storm is set, so rate counting uses the storm decision of the crossing
itself. Hits of the pool entries count in the region they came from.

A sweep in the ordinary case is ``sw_start`` with ``sw_en`` in its first
crossing and ``sw_en`` alone after it, until every DC has reported the
sweep's ``sw_seq`` done. An aborted sweep ends with one crossing of
``sw_abort`` and ``purge``. A sweep that is replaced by a purge is one
crossing of ``sw_start``, ``sw_abort`` and ``purge``, so the served bits are
cleared before the purge reads.

Sweep sequence numbers count up from 1 after a periphery reset. The DC feet
report ``done_seq`` 0 out of a periphery reset, so the first sweep cannot
look finished before it has run.

Matrix
======

The matrix is built from cores and from the DC buses, status chains and feet
that join them to the periphery.

Core
----

erc_core has the parameters STREAM and FT_BITS and takes its position on
the ports ``i_ccol`` and ``i_crow``, from which it decodes its own
addresses, so every core of a matrix is one module. A STREAM core has no spill pool. Region r of
a core is DC slice ``r / 4`` and region row ``r % 4`` in the core. Pixel
inputs are indexed ``[row][col]`` within the core.

The ports of erc_core are listed below.

==========  ===  =============================  ===============================
Port        Dir  Type                           Meaning
==========  ===  =============================  ===============================
i_clk       in   logic                          clk_bx
i_rst_n     in   logic                          matrix reset
i_ccol      in   logic [CCOL_W-1:0]             core column
i_crow      in   logic [CROW_W-1:0]             core row
i_disc      in   logic [7:0][7:0]               discriminators
i_ft        in   logic [7:0][7:0][2:0]          fine-time Gray codes
o_inj       out  logic [7:0][7:0]               injection enables
i_ts        in   logic [TS_W-1:0]               matrix timestamp
i_bcast     in   bcast_t                        broadcast
i_pcfg      in   pcfg_req_t                     pixel configuration request
o_pcfg_rsp  out  pcfg_rsp_t [3:0]               readback per DC slice
o_req       out  logic [15:0]                   region requests the bus
i_gnt       in   logic [15:0]                   grant, at most one per DC slice
o_word      out  logic [15:0][CORE_WORD_W-1:0]  {ts, hitmap, tot, ft}, ts 0 in TRIG
o_st        out  core_st_t [3:0]                counts per DC slice
o_hot       out  logic [15:0]                   hot flag per region
o_stuck     out  logic [15:0]                   stuck flag per region
==========  ===  =============================  ===============================

``o_st`` is registered. Counts of leading edges sampled at edge E
(``accepted``, ``drop_full``) are on ``o_st`` between edges E + 2 and E + 3.
Counts caused by the broadcast (alias, purge, flush) appear with the same
registration one cycle after the edge that acted on them. A grant in the
cycle before edge E takes effect at edge E. A pixel configuration read is
answered on ``o_pcfg_rsp`` one cycle after the request is sampled.

Hit map bit p of a region is pixel (column ``2*dcs + (p % 2)``, row
``2*rr + p / 2``) of the core. ToT field p is ``tot[4*p+3:4*p]`` and
fine-time field p is ``ft[3*p+2:3*p]``.

Fine time in the matrix
-----------------------

The tops take the flat port ``i_ft`` of :doc:`interface` and widen each
pixel's code to FT_MAX (3) bits with the upper bits at 0, so erc_matrix,
erc_core and erc_region have the same ports at every FT_BITS. Each region
keeps FT_BITS bits per pixel in a sample register and in every entry, and
the pool keeps them in each of its entries (:doc:`region`). The codes stay
raw Gray codes through the matrix. They travel in the low 12 bits of the
region word and in ``bus_word_t.ft`` to the foot, where erc_eoc decodes
them. erc_core_bus clears the bits from FT_BITS upwards, so that no stage
of a DC chain keeps logic for them.

The fine-time flops of a region are listed below for FT_BITS = 3. The pool
of a TRIG core holds 48 more (4 entries of 12 bits), and the foot register
of each DC the 12 code bits of its word. At FT_BITS = 0 the matrix holds no
fine-time flop.

===========  ===============  ================  ================
Build        Sample register  Entries           Total per region
===========  ===============  ================  ================
TRIG         12 + 1 live      8 x 12 = 96       109
STREAM       12 + 1 live      4 x 12 = 48       61
===========  ===============  ================  ================

DC bus, status chain and feet
-----------------------------

erc_matrix instantiates ``N_CCOL * N_CROW`` cores and, per core, four
erc_core_bus slices. Along each DC the lowest requesting core row is granted
first. Within a core slice the four regions are served round robin. One
entry moves per clk_bx cycle. The foot register of each DC holds
``dc_foot_t``.

=================  ===========================================================
Foot field         Meaning
=================  ===========================================================
word               One bus word, valid for one clk_bx cycle. Row is the
                   region row in the DC (``4 * crow + row_in_core``).
done_seq           Sequence number of the last sweep the DC finished. It is
                   updated after the last word of the sweep has left the foot.
status             Counts of one crossing with that crossing's timestamp,
                   STATUS_LAT crossings after the leading-edge sample.
cfg_rsp            Pixel configuration readback, joined over the DCs
                   into the root register ``o_pcfg_rsp``.
=================  ===========================================================

``i_eoc_free[d]`` is the free count of the end-of-column buffer. The foot of
DC d grants only while its credit, that count less the words sent and not
yet counted by the buffer, is at least 1, so the buffer never overflows. In
TRIG a region that requests in the ``sw_start`` crossing of a sweep is
granted within N crossings in which the bus is enabled, where N is the
number of regions of its DC that request in that crossing (at most
4 * N_CROW). In STREAM the bus runs in continuous mode, and a requesting
region is granted within 4 * N_CROW enabled crossings. A DC reports a sweep
done with the ``sw_seq`` of the broadcast under which its regions requested.
While the matrix is in reset, every sweep that the broadcast carries is
reported done with no data, and ``done_seq`` holds between sweeps.
:doc:`readout` gives the details.

The sweep sequencer of erc_trig does not read the matrix reset and goes on
issuing sweeps through it. The feet of a column are reset by the leaf of
that column, which releases at the same edge as the tap behind ``mat_rst``,
so the feet report sweeps done without reading the requests in the same
crossings in which the periphery sees the matrix in reset.

Periphery
=========

The periphery passes the hits from the DC feet through the end-of-column
buffers, the event builder, the encoder and the link, under the control of
the command decoder, erc_trig and erc_guard.

End-of-column buffer
--------------------

erc_eoc takes the foot word at ``bx_stb`` and gives its free count
``o_free`` to the foot. In TRIG it stores words and markers in a 16-entry
buffer and gives ``eoc_item_t`` on a valid and ready output. A
marker closes every sweep and carries the hits of the sweep that were
counted and not stored. The sweep in progress is described by
``sweep_desc_t`` from erc_trig, whose ``start`` is a one-cycle pulse given
before the matrix sees ``sw_start``. The descriptor is registered once per
group of 8 buffers in the top, so every buffer sees it on the same edge, one
clk_per cycle after erc_trig gives it. That edge still comes several clk_per
cycles before the clk_bx edge at which the matrix takes ``sw_start``.

The bus word brings the raw Gray codes of the pixels' fine time. erc_eoc
holds the one decoder of its DC, ahead of the foot sample, so items carry
binary bins in ``ft`` and the matrix holds no decoder. The buffer keeps
FT_BITS bits per pixel (:doc:`readout`).

Event builder
-------------

The merge tree orders items by sweep, then core column, core row and DC.
Every input delivers the items of one sweep followed by its marker, so a
node takes the lower key of two entries and joins two markers into one.
erc_evb takes events from ``evq_entry_t`` in order, asks for the flags of
the tag at the head with ``o_flag_tag`` and ``i_tag_flags`` once the first
item of the tag's first sweep has reached the root, and gives ``evb_item_t``
to the encoder. Hit items carry the hit map, ToT and fine time of their
entry. Each accepted event consumes exactly W markers. A rejected
event consumes none. ``o_tag_free`` pulses once when the end item of an
accepted event is taken by the encoder. ``o_abort`` asks erc_trig to abort
the sweep with sequence ``o_abort_seq``.

Encoder and link
----------------

erc_enc gives ``enc_chunk_t`` chunks: ``nbits`` bits, left aligned, first
bit in bit 63. Every event starts at a chunk boundary and ends with a chunk of
fewer than 64 bits, which is a chunk of 0 bits when the event fills its last
chunk. erc_link packs chunks back to back into data blocks, and after the end
of an event it closes a partial block with fill once ``FLUSH_TIMEOUT`` cycles
pass with no new chunk. It updates its four lane words at every ``bx_stb``.

Command, trigger and guard signals
----------------------------------

The signals between the command decoder, erc_trig, erc_cfg and erc_guard are
listed below. Pulses last one clk_per cycle.

==================  ==============  ==============  ================================================
Signal              From            To              Meaning
==================  ==============  ==============  ================================================
trig_cmd_t          erc_cmd         erc_trig        trigger symbol with pattern, ID and first nibble
bcr, ecr            erc_cmd         erc_trig        BCR or ECR symbol with its first nibble count
sync                erc_cmd         erc_guard       sync symbol while locked, with its count
reg_req_t           erc_cmd         erc_cfg         register write or read with good CRC
cal                 erc_cmd         erc_bx_io       calibration pulse for one crossing
cfg_t               erc_cfg         all             majority values of the global registers
cnt_clear           erc_cfg         all             clear every counter
xflags_t            erc_guard       erc_trig        storm and matrix drops of one crossing
evq_ovf_err         erc_trig        erc_guard       a trigger found the event queue full
ctrl_blk_t          erc_guard       erc_link        error and status blocks
rdbk_t              erc_cfg         erc_link        register readback
==================  ==============  ==============  ================================================

A counter that is cleared in the cycle of an increment starts from that
increment, so no count is lost.

STREAM build
============

The STREAM build shares the matrix, the command decoder, the configuration,
the guard, the encoder and the link with TRIG. It replaces erc_trig and
erc_evb by erc_sort, and its top level ``erc_stream_top`` has the ports of
``erc_top``. The rules below fix the interfaces between its units.

Region and matrix
-----------------

erc_region, erc_core and erc_matrix take the parameter STREAM. A STREAM region
has STR_ENTRIES (4) entries and no spill pool. An entry is allocated by a
leading edge as in TRIG and stores its 9-bit timestamp. It requests the bus
when every pixel of its hit map has finished ToT and the storm decision of
its crossing has arrived. An entry that is not read within STR_AGE_MAX
(384) crossings of its timestamp is freed and its pixel hits are counted as
age drops. A leading edge that finds every entry busy is dropped and
counted as full.

The bus word carries the entry's timestamp in ``bus_word_t.ts`` in STREAM
and 0 in TRIG, and the region and core word ports are
``{ts, hitmap, tot, ft}`` in both builds. In STREAM the core bus runs in continuous mode and every
requesting region is granted within the bound that :doc:`readout` states.

In STREAM the decision fields of ``bc_trig_t`` carry the storm decision of
each crossing from erc_guard. ``dec_valid`` and ``dec_ts`` name the crossing
of ``o_xflags`` and ``dec_storm`` its storm bit. A waiting entry with that
timestamp adds its hits to the rate counter, or, when ``dec_storm`` is set,
is freed and its hits are counted as storm drops. The sweep fields are 0,
and ``flush_all`` frees every entry while the periphery is in reset, as in
TRIG.

The status counts keep their fields. In STREAM ``drop_alias`` counts age
drops and ``drop_purge`` counts storm drops.

End-of-column buffer
--------------------

In STREAM erc_eoc is a 16-entry FIFO of ``str_item_t``. The 9-bit timestamp
of each word is extended to the 16-bit crossing count when the word is
taken from the foot, which is exact because no entry is older than
STR_AGE_MAX crossings. The fine time is decoded as in TRIG. The foot grants
from its credit count in both builds, so the FIFO never overflows. A word
lost to a full FIFO would pulse ``o_ovf`` of its erc_eoc once, for the
``eoc_ovf`` counter of ``sort_stat_t``.

erc_sort
--------

erc_sort takes one ``str_item_t`` per clk_per cycle from the end-of-column
FIFOs in round-robin order, with the index of the DC it came from. It gives
``evb_item_t`` items to erc_enc on a valid and ready handshake. A frame is an
``ITEM_START`` with ``bx``, ``bcid``, ``late`` and the flags ``bcid_err``,
``hist_lost`` and ``hits_lost``, one ``ITEM_HIT`` per region entry with its
hit map, ToT and fine time, and an ``ITEM_END``.
Other fields of the items are 0. A late frame holds up to 16 late entries of
one crossing, collected in the late buffer of :doc:`sort`. The counters of ``sort_stat_t`` are read
through erc_cfg.

Encoder
-------

erc_enc takes the parameter STREAM. In STREAM it writes the frames of
:doc:`event_format` and chooses the increment or full header itself.

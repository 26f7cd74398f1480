===================================
Electrum-ROC Double-Column Readout
===================================

.. sectnum::

Each double column (DC) of the matrix has one readout bus, one status chain,
one configuration path and one foot register, all in clk_bx and built by
erc_matrix. The foot feeds the DC's end-of-column buffer (erc_eoc), which runs
in clk_per. A DC is four regions wide in every core, so a DC of N_CROW core
rows holds 4 * N_CROW regions, numbered by region row
``4 * crow + row_in_core`` from the bottom of the matrix. The same matrix and
buffers serve both builds, selected by the parameter STREAM of erc_matrix,
erc_core, erc_core_bus and erc_eoc.

Matrix edge
===========

Every clk_per value that the matrix reads is first taken into a clk_bx
register at the foot of each core column, and only then fanned out up that
column or into its token chains. Every path inside the matrix is therefore
a clk_bx path of one crossing within one core column, and every crossing
between the clocks runs from one flop to one flop. The ports of erc_matrix
are listed below.

============  ===  ===========================================  ===============================================
Port          Dir  Type                                         Meaning
============  ===  ===========================================  ===============================================
i_clk         in   logic                                        clk_bx
i_rst_n       in   logic [N_CCOL-1:0]                           matrix reset, one leaf per core column
i_rst_root_n  in   logic                                        matrix reset tap, for the readback root
i_disc        in   logic [8*N_CROW-1:0][8*N_CCOL-1:0]           discriminators
i_ft          in   logic [8*N_CROW-1:0][8*N_CCOL-1:0][2:0]      fine-time Gray codes, bits from FT_BITS up unused
o_inj         out  logic [8*N_CROW-1:0][8*N_CCOL-1:0]           injection enables
i_ts_seed     in   logic [N_CCOL-1:0][TS_W-1:0]                 timestamp seed, the next crossing's count
i_bcast       in   bcast_t [N_CCOL-1:0]                         broadcast
i_pcfg        in   pcfg_req_t [N_CCOL-1:0]                      pixel configuration request
i_eoc_free    in   logic [N_DC-1:0][EOC_FREE_W-1:0]             free count of each end-of-column buffer
o_foot        out  dc_foot_t [N_DC-1:0]                         foot register of each DC
o_pcfg_rsp    out  pcfg_rsp_t                                   readback root register
============  ===  ===========================================  ===============================================

The registers at the matrix edge are listed below. Each core column holds
its own copy of the first four, and each copy is kept apart in synthesis
(``keep`` on its process), because the columns that share a repeater would
be merged otherwise.

==============  ============  ===============================================================
Register        Place         Source
==============  ============  ===============================================================
bcast_r         column foot   ``bcast_t`` from erc_trig and erc_guard, loaded at every edge,
                              in reset as well
pcfg_r          column foot   ``pcfg_req_t`` from erc_cfg, cleared in reset
ts_r            column foot   matrix timestamp, loaded from the seed of erc_tbase while the
                              column is in reset, counting otherwise
ts_delay_r      column foot   ``ts_r`` delayed by STATUS_LAT - 1 edges, for the status word
free_r          each foot     free count ``o_free`` of the DC's erc_eoc, cleared in reset
==============  ============  ===============================================================

Every copy loads at the same clk_bx edge from values of equal age, so every
core of the matrix sees the same decision, sweep, request and timestamp.
The assertion ``a_copies_agree`` of erc_matrix checks this in simulation.

The clk_per values reach the copies through two rows of ``erc_bcast_tree``
in clk_per: a root register and one register per group of CCOL_GROUP core
columns (:doc:`microarchitecture`), so every copy lies two repeater stages
from its source. The sources change only in the cycle after the crossing
strobe (``o_bc`` of erc_trig, erc_guard and erc_guard_dec, ``o_pcfg`` of
erc_cfg) or at its rising edge (the seed of erc_tbase). The group row
therefore changes at the fifth clk_per edge after clk_bx edge E at the
latest, and the copies sample it at edge E + 1, the tenth. Every path is a
single-cycle clk_per path and takes no timing exception. The assertion
``a_settled_at_edge`` of erc_bcast_tree checks in simulation that the group
row holds one value over the three clk_per cycles before every clk_bx edge
outside a periphery reset.

The repeaters have no reset of their own, because a reset value of their
own would differ from that of the sources. The periphery reset asserts at
once from its pin, and the sources load their reset values at the next
clk_per edge, at any phase of the crossing. When that edge is one of the
two clk_per edges before a clk_bx edge, the reset values reach the group row
only after the clk_bx edge, so the matrix applies the last broadcast from
before the reset and takes the reset broadcast one crossing later than a
direct sample would. Every column takes it at the same edge.
The first flush of the reset then frees the waiting entries one crossing
later, which is still ahead of the flush of the hits of edge e - 5, so the
counts given in :doc:`interface` hold. The testbenches change
``i_rst_per_n`` just after a clk_bx edge and do not meet this case.

The broadcast therefore acts one crossing later than it would unregistered.
erc_trig issues every decision EDGE_PIPE (1) crossing early, so the decision
still reaches an entry at the age given by LATENCY and the latency rule at
the command input is unchanged.

DC bus
======

The DC bus carries the hits of a double column from its cores to the foot.

Arbitration
-----------

Every core contributes one erc_core_bus slice per DC. A slice sees the
requests of its four regions and the request lines of the slices below it.
When the slice takes the bus it grants one of its regions round robin,
starting after the region it granted last, and the granted word is passed
down to the foot, where it is registered. The whole path is combinational
within one clk_bx cycle, so one entry moves per crossing.

In TRIG a slice takes the bus when the bus is enabled, it has a request and
no lower slice has one, so the words of a sweep reach the foot in ascending
core row. The regions request only while ``sw_en`` is set, and they already
request in the ``sw_start`` crossing, so the first grant of a sweep can fall
in that crossing.

In STREAM the bus runs in continuous mode. Each slice keeps one bit that is
set while the slice lies above the core row served last. The lowest
requesting slice with the bit set takes the bus. If no such slice requests,
the lowest requesting slice of the DC takes it, so the priority wraps to the
bottom. After every grant each slice sets the bit if the taker lies below
it. Two request lines run up the DC (any request, and any request of a slice
above the last served row), and their top values run back down to every
slice. A slice adds one OR gate to each upward line. A path from a low core
row runs up the request lines to the top and then down, either through their
top values to the taker or along the bus word chain to the foot, so it
crosses every core row at most once each way. Both columns are timed in
section 2.5.

The bus of DC d is enabled while the foot has credit (section 2.4) and the
registered ``sw_abort`` is low.

The ports of erc_core_bus are listed below.

=============  ===  ============================  =========================================================
Port           Dir  Type                          Meaning
=============  ===  ============================  =========================================================
i_clk          in   logic                         clk_bx
i_rst_n        in   logic                         matrix reset
i_crow         in   logic [CROW_W-1:0]            core row of the slice
i_en           in   logic                         bus enable of the DC
i_req_below    in   logic                         a lower core row of the DC requests
o_req_below    out  logic                         request line to the core row above
i_req_any      in   logic                         top of the request line (STREAM)
i_ahead_below  in   logic                         a lower slice above the last served row requests (STREAM)
o_ahead_below  out  logic                         the same line to the core row above
i_ahead_any    in   logic                         top of that line (STREAM)
i_req          in   logic [3:0]                   requests of the slice's regions
i_word         in   logic [3:0][CORE_WORD_W-1:0]  {ts, hitmap, tot, ft} of each region
o_gnt          out  logic [3:0]                   grant, at most one
i_bus          in   bus_word_t                    word from the core row above
o_bus          out  bus_word_t                    word towards the foot
=============  ===  ============================  =========================================================

The bus word carries the entry's timestamp in ``ts`` in STREAM and 0 in TRIG.
Its row is ``{i_crow, row_in_core}``. Its ``ft`` field holds the raw Gray
codes of the pixels' fine time, which are decoded only at the foot.

Grant bound
-----------

In TRIG, let N be the number of regions of a DC that request in the
``sw_start`` crossing of a sweep. Each of them is granted within N crossings
in which the bus is enabled, counted from and including the ``sw_start``
crossing. When the end-of-column buffer never runs out of free places, the
bound is N clk_bx cycles from the ``sw_start`` crossing, and the word reaches
the foot at the edge that ends the grant cycle. N is at most 4 * N_CROW,
which is 192 for the full chip. The bound holds because no region joins a
sweep after its start and every enabled cycle with a request carries exactly
one grant.

In STREAM a region that requests is granted within 4 * N_CROW crossings in
which the bus is enabled, counting the grant crossing, whatever the other
regions do. This is 192 crossings (4.8 us) at full size. Between two turns of
its slice every other core row takes the bus at most once, and the round
robin of the slice reaches the region within four turns. The bound is tight.

Done
----

A DC has finished a sweep in the first crossing with ``sw_en`` set and no
request in the DC, or in a crossing with ``sw_abort`` or ``flush_all``. The
foot then takes ``sw_seq`` as ``done_seq`` at the edge that ends that
crossing. Both the requests and ``sw_seq`` come from the same registered
broadcast, so a DC reports done only with the sequence number of the sweep
whose requests it saw, and the sweep sequencer waits until every DC reports
the number of the sweep in progress. A done left over from one sweep
therefore never ends the next, even when the next sweep starts in the
crossing in which the last one is seen done.

Because the last word was granted in an earlier crossing, ``done_seq``
changes at least one crossing after the last word of the sweep appears at
the foot.

While the matrix is in reset the foot reads no requests. It takes ``sw_seq``
as ``done_seq`` in every crossing whose broadcast carries ``sw_en``,
``sw_abort`` or ``flush_all``, and holds ``done_seq`` in the others, because
between sweeps ``sw_seq`` already holds the number of the next sweep. A
sweep that runs during the reset is therefore reported done with no data in
its first crossing within the reset, and after the reset ``done_seq`` names
the last sweep the DC finished.

Credit
------

The foot grants from its own credit count. At every edge it takes the free
count ``o_free`` of its buffer, which the buffer computes at each
``bx_stb`` and which counts every word the buffer has sampled. The word on
the foot at that strobe and the word loaded since are not yet counted, so
the credit is

  ``free_r - foot.word.valid - sent_r``

where ``sent_r`` is the valid bit of the foot word one edge earlier. The bus
is enabled while the credit is at least 1. Every word the bus grants is
therefore counted against a place that is free or will be freed, and the
buffer never overflows.

In TRIG the marker of a sweep needs no place of its own. A sweep starts in
the matrix in a broadcast loaded at a strobe after the last marker was
written, and the foot takes the free count of that strobe at the same edge,
so the count used for the first grant of a sweep already holds the marker.
A marker that finds the buffer full waits until an item leaves.

Timing
------

The regions request in the crossing of the registered broadcast that
enables them, so a core's ``o_req`` follows ``bcast_r`` through the core
without a register. In TRIG the longest path of a DC therefore runs from
``bcast_r`` at the root into a core, up the broadcast or the request line to
a high core row, through the take of its slice and down the bus word chain
to the foot. In STREAM the top values of the request lines also run back
down to every slice, so a path can turn at the top and come down to the
taker before the bus word chain. In both builds the path crosses every core
row at most once upwards and once downwards, and no register cuts it.

The nets of this path are long-haul column wires, 19.2 mm at 48 core rows.
The column requires of the chip integration that they are routed as listed
below, as the global wires of a column usually are. This is a requirement on
the physical implementation, not a timing exception. The layout of erc_core
does not route these nets across the core, so the requirement must be
carried into the floorplan and the routing of the chip.

=================  ==========================================================
Item               Requirement
=================  ==========================================================
Nets               every DC bus net that crosses a core row (broadcast, bus
                   enable, request lines and their tops, bus word chain)
Layer              M7
Repeater           BUFx12f_ASAP7_75t_R next to each driver
Repeater spacing   200 um
=================  ==========================================================

``make synth-dcbus`` times a column of 48 core rows with this wiring at the
slow corner (WC) against the 25 ns crossing, the TRIG column by default and
the STREAM column with ``DCBUS_BUILD=stream``. It fails if any reported path
has negative slack. erc_matrix is synthesized with erc_core and erc_core_bus
as black boxes and flattened with the slice netlist, and each core position
holds a timing model that OpenSTA extracts from the erc_core netlist of the
same build. Every pin is placed at the middle of its core row, 400 um apart,
and the root and the feet one core row below row 0. Every net that crosses a
core row gets the platform's resistance and capacitance per um of the layer,
a repeater next to its driver and one more every 200 um. Each wire segment is
a pi model with the Elmore delay to its far end. Nets from a core to the feet
that touch no bus slice (status and readback) are left without wire and are
not reported. Clocks are ideal, and only setup at WC is timed.

The runs of the TRIG and STREAM columns with the required wiring and of
the TRIG column on two M5 wirings, which do not meet the requirement, are
given in :doc:`release` (section Synthesis). They were taken on release
1.0. The M5 wirings are timed with ``DCBUS_LAYER=M5`` and, for BUFx4,
``DCBUS_REPEATER=BUFx4_ASAP7_75t_R``, and the make target fails on both. A
hop is one core row crossed, and its figure is the mean over the leg. The
worst hop holds the core's arc from ``i_bcast`` to ``o_req`` and the take
of the slice, about 0.6 ns. The figures of these runs that the release
document does not list are given below.

=================  ==========================  ==========
TRIG wiring        Path, at WC                 Figure
=================  ==========================  ==========
M7, BUFx12f        worst hop down              364 ps
M5, BUFx12f        worst hop up                295 ps
M5, BUFx12f        worst hop down              979 ps
M5, BUFx12f        chain into a grant, slack   +9,584 ps
M5, BUFx12f        broadcast to a core, slack  +6,809 ps
M5, BUFx4          worst hop down              589 ps
=================  ==========================  ==========

With the required wiring both chains meet the crossing with 6.2 % (TRIG) and
5.2 % (STREAM) of it to spare. The margin is thin. It rests on the Elmore
delay of pi segments, on the timing model of erc_core, on ideal clocks and
on pins at the middle of each core row, and none of these has been compared
with a routed and extracted column. The worst STREAM path into the foot has
the same shape as the TRIG one, a request of row 0 up the request lines, the
take of row 47 and the bus word chain, and is 260 ps longer. Its worst grant
lands at row 0, after the top of the request lines has come back down the
column. The required wiring places 25,816 repeaters in a TRIG column and
26,568 in a STREAM column, about 7,000 um2 of cells, and the track demand on
M7 has not been checked.

On M5 the TRIG chain misses the crossing with either repeater, and with
BUFx4 the broadcast alone takes 24.2 ns to reach row 47. If the integration
cannot meet the wiring requirement, a register in the chain every 16 core
rows, with the broadcast delayed to match, would bound the path to a third
of the column. It changes the grant bound of section 2.2 and the credit of
section 2.4.

Status chain
============

Each DC sums the ``core_st_t`` counts of its slices and finds its lowest
flagged region. The column is cut into three segments of about N_CROW / 3
core rows. The stages are listed below, with edge E the edge that samples a
leading edge.

=======  ==============================================================
Edge     Register
=======  ==============================================================
E + 1    region counts summed per slice in the core, pool counts
E + 2    core ``o_st`` per slice
E + 3    sum and lowest flag of each segment
E + 4    upper two segments joined, bottom segment delayed
E + 5    whole column
E + 6    foot ``status``, with the timestamp T(E)
=======  ==============================================================

The status word of the crossing sampled at edge E is therefore at the foot
for one clk_bx cycle after edge E + STATUS_LAT, where STATUS_LAT is 6. Counts
caused by the broadcast (alias, purge, flush) travel the same chain from the
cycle in which the core reports them. The flag fields give the region row of
the lowest region with a hot or stuck flag, and its kind, and they follow
the flags with the same delay. In STREAM ``drop_alias`` carries age drops and
``drop_purge`` storm drops.

Configuration path
==================

``pcfg_r`` of a column is fanned out to every core of that column, and each
core decodes its own addresses from its position ports ``i_ccol`` and
``i_crow``, so every core of a matrix is the same module. When the edge
register takes a read at edge k, the addressed core registers the answer at
edge k + 1, the foot at edge k + 2 and the matrix root at edge k + 3. A read
addresses one DC, so the root joins the feet with an OR and asserts that at
most one of them answers, and ``o_pcfg_rsp`` is valid for the clk_bx cycle
after edge k + 3. erc_cfg samples that one register, so the readback crosses
into clk_per flop to flop. If more than one core row of a DC answers, the
lowest one is passed.

End-of-column buffer
====================

Every double column has one erc_eoc, which buffers the words of that column.
In TRIG it is ``erc_eoc_trig``, which adds sweep markers, and in STREAM
``erc_eoc_fifo``, a plain FIFO. Both keep their items in ``erc_eoc_buf``, a
RAM behind erc_ram_1r1w with a two-entry output stage, and both give one
item per clk_per cycle while ``i_ready`` is high. erc_eoc also holds the
fine-time decoder of the DC.

Ports
-----

The ports of erc_eoc are listed below.

==============  ===  ======================  ===========================================
Port            Dir  Type                    Meaning
==============  ===  ======================  ===========================================
i_clk           in   logic                   clk_per
i_rst_n         in   logic                   periphery reset
i_bx_stb        in   logic                   crossing strobe
i_bx_count      in   [BX_W-1:0]              crossing count (STREAM)
i_foot          in   dc_foot_t               foot of the DC, read at i_bx_stb
i_sweep         in   sweep_desc_t            sweep descriptor, start is a pulse (TRIG)
i_col_limit     in   [DC_CNT_W-1:0]          column limit in pixel hits per tag (TRIG)
i_cnt_clear     in   logic                   not used
o_free          out  [EOC_FREE_W-1:0]        free places, changes after i_bx_stb
o_done_seq      out  [SEQ_W-1:0]             sequence of the last marker written (TRIG)
o_item          out  eoc_item_t              word or marker (TRIG)
o_str_item      out  str_item_t              word with its crossing count (STREAM)
o_valid         out  logic                   the item is valid
i_ready         in   logic                   the item is taken
o_ovf           out  logic                   pulse per word lost to a full FIFO (STREAM)
==============  ===  ======================  ===========================================

Outputs of the other build are 0. The parameters STREAM, DEPTH (EOC_DEPTH,
16) and FT_BITS (FT_MAX, 3) select the build, the buffer size and the
fine-time bits kept per pixel.

Words and markers
-----------------

In TRIG the foot word and ``done_seq`` are sampled in the ``i_bx_stb`` cycle.
A sampled word is checked against the column limit in the next cycle and
written to the buffer in the cycle after, tagged with the sequence of the
current sweep. The buffer holds EOC_DEPTH (16) items.

A sweep ends when the sampled ``done_seq`` equals the sequence of the current
sweep. The buffer then writes a marker with that sequence, the pixel hits of
the sweep that were counted and not stored, and the column overflow flag of
the tag. If the buffer is full, the marker waits and is written as soon as an
item leaves. ``o_done_seq`` takes the marker's sequence when the marker is
written.

Column limit and drain
----------------------

The buffer keeps one pixel-hit count for the tag in progress, because the
sweeps of a tag are consecutive. A sweep with ``first`` set clears the count
and the overflow flag. A word is stored only if the count plus its hits does
not exceed ``i_col_limit``. The first word that would exceed it sets the
overflow flag, and from then on every word of the tag is counted and not
stored, and every marker of the tag carries ``col_ovf``. In a drain sweep
every word is counted and none is stored.

STREAM FIFO
-----------

In STREAM the foot word is sampled with ``i_bx_count`` in the ``i_bx_stb``
cycle and written in the next cycle as a ``str_item_t``. Its crossing is

  ``bx = C - ((C - ts) mod 512)``

where C is the sampled count, whose low 9 bits are the matrix timestamp of
the crossing in progress. No entry is read later than STR_AGE_MAX (384)
crossings after its hit, and the foot adds one crossing, so the age modulo
512 is the true age and the extension is exact, also across the wrap of the
count. A word that finds the FIFO full is lost and pulses ``o_ovf``, which
the credit prevents and an assertion checks.

Fine time
---------

The ``ft`` field of the foot word holds FT_MAX (3) bits per pixel, pixel p at
bits ``[3p+2:3p]``. Each is the Gray code of the pixel's fine-time bin, with
the bits above FT_BITS at 0, and it is 0 for a pixel outside the hit map.
erc_eoc keeps the low FT_BITS bits of each code and converts them to a
binary bin with ``gray_to_bin`` of erc_pkg before the foot is sampled. The
items of both builds carry the bins in their ``ft`` field, in the same
places, and markers carry 0. The assertions ``a_ft_in_hitmap`` and
``a_ft_width`` check every valid foot word against these rules.

The buffer RAM and its output slots keep FT_BITS bits per pixel.
erc_eoc_buf packs the 12-bit field to 4 x FT_BITS bits on write and widens
it again on read, and ``a_ft_packed`` checks that the packing loses no bit
of a word written. The widths are listed below.

======  ============  ==========  ====================  ====================  =======
Build   Item          Item bits   RAM word              RAM at FT_BITS = 3    Storage
======  ============  ==========  ====================  ====================  =======
TRIG    eoc_item_t    64          52 + 4 x FT_BITS      16 x 64 = 1,024       flops
STREAM  str_item_t    56          44 + 4 x FT_BITS      16 x 56 = 896         flops
======  ============  ==========  ====================  ====================  =======

Both arrays stay below the 4,096 bits above which erc_ram_1r1w maps an array
onto a register file macro, so they remain flops at every FT_BITS. The
sample registers keep the other bits of the field at 0, which synthesis
removes, so FT_BITS = 0 adds no flop to the unit.

Free count
----------

``o_free`` changes only at the clk_per edge that ends an ``i_bx_stb`` cycle.
It is EOC_DEPTH less the items held and the words sampled and not yet
written, and in TRIG less a waiting marker as well, and it is 0 when these
reach EOC_DEPTH.

Resets
======

A matrix reset clears the bus slices, the continuous-mode priority, the
status pipeline and the foot's credit registers. Every core column takes it
from its own leaf of the clk_bx reset tree, and the readback root register
from the tap (:doc:`microarchitecture`). Every leaf releases at the same
edge. While the reset lasts, the foot word is invalid, the status counts
are zero and ``done_seq`` changes only with a sweep or flush in the
broadcast (Done). The timestamp copy of each column is loaded from the seed
during the reset in both builds, so the STREAM extension stays exact.

A periphery reset empties the buffer, clears the column count, the overflow
flag and the sweep state, and holds ``o_free`` at 0, so the bus of the DC
stops granting. ``o_done_seq`` is 0 after the reset. The broadcast carries
``flush_all`` and ``sw_seq`` = 0 during the reset, so the feet report
sequence 0 as well, whether the matrix is in reset or not, and the first
sweep after the reset must be numbered 1.

Verification
============

The checks below were run with Verilator 5.052 and SymbiYosys. Every
simulation starts from random register values and runs with assertions on.

=======================  ===========================================================
Check                    Content
=======================  ===========================================================
unit-eoc                 erc_eoc alone. TRIG: 400 sweeps per seed against a model
                         of the rules above, with random words, drain, column
                         limits, heavy back-pressure and a periphery reset in
                         mid-traffic with a sweep start in the first cycle after it
                         (4 seeds), and a fill test in which the output stalls and
                         the foot, modelled with the credit rule, fills the buffer
                         to 16 items while the free count is checked at every
                         strobe (2 seeds). STREAM: 3,000 words per seed with ages
                         1 to 385 crossings, the count wrapping, output phases from
                         free to stopped, the FIFO full under the credit and every
                         item compared (3 seeds). Every word carries random
                         fine-time bins on the pixels of its hit map, sent as Gray
                         codes, and every item must carry the bins. Copies with
                         FT_BITS of 0 and 1 (TRIG) and 0 and 2 (STREAM) take the
                         same words with the codes of the bins cut to their width.
                         They must keep step with the full copy in valid, free
                         count and done sequence, and give its items with the fine
                         time cut to their width
unit-dcol                one core column of four real cores (4 DCs, N_CROW = 4)
                         with the edge registers and their buffers, against a model
                         of the regions, the pool, bus order, round robin, status
                         counts, flags, readback and the buffers. It covers
                         spill-pool reads and region-full drops, stuck flags
                         cleared one by one, a fill phase with the output stopped
                         until the buffers hold 16 items, an overlap phase of tags
                         of window 8 at spacing 1 whose sweeps start in the
                         crossing in which the last one is seen done, a matrix
                         reset with leading edges in the first cycle after it, and
                         a periphery reset (5 seeds)
unit-dcol_stream         one STREAM core column of four cores (4 DCs, N_CROW = 4)
                         with continuous buses, FIFOs and a storm decision for
                         every crossing. Every word must match an entry of the
                         model in region row, hit map, ToT and 16-bit crossing,
                         with the count wrapping during the run. No word of a
                         storm crossing may leave, and every entry never read
                         must be counted by the status chain as an age or storm
                         drop. Output phases from free to stopped for longer than
                         STR_AGE_MAX fill the FIFOs and age entries out, and a
                         matrix reset falls in mid-traffic (5 seeds)
formal-dcol_bus          TRIG: grant bound, one grant per enabled cycle, lowest
                         core row first and foot contents, for two core rows of one
                         DC. Full proof by abc pdr
formal-dcol_bus_stream   continuous mode: a region granted within 4 * N_CROW
                         enabled cycles while requests come and go, one grant per
                         enabled cycle and foot contents, two core rows. Full proof
                         by abc pdr. The proof fails with a bound one lower
formal-dcol_eoc          for a watched sweep, stored hits plus the marker's dropped
                         count equal the hits sent, equal word counts when nothing
                         is dropped, one marker and no word after it, no overflow
                         under the credit rule. Buffer of 4, crossing of 4 cycles,
                         bounded to depth 28
formal-dcol_eoc_credit   the same harness with a buffer of 2, so that the buffer
                         fills within the bound. Bounded to depth 28. A credit that
                         forgets the word sent at the edge before fails it
formal-dcol_eoc_order    the same harness, buffer of 4: one marker and no word after
                         it, no overflow under the credit rule. Full proof by
                         k-induction over harness invariants. The task
                         formal-dcol_eoc_order_credit is the same with a buffer of 2
=======================  ===========================================================

The grant bounds are also checked in simulation by ``a_grant_bound`` and
``a_grant_bound_stream`` in erc_matrix, which unit-dcol and unit-dcol_stream
run, and the marker properties by
``a_marker_conserves`` and ``a_marker_last`` in the erc_eoc testbench. The
marker order and the overflow check are proved unbounded. The hit and word
counts of the marker are bounded at depth 28, which does not reach the
completeness threshold (:doc:`test_plan`). A full proof of them with abc pdr
did not finish within 25 minutes. With a buffer of 4 the buffer cannot fill
within depth 28, and a run to depth 44 did not finish within 25 minutes.

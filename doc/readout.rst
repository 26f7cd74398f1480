===================================
Electrum-ROC Double-Column Readout
===================================

.. sectnum::

Each double column (DC) of the matrix has one readout bus, one status chain,
one configuration path and one foot register, all in clk_bx and built by
erc_matrix. The foot feeds the DC's end-of-column buffer (erc_eoc), which runs
in clk_per. A DC is four regions wide in every core, so a DC of N_CROW core
rows holds 4 * N_CROW regions, numbered by region row
``4 * crow + row_in_core`` from the bottom of the matrix.

DC bus
======

The DC bus carries the hits of a double column from its cores to the foot.

Arbitration
-----------

Every core contributes one erc_core_bus slice per DC. A slice sees the
requests of its four regions and a request line from the slices below it. It
takes the bus when the bus is enabled, it has a request and no lower slice
has one, and it then grants one of its regions round robin, starting after
the region it granted last. The request line is passed upwards as the OR of
its input and the slice's own requests, and the granted word is passed down
to the foot, where it is registered. The whole path is combinational within
one clk_bx cycle, so one entry moves per crossing, and the words of a sweep
reach the foot in ascending core row.

The bus of DC d is enabled while ``i_eoc_room[d]`` is high and
``sw_abort`` is low. The regions request only while ``sw_en`` is set, and
they already request in the ``sw_start`` crossing, so the first grant of a
sweep can fall in that crossing.

The ports of erc_core_bus are listed below.

==============  ===  ======================  ===========================================
Port            Dir  Type                    Meaning
==============  ===  ======================  ===========================================
i_clk           in   logic                   clk_bx
i_rst_n         in   logic                   matrix reset
i_en            in   logic                   bus enable of the DC
i_req_below     in   logic                   a lower core row of the DC requests
o_req_below     out  logic                   request line to the core row above
i_req           in   logic [3:0]             requests of the slice's regions
i_word          in   logic [3:0][19:0]       {hitmap, tot} of each requesting region
o_gnt           out  logic [3:0]             grant, at most one
i_bus           in   bus_word_t              word from the core row above
o_bus           out  bus_word_t              word towards the foot
==============  ===  ======================  ===========================================

Grant bound
-----------

Let N be the number of regions of a DC that request in the ``sw_start``
crossing of a sweep. Each of them is granted within N crossings in which the
bus is enabled, counted from and including the ``sw_start`` crossing. When
the end-of-column buffer never asserts back-pressure, the bound is N clk_bx
cycles from the ``sw_start`` crossing, and the word reaches the foot at the
edge that ends the grant cycle. N is at most 4 * N_CROW, which is 192 for the
full chip. The bound holds because no region joins a sweep after its start
and every enabled cycle with a request carries exactly one grant.

Done
----

A DC has finished a sweep in the first crossing with ``sw_en`` set and no
request in the DC, or in a crossing with ``sw_abort`` or ``flush_all``. The
foot then takes ``sw_seq`` as ``done_seq`` at the edge that ends that
crossing. Because the last word was granted in an earlier crossing,
``done_seq`` changes at least one crossing after the last word of the sweep
appears at the foot. While the matrix is in reset, ``done_seq`` follows
``sw_seq`` at every edge, so every sweep is reported done with no data.

Status chain
============

Each DC sums the ``core_st_t`` counts of its slices and finds its lowest
flagged region. The column is cut into three segments of about N_CROW / 3
core rows. The stages are listed below, with edge E the edge that samples a
leading edge.

=======  ==============================================================
Edge     Register
=======  ==============================================================
E + 1    region counts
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
the flags with the same delay.

Configuration path
==================

``i_pcfg`` is fanned out to every core, and each core decodes its own
addresses. A read is answered by the addressed region in the cycle after the
request is sampled, and the foot registers the answer one cycle later, so
``cfg_rsp`` is valid for one clk_bx cycle two edges after the request is
sampled. If more than one core row of a DC answers, the lowest one is
passed.

End-of-column buffer
====================

Every double column has one erc_eoc, which buffers the words and markers
of that column for the event builder.

Ports
-----

The ports of erc_eoc are listed below.

==============  ===  ======================  ===========================================
Port            Dir  Type                    Meaning
==============  ===  ======================  ===========================================
i_clk           in   logic                   clk_per
i_rst_n         in   logic                   periphery reset
i_bx_stb        in   logic                   crossing strobe
i_foot          in   dc_foot_t               foot of the DC, read at i_bx_stb
i_sweep         in   sweep_desc_t            sweep descriptor, start is a pulse
i_col_limit     in   [DC_CNT_W-1:0]          column limit in pixel hits per tag
i_cnt_clear     in   logic                   not used
o_room          out  logic                   the bus of the DC may grant
o_done_seq      out  [SEQ_W-1:0]             sequence of the last marker written
o_item          out  eoc_item_t              word or marker
o_valid         out  logic                   o_item is valid
i_ready         in   logic                   o_item is taken
==============  ===  ======================  ===========================================

Words and markers
-----------------

The foot word and ``done_seq`` are sampled in the ``i_bx_stb`` cycle. A
sampled word is checked against the column limit in the next cycle and
written to the buffer in the cycle after, tagged with the sequence of the
current sweep. The buffer holds EOC_DEPTH (16) items in a RAM behind
erc_ram_1r1w and a two-entry output stage, and it gives one item per clk_per
cycle while ``i_ready`` is high.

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

Room
----

``o_room`` changes only at the clk_per edge that ends an ``i_bx_stb`` cycle.
It is high when the items held or in flight, plus a waiting marker, are at
most EOC_DEPTH - 3 (13). The three places cover the word on the foot while
``o_room`` is computed, the word granted at the next clk_bx edge with the old
value, and the marker of the sweep. A word that finds the buffer full is
counted as dropped, and an assertion checks that this never happens.

Resets
======

A matrix reset clears the bus slices, the status pipeline and the foot.
While it lasts, the foot word is invalid, the status counts are zero and
``done_seq`` follows ``sw_seq``.

A periphery reset empties the buffer, clears the column count, the overflow
flag and the sweep state, and holds ``o_room`` low, so the bus of the DC
stops granting. ``o_done_seq`` is 0 after the reset. The broadcast carries
``flush_all`` and ``sw_seq`` = 0 during the reset, so the feet report
sequence 0 as well, and the first sweep after the reset must be numbered 1.

Verification
============

The checks below were run with Verilator 5.052 and SymbiYosys. Every
simulation starts from random register values and runs with assertions on.

=================  ===========================================================
Check              Content
=================  ===========================================================
unit-eoc           erc_eoc alone, 400 sweeps per seed against a model of the
                   rules above: random words, drain, column limits, heavy
                   back-pressure, and a periphery reset in mid-traffic with a
                   sweep start in the first cycle after it (4 seeds)
unit-dcol          one core column of four real cores (4 DCs, N_CROW = 4)
                   with their buffers, against a model of the regions, the
                   pool, bus order, round robin, status counts, flags,
                   readback and the buffers. It covers spill-pool reads and
                   region-full drops, stuck flags cleared one by one, a
                   matrix reset with leading edges in the first cycle after
                   it, and a periphery reset (5 seeds)
formal-dcol_bus    grant bound, one grant per enabled cycle, lowest core row
                   first and foot contents, for two core rows of one DC.
                   Full proof by abc pdr
formal-dcol_eoc    for a watched sweep, stored hits plus the marker's dropped
                   count equal the hits sent, equal word counts when nothing
                   is dropped, one marker and no word after it. Buffer of 4,
                   crossing of 4 cycles, bounded to depth 28
=================  ===========================================================

The grant bound is also checked in simulation by ``a_grant_bound`` in
erc_matrix, and the marker properties by ``a_marker_conserves`` and
``a_marker_last`` in the erc_eoc testbench. A full proof of the buffer
properties with abc pdr did not finish within 25 minutes and is not claimed.

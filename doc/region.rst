===================================
Electrum-ROC Region, Pool and Core
===================================

.. sectnum::

An 8x8 core (erc_core) contains 16 regions (erc_region) of 2x2 pixels and one
spill pool (erc_pool) of 4 entries. Every region samples its four
discriminators on clk_bx, measures time over threshold and keeps each
crossing with hits in one entry of an 8-entry latency buffer until the
decision for that crossing arrives. Triggered entries answer sweeps on the DC
bus of the region. A group of hits that finds its region full is placed in
the pool, and a group that finds the pool full as well is dropped and
counted. All logic is in clk_bx and uses the synchronous matrix reset. Only
the TRIG variant of the region is built, and ``STREAM = 1`` stops elaboration
with an error.

Region r of a core is DC slice ``r / 4`` and region row ``r % 4``. Hit map
bit p is pixel (column ``2 * (r / 4) + p % 2``, row ``2 * (r % 4) + p / 2``)
of the core, and ToT field p is ``tot[4*p+3:4*p]``.

Pixels
======

The discriminator is registered at every clk_bx edge. The effective level of
a pixel is that sample with the configured mask and the auto-mask bit
applied, and every rule below uses the effective level. A leading edge is a
high level after a low one. Masking a pixel therefore ends a ToT in progress
as a falling edge would and stops new hits, while hits already stored are
read out as usual.

The ToT code is the number of consecutive crossings with a high level,
starting with the leading edge. It is written into the pixel's entry at the
first low level, or when it reaches 15 (``TOT_SAT``). A saturated pixel
gives no new leading edge until its level has been low. Each ToT field is
written only by its own pixel, and the bus word carries 0 in the field of
every pixel outside the hit map. A ToT write that arrives after its entry was
flushed and allocated again therefore lands in a field that is never read.
Because the latency is at least ``LATENCY_MIN`` (24) crossings, every ToT is
complete before its crossing is decided.

Latency buffer
==============

The entries of the latency buffer, their state changes and the rules that
the broadcast must follow are given below.

Entries
-------

All pixels of a region with a leading edge in the same crossing share one
entry, which stores the crossing's timestamp T(E) and the hit map. The
lowest free entry is allocated. The fields of an entry are listed below.
Timestamp, hit map and ToT sit in ``erc_cg_reg`` banks. State, read count
and served bit are reset flops.

===========  =====  ==============================================================
Field        Bits   Meaning
===========  =====  ==============================================================
key          9      timestamp while waiting, sweep key once triggered
map          4      hit map
tot          16     four ToT codes
state        2      FREE, WAIT or TRIG
nm1          3      reads still owed, minus one
served       1      granted in the current sweep
===========  =====  ==============================================================

A pool entry holds the same fields and the 4-bit index of its region.

State changes
-------------

The broadcast of a cycle acts at the next edge. For each entry the first
matching row of the table below applies. The conditions use the state
before the edge, so an entry allocated at an edge is not flushed or decided
at that edge.

=====================================================  ======================================
Condition                                              Result
=====================================================  ======================================
FREE and a leading-edge group is allocated here        WAIT, key := timestamp
not FREE and ``flush_all``                             FREE, hits counted as flushed
WAIT and ``flush_wait``                                FREE, hits counted as flushed
WAIT, ``dec_valid`` and key = ``dec_ts``, keep         TRIG, key := ``dec_key``,
                                                       nm1 := ``dec_nm1``, served := 0
same, keep, and a TRIG entry has key ``dec_key``       FREE, hits counted as aliased
same, no keep                                          FREE, not counted
TRIG and read (grant or purge), nm1 = 0                FREE
TRIG and read, nm1 > 0                                 nm1 := nm1 - 1
=====================================================  ======================================

A TRIG entry requests the bus when its key equals ``sw_key``, its served
bit is clear or ``sw_start`` is set, ``sw_en`` is set and neither
``sw_abort`` nor ``flush_all`` is set. ``o_req`` and ``o_word`` follow from
the state and the broadcast with no register, and ``i_gnt`` acts at the same
edge. A grant sets the served bit and takes one read. ``sw_start`` clears
every served bit of the region and the pool. A purge takes one read from
every TRIG entry with key ``sw_key`` whose served bit is clear or is cleared
by ``sw_start`` in the same cycle, counts its hits as purged and leaves the
served bit unchanged. Reads owed to later tags therefore stay with the
entry.

The alias check covers the TRIG entries of the region and the pool entries
of the region. Under a legal trigger table it never fires, because at most
512 keys are outstanding.

Rules for the broadcast
-----------------------

The region relies on two properties of the broadcast that erc_trig
guarantees.

* Every crossing is decided once at the latency in force, or its entries are
  flushed. A waiting entry that outlived 512 crossings would meet a new entry
  with the same timestamp in its region, and both would be kept under one
  key.
* A grant is given only to a region that requests, and a purge cycle carries
  ``sw_abort``, so a grant and a purge never meet on one entry.

Spill pool
==========

A region that has a leading-edge group and no free entry asks the pool. In
one crossing the k-th asking region in region order takes the k-th free pool
entry in entry order, and the remaining groups are dropped and counted as
full. Pool entries follow the state table of the region, and each one uses
the grant, the alias check and the rate counter of its own region. A region
requests when one of its own entries or one of its pool entries matches the
sweep. At most one entry of a region and its pool entries matches a key,
because a region has one entry per crossing. The ToT of a pooled hit comes
from the pixel of its region.

Rate counter and flags
======================

Each region has an 8-bit saturating rate counter. When an entry of the
region or one of its pool entries is decided, kept or not, the number of its
hits is added, unless ``dec_storm`` is set. At ``win_stb`` the counter
restarts from the addition of that cycle.

The hot flag is set when an addition takes the counter from below
``rate_thr`` to ``rate_thr`` or above, with ``rate_thr`` not 0. If
``automask_en`` is set, the pixels of the decided entry are auto-masked at
the same edge. Later additions in the same window mask no further pixels.

A pixel is stuck when its level is high at two consecutive ``win_stb``
cycles and high at every edge between. The region sets its stuck flag and,
if ``automask_en`` is set, the auto-mask bit of the pixel.

``flag_clr`` with the region's DC (``4 * CCOL + r / 4``) and region row
(``4 * CROW + r % 4``) clears both flags. A flag set in the same cycle stays
set. Auto-mask bits are cleared only by ``PCFG_CLR_AUTO``, and a set in the
same cycle wins.

Pixel configuration
===================

The core decodes ``pcfg_req_t``. A region is addressed when ``dc_all`` is set
or ``dc`` is one of the core's DCs, and ``row_all`` is set or ``row`` is one
of the core's region rows. The operations are listed below.

==============  ==============================================================
Operation       Action at the next edge
==============  ==============================================================
PCFG_WRITE      mask and injection enable of every addressed region := data
PCFG_CLR_AUTO   auto-mask bits of every addressed region := 0
PCFG_READ       the addressed region answers on ``o_pcfg_rsp`` of its slice
PCFG_NOP        none
==============  ==============================================================

A read ignores ``row_all``, so at most one region per slice answers. The
answer holds the configuration, auto-mask bits and flags from before the
edge and is valid for one cycle. The injection enables drive ``o_inj`` as
levels. Configuration, auto-mask bits and flags are reset to 0.

Counts
======

The counts of one cycle are registered in the regions and the pool and
summed per DC slice into ``o_st`` one edge later. Counts of leading edges
sampled at edge E are therefore on ``o_st`` between edges E + 2 and E + 3,
and counts caused by the broadcast one cycle after the edge that acted on
them. The table gives the largest value of each field per slice.

============  ====  ==========================================================
Field         Max   Counted
============  ====  ==========================================================
accepted      16    hits of groups placed in a region or the pool
drop_full     16    hits of groups that found region and pool full
drop_alias    16    hits of entries freed by the alias check
drop_purge    16    hits of entries read by a purge
drop_flush    144   hits of entries freed by ``flush_wait`` or ``flush_all``
============  ====  ==========================================================

Nothing is counted while the matrix reset is asserted.

Verification
============

The unit testbench (dv/unit/region) runs one core at CCOL = 1, CROW = 2
against a cycle model of the rules above and compares ``o_req``, ``o_word``,
``o_st``, ``o_pcfg_rsp``, ``o_inj``, the flags, masks and auto-mask bits in
every cycle. The broadcast comes from a testbench trigger table with serial
keys and at most 64 tags of up to 8 crossings. Each run ends with a drain in
which every owed sweep must run and every entry must become free. The runs
are listed below.

========  ===============================================================
Test      Stimulus
========  ===============================================================
basic     windows of 8 with spacing 1 and trigger bursts, n from 1 to 8
random    random windows, aborts, purges, storms, configuration, flags
full      six regions hit every crossing, pool and full drops
hold      sweeps held for 800 crossings, keys older than 512 crossings
purge     overlapping windows with frequent aborts and purges
flush     random flush_wait and flush_all, 20 crossings of periphery reset
guard     hot regions, stuck pixels, storm crossings, flag clear
cfg       frequent configuration writes, reads and auto-mask clears
reset     matrix reset in mid-traffic, a hit and a read right after it
========  ===============================================================

Two SymbiYosys proofs run one region with the pool, with the other regions
of the pool idle. Both are complete proofs, not bounded ones.

=============  ===========  ====================================================
Proof          Engine       Property
=============  ===========  ====================================================
region_reads   abc pdr      A chosen pixel hit is either counted as dropped, or
                            stays in its entry, is read at most once per sweep,
                            requests in every sweep of its key until granted,
                            and leaves only after its last read or through a
                            counted flush or alias. The broadcast is free apart
                            from grants, which go only to a requesting region.
region_keys    1-induction  No two TRIG entries of the region and its pool
                            entries share a key. Decisions follow the latency in
                            force, which changes only at a flush. The lemmas
                            that a waiting entry is 1 to L crossings old and
                            that no two waiting entries share a timestamp are
                            proved with it.
=============  ===========  ====================================================

The same rules run as assertions in the testbench: keys unique per region
and pool, at most one requesting and one decided entry per region, grants
only to requesting regions, one read per sweep for each entry and reads owed
equal to the stored count.

===================================
Electrum-ROC Region, Pool and Core
===================================

.. sectnum::

An 8x8 core (erc_core) contains 16 regions (erc_region) of 2x2 pixels. Every
region samples its four discriminators on clk_bx, measures time over
threshold and keeps each crossing with hits in one buffer entry. In the TRIG
build (``STREAM = 0``) the buffer is an 8-entry latency buffer that holds each
crossing until its trigger decision arrives, and triggered entries answer
sweeps on the DC bus of the region. A group of hits that finds its region
full is placed in the core's spill pool (erc_pool) of 4 entries, and a group
that finds the pool full as well is dropped and counted. In the STREAM build
(``STREAM = 1``) the buffer is a 4-entry output buffer whose entries request
the bus as soon as their hits are complete, and the core has no pool. The
state of one entry, its comparators and its timestamp and hit map banks are
in erc_entry, which the region and the pool instantiate once per entry. All
logic is in clk_bx and uses the synchronous matrix reset.

Region r of a core is DC slice ``r / 4`` and region row ``r % 4``. Hit map
bit p is pixel (column ``2 * (r / 4) + p % 2``, row ``2 * (r % 4) + p / 2``)
of the core, ToT field p is ``tot[4*p+3:4*p]`` and fine-time field p is
``ft[3*p+2:3*p]``.

Every module of the matrix takes the parameter FT_BITS (0 to 3, product 3),
the number of fine-time bits kept per pixel. Fine-time fields are always
FT_MAX (3) bits wide per pixel, and the bits from FT_BITS upwards are 0. At
FT_BITS = 0 the region, the pool and the core hold no fine-time flop.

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

Fine time
---------

The Gray code on ``i_ft`` is registered with the discriminator into a
sample register of FT_BITS bits per pixel. The register takes the code only
when the discriminator is sampled high after a low sample, and 0 at every
other edge. A live flop per region, cleared by the matrix reset and set at
every edge after it, also holds the register at 0 in the first sample after
a reset, because the discriminator register was cleared by the reset and
cannot tell a rising input from one that stayed high. The code kept with a
hit is therefore the one sampled at the edge at which the input rose, and it
is 0 for a pixel that was unmasked (configured mask or auto-mask) while its
input was high and for a hit in the first sample after a matrix reset.

When a group is allocated, the entry stores the sampled code of every pixel
of the hit map beside the map, and 0 for the other pixels. Pixels that join
one entry in the same crossing keep their own codes. A group that is
dropped stores nothing. The region passes the codes of its leading pixels to
the pool (``o_lead_ft``), which stores them with a pooled group. Codes are
written only at allocation, so they stay fixed for the life of the entry,
and they are raw Gray codes, decoded at the DC foot.

Latency buffer
==============

This section and the next apply to the TRIG build. The entries of the
latency buffer, their state changes and the rules that the broadcast must
follow are given below.

Entries
-------

All pixels of a region with a leading edge in the same crossing share one
entry, which stores the crossing's timestamp T(E), the hit map and the
fine-time codes. The lowest free entry is allocated. The fields of an entry
are listed below. Timestamp, hit map, fine time and ToT sit in
``erc_cg_reg`` banks, and the hit map and the codes share one bank, which is
written only at allocation. State, read count and served bit are reset
flops.

===========  ==========  =========================================================
Field        Bits        Meaning
===========  ==========  =========================================================
key          9           timestamp while waiting, sweep key once triggered
map          4           hit map
ft           4 FT_BITS   fine-time code of each pixel of the map, 0 outside it
tot          16          four ToT codes
state        2           FREE, WAIT or TRIG
nm1          3           reads still owed, minus one
served       1           granted in the current sweep
===========  ==========  =========================================================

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
  key. Because an entry allocated at the edge where ``flush_wait`` acts is
  not flushed, erc_trig sends ``flush_wait`` in two crossings in a row
  (:doc:`trigger`), and the second frees the crossing allocated at the
  first.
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
from the pixel of its region, and its fine-time codes come with the group
from ``o_lead_ft`` of the region.

STREAM output buffer
====================

A STREAM region has STR_ENTRIES (4) entries and no spill pool. Pixels, ToT,
masks, injection, the rate counter and the flags work as in TRIG. The
decision fields of ``bc_trig_t`` carry the storm decision of each crossing,
and the sweep fields, ``dec_keep``, ``dec_nm1``, ``dec_key`` and
``flush_wait`` are ignored.

Entries
-------

All pixels with a leading edge in the same crossing share one entry, and the
lowest free entry is allocated. A group that finds every entry busy is
dropped and counted as full. The fields of an entry are listed below.

===========  ==========  =========================================================
Field        Bits        Meaning
===========  ==========  =========================================================
ts           9           timestamp of the crossing
map          4           hit map
ft           4 FT_BITS   fine-time code of each pixel of the map, 0 outside it
tot          16          four ToT codes
state        2           FREE, WAIT or READY
===========  ==========  =========================================================

The age of an entry is ``(i_ts - ts) mod 512``. It is 1 in the cycle after
the allocation, because ``i_ts`` advances by one every crossing.

State changes
-------------

For each entry the first matching row of the table below applies at the
edge, with the conditions taken before the edge as in TRIG.

=====================================================  ======================================
Condition                                              Result
=====================================================  ======================================
FREE and a leading-edge group is allocated here        WAIT, ts := timestamp
not FREE and ``flush_all``                             FREE, hits counted as flushed
not FREE and age = STR_AGE_MAX                         FREE, hits counted as age drops
WAIT, ``dec_valid``, ts = ``dec_ts``, ``dec_storm``    FREE, hits counted as storm drops
WAIT, ``dec_valid``, ts = ``dec_ts``, no storm         READY
READY, shown on the bus and granted                    FREE
=====================================================  ======================================

Requests
--------

A READY entry requests when no pixel of its hit map still runs a ToT for it,
its age is below STR_AGE_MAX and ``flush_all`` is clear. ``o_req`` is set
when any entry requests, and ``o_word`` shows the oldest requesting entry,
which is the one allocated first. ``i_gnt`` frees that entry at the same
edge. Requests need no sweep, and ``o_req`` and ``o_word`` follow from the
state with no register, as in TRIG. An entry therefore leaves the region at
an age of STR_AGE_MAX - 1 (383) crossings at the most, which lets the DC foot
extend its 9-bit timestamp exactly.

Decision timing
---------------

The storm decision of crossing T must reach the region in a cycle in which
the entry of T is 1 to STR_AGE_MAX - 2 (382) crossings old. A decision that
comes later leaves the entry no cycle in which to request, and one that never
comes, for example because the periphery was in reset when the crossing was
summed, leaves the entry to the age limit. In both cases the hits are counted
as age drops and nothing else is disturbed, because timestamps of live
entries are unique.

In the STREAM build the lag is fixed. The counts of crossing T reach the
DC foot status word STATUS_LAT (6) crossings after the sample, the guard
reports the storm bit of T SUM_LVL + 3 clk_per cycles after it samples the
status (within two crossings for 200 double columns), and the decision then
passes the broadcast register and the matrix edge register (EDGE_PIPE). The
lag is therefore about 10 crossings, which leaves more than 370 crossings of
margin. This lag has not been measured. An entry with a long ToT becomes
READY before its ToT ends and requests from the cycle after its last ToT
write, 15 crossings after its timestamp at the latest.

Bus word
========

The word port of the region and the core is laid out as below in both
builds.

========  =====  ==============================================================
Bits      Field  Value
========  =====  ==============================================================
40:32     ts     entry timestamp in STREAM, 0 in TRIG
31:28     map    hit map
27:12     tot    ToT field p in ``tot[4*p+3:4*p]``, 0 outside the hit map
11:0      ft     raw fine-time code p in ``ft[3*p+2:3*p]``, 0 outside the hit
                 map and in the bits from FT_BITS upwards
========  =====  ==============================================================

The pool word has no timestamp field and holds bits 31:0, so the core joins
the region and pool words with an OR. The DC bus carries the fields to
``bus_word_t`` at the foot unchanged.

Rate counter and flags
======================

Each region has an 8-bit saturating rate counter. When an entry of the
region or one of its pool entries is decided, kept or not, the number of its
hits is added, unless ``dec_storm`` is set. In STREAM the decided entry is the
waiting entry that matches ``dec_ts``, so storm crossings are left out as in
TRIG. At ``win_stb`` the counter
restarts from the addition of that cycle.

The hot flag is set when an addition takes the counter from below
``rate_thr`` to ``rate_thr`` or above, with ``rate_thr`` not 0. If
``automask_en`` is set, the pixels of the decided entry are auto-masked at
the same edge. Later additions in the same window mask no further pixels.

A pixel is stuck when its level is high at two consecutive ``win_stb``
cycles and high at every edge between, and the second ``win_stb`` comes
without ``win_restart``. The region sets its stuck flag and, if
``automask_en`` is set, the auto-mask bit of the pixel. A ``win_stb`` with
``win_restart`` restarts the counter and starts a stuck check for every
pixel high at it, but flags no pixel, so a stuck flag always spans a whole
window of at least GUARD_WINDOW crossings (:doc:`guard`).

While GUARD_WINDOW is 0 the region sees ``rate_thr`` 0 and no ``win_stb``
(:doc:`guard`), so it sets neither flag while its counter goes on adding.
The ``win_stb`` after a write from 0 carries ``win_restart``.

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

The regions give the counts of one cycle unregistered. The core sums them per
DC slice and registers the sum, the pool registers its own counts, and both
are added into ``o_st`` one edge later. Counts of leading edges
sampled at edge E are therefore on ``o_st`` between edges E + 2 and E + 3,
and counts caused by the broadcast one cycle after the edge that acted on
them. The table gives what each field counts in both builds and its largest
value per slice.

============  ====  ==========================================  ================================
Field         Max   TRIG                                        STREAM
============  ====  ==========================================  ================================
accepted      16    hits of groups placed in a region or pool   hits of groups placed
drop_full     16    hits of groups that found region and pool   hits of groups that found the
                    full                                        region full
drop_alias    16    hits of entries freed by the alias check    hits of entries at the age limit
drop_purge    16    hits of entries read by a purge             hits of storm crossings
drop_flush    144   hits freed by ``flush_wait`` or             hits freed by ``flush_all``
                    ``flush_all``                               (64 at the most)
============  ====  ==========================================  ================================

Nothing is counted while the matrix reset is asserted.

Area
====

``make synth-region`` synthesizes erc_region alone in both builds with the
flow's front end, ``ERC_ASAP7_CG`` defined, the flow's flop mapping and ABC
speed script at the 25 ns clk_bx period, and the ASAP7 RVT slow-corner
libraries, before placement. Every cell is placed in a function group by the
source line that it came from (syn/erc_region.tcl), and a cell without a line
of its own, such as a package function or an optimizer constant, joins the
group that it drives. Each group is then mapped as a module of its own.
Because ABC cannot optimize across the group boundaries, the sum of the
groups differs from the region mapped as one module, which is given as well
and is the region's figure. Small changes of the netlist move that figure by
up to about ten percent. ``make synth`` maps each of the 16 regions of a core as a
module of its own, so its region figures spread around this one.

The table gives the TRIG region by function before and after the reductions
described below, on the trees of commits 622496f and 69cc5a8.

=============================================  ============  ============  =====  ====
Function, TRIG                                 Cells before  Cells after   Flops  ICG
=============================================  ============  ============  =====  ====
Entry storage: flops, ICG cells, write muxes   448           376           232    48
Timestamp compare and age                      361           273           0      0
Sweep, state and key logic                     459           470           48     0
Sampling, edges and ToT counters               309           310           44     0
Drop and hit counts (``o_cnt_*``)              303           257           0      0
Configuration, flags, rate counter             295           262           22     0
Bus word mux and request                       122           122           0      0
Sum of the groups                              2,297         2,070         346    48
Region mapped as one module                    2,623         2,091         346    48
=============================================  ============  ============  =====  ====

The count group held 18 flops before, so the region had 364. The STREAM
region is 1,215 cells mapped as one module (192 flops, 24 ICG cells), 1,223
before. The run time and memory of ``make synth-region`` are given in
:doc:`release` (section Synthesis).

The reductions change no behaviour of this document at the ports of
erc_core.

* The compare operand of an entry (``dec_ts`` while waiting, ``dec_key`` once
  triggered) and the write data of its key bank are AND-OR terms of one-hot
  selects instead of muxes, because a free entry never uses the compare and
  allocation and keep never meet on one entry.
* The hot flag is found from one 9-bit subtraction (``rate_thr`` less the
  count) and a 3-bit compare with the addition, instead of two 8-bit compares.
* The flushed hits are counted with one 32-bit popcount.
* The counts leave the regions unregistered. The core sums them per DC slice
  and registers the sum (28 flops per slice), which replaces 18 flops in every
  region, so ``o_st`` keeps its timing.

The entries alone hold 280 flops (232 in the banks and 48 of state) and 48
ICG cells, and each entry holds two 9-bit comparators. The region is
therefore still about 2.3 times the specification's budget of about 330
flops and 900 cells per region. Further steps would change what a region
holds: ToT kept outside the entry (for example in the pool or at the DC
foot), fewer entries with a larger shared pool, or an alias check made once
per core against the outstanding keys of erc_trig. A copy of the region
without the alias check maps to 1,990 cells, so that check costs about 100.

Fine time
---------

``make synth-region`` takes the fine-time width from ``REGION_FT_BITS``
(default 3). Fine time adds the sample register (4 FT_BITS flops), the live
flop and 4 FT_BITS bits per entry in the bank it shares with the hit map,
so it adds no ICG cell. The table gives the region mapped as one module,
the rows at FT_BITS = 3 and 0 on the RTL of commit 80c87b0 and those
without fine time on release 1.0.

=================================  ======  =====  ====  ========
Region                             Cells   Flops  ICG   Area um2
=================================  ======  =====  ====  ========
TRIG, FT_BITS = 3                  2,333   455    48    369.8
TRIG, FT_BITS = 0                  2,079   346    48    318.4
TRIG without fine time (1.0)       2,091   346    48    317.5
STREAM, FT_BITS = 3                1,428   253    24    220.0
STREAM, FT_BITS = 0                1,365   192    24    200.6
STREAM without fine time (1.0)     1,215   192    24    183.6
=================================  ======  =====  ====  ========

At FT_BITS = 3 fine time costs 109 flops in a TRIG region (12 in the sample
register, 1 live flop and 96 in the entries) and 61 in a STREAM region,
which takes the TRIG region to about 1.4 times the flop budget and 2.6 times
the cell budget of the specification. At FT_BITS = 0 the flops and ICG cells
are those of the region without fine time. Its mapped cell count differs
from the figure without fine time (by 12 in TRIG and 150 in STREAM),
although no fine-time logic is left, because ABC maps the same logic
differently when the names and the order of the netlist change.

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

The STREAM runs drive 16 STREAM regions directly, with the pixel mapping of a
core, and compare ``o_req``, ``o_word``, the counts of each region, the flags,
masks, auto-mask bits and injection enables in every cycle against a second
cycle model, written from the STREAM rules of this document. The storm
decision of each crossing comes a fixed lag after it, and the sweep and keep
fields carry random values. Grants go to requesting regions at random. Each
run ends with a drain in which every entry must become free. The runs are
listed below.

============  ===============================================================
Test          Stimulus
============  ===============================================================
stream_basic  lag 2 to 9, clusters, storms, two or more ready entries in a
              region, decisions before the end of a ToT
stream_hold   grants held for 600 crossings, 2 % of decisions lost, age
              drops of waiting and ready entries, full drops
stream_lag    lag 382, the largest that lets an entry request, which it does
              in one cycle before the age limit
stream_flush  random flush_all, 20 crossings of periphery reset, matrix
              resets, hot regions
stream_guard  hot regions, stuck pixels, storm crossings, flag clear
============  ===============================================================

Fine time is checked in every run. The testbench drives a new random code
on every pixel at every edge, so a code taken at any sample other than the
rising one shows in a word. Both models keep the sample register by the
rules of Fine time, and the ft field of every word is compared. Two more
TRIG cores, built with FT_BITS = 0 and 1, take the same inputs, and their
requests and words are compared with the model's words cut to their width.
The STREAM regions of region row rr are built with FT_BITS = 3 - rr. The
runs must reach the cases below, and a run that does not fails.

================================================  ====================
Case                                              Runs
================================================  ====================
stored codes other than 0                         every run
leading pixels of one crossing, different codes   basic, stream_basic
pool entry with a code other than 0               full
pixel unmasked while its input is high            cfg, stream_basic
hit in the first sample after a matrix reset      reset, stream_flush
================================================  ====================

In every run a quarter of the guard strobes carry ``win_restart``, and in
a quarter of the windows a second restart strobe comes 2 to 8 crossings
after a strobe, with a pixel raised just before that strobe. The
testbench strobes are not the guard's timing, which the guard testbench
and proof check. Every run must see an armed pixel high at a restart, one
high at a restart just after a strobe, and a pixel held across a restart
and flagged at the next strobe without ``win_restart``, and fails
otherwise.

Two SymbiYosys proofs run one region with the pool, with the other regions
of the pool idle, and a third runs one region with its pool ports and grant
free. All three are complete proofs, not bounded ones.

===============  ===========  ====================================================
Proof            Engine       Property
===============  ===========  ====================================================
region_reads     abc pdr      A chosen pixel hit is either counted as dropped, or
                              stays in its entry with the fine-time code of its
                              leading edge, is read at most once per sweep,
                              requests in every sweep of its key until granted,
                              and leaves only after its last read or through a
                              counted flush or alias. The word of a single
                              requesting entry shows the code. The broadcast is
                              free apart from grants, which go only to a
                              requesting region.
region_keys      1-induction  No two TRIG entries of the region and its pool
                              entries share a key. Decisions follow the latency in
                              force, which changes only at a flush. The lemmas
                              that a waiting entry is 1 to L crossings old and
                              that no two waiting entries share a timestamp are
                              proved with it.
region_contract  1-induction  The request, word and count outputs follow the port
                              rules that the core hit proof assumes of every
                              region, whatever the pool and the grant do, and at
                              most one entry requests. The word holds codes only
                              inside its hit map, and codes go to the pool only
                              for leading pixels.
===============  ===========  ====================================================

The same rules run as assertions in the testbench: keys unique per region
and pool, at most one requesting and one decided entry per region, grants
only to requesting regions, one read per sweep for each entry and reads owed
equal to the stored count. Region and pool assert that an allocated entry
holds the codes of its allocation, that no code shows outside a hit map and
that no code uses the bits from FT_BITS upwards. The STREAM region asserts that live entries, and
so ready ones, have unique timestamps, that every live entry is 1 to
STR_AGE_MAX crossings old and every requesting one less than STR_AGE_MAX,
that a requesting entry has no ToT running, that occupancy rises by one entry
at most per cycle and a group is refused only with every entry live, that
one entry is shown and granted, and that every storm decision follows the
decision timing rule. The proofs cover the TRIG build only.

The TRIG model was written with the TRIG RTL, so it is not independent of it.
The STREAM model follows the rules of this document rather than the RTL, but
it was written by the designer of the STREAM RTL.

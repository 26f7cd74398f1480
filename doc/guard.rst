=========================
Electrum-ROC Guard
=========================

.. sectnum::

Design
======

erc_guard watches the matrix through the status words of the DC feet. Once
per crossing it sums the pixel hit counts of all double columns, updates the
chip counters, runs the storm detector and takes one flagged region from the
status chains. It drives the guard half of the matrix broadcast, reports the
storm and drop flags of every crossing to erc_trig, checks the crossing count
against the sync symbols, and queues error and status blocks for erc_link.
The guard runs in clk_per.

The ports are listed below.

==============  ===  ======================  ==================================================
Port            Dir  Type                    Meaning
==============  ===  ======================  ==================================================
i_clk           in   logic                   clk_per
i_rst_n         in   logic                   periphery reset, synchronous, active low
i_bx_stb        in   logic                   crossing strobe
i_bx_count      in   logic [BX_W-1:0]        crossing count
i_status        in   dc_status_t [N_DC-1:0]  status words of the DC feet (clk_bx registers)
i_cfg           in   cfg_t                   global registers
i_sync          in   bx_cmd_t                sync symbol with the count of its first nibble
i_bcr           in   bx_cmd_t                BCR symbol with the count of its first nibble
i_evq_ovf_err   in   logic                   a trigger found the event queue full (pulse)
i_cmd_slip      in   cmd_slip_t              slip report of the command decoder
i_cnt_clear     in   logic                   clear every counter (pulse)
o_bc            out  bc_guard_t              guard broadcast to the matrix
o_xflags        out  xflags_t                storm and drop flags of one crossing
o_ctrl          out  ctrl_blk_t              error or status block
o_ctrl_valid    out  logic                   block handshake
i_ctrl_ready    in   logic                   block handshake
o_stat          out  guard_stat_t            counters
==============  ===  ======================  ==================================================

The parameters are N_DC, the number of double columns, and CLR_HOLD, which
defaults to STATUS_LAT + 4 crossings.

Sums and counters
=================

The status words are sampled at the end of every ``bx_stb`` cycle into
clk_per flops with no logic in front of them. Five registered adder trees
then sum the accepted, drop_full, drop_alias, drop_purge and drop_flush
counts over the double columns. Each tree level is one add, so the sums of a
crossing are ready ceil(log2 N_DC) cycles after the sample (8 cycles for
200 double columns). A new crossing enters the trees every ten cycles, and
crossings overlap in the pipeline.

The counters in ``o_stat`` are listed below with their registers. Every
counter saturates at its full width. ``i_cnt_clear`` clears them all, and a
count that arrives in the cycle of the clear is kept.

===================  ======  =========================  ==========================================
Counter              Width   Register                   Increment
===================  ======  =========================  ==========================================
hits_accepted        32      REG_HITS_ACCEPTED          sum of accepted
drop_full            32      REG_DROP_FULL              sum of drop_full
drop_alias           32      REG_DROP_ALIAS             sum of drop_alias
drop_purge           32      REG_DROP_PURGE             sum of drop_purge
drop_flush           32      REG_DROP_FLUSH             sum of drop_flush
storms               16      REG_STORMS                 one per storm start
hot_regions          16      REG_HOT_REGIONS            one per region taken with kind HOT or BOTH
stuck_regions        16      REG_STUCK_REGIONS          one per region taken with kind STUCK or BOTH
budget_used          8       REG_BUDGET_USED            one per region taken
bcid_err             16      REG_BCID_ERR               one per sync with a wrong phase
errq_ovf             16      REG_ERRQ_OVF               one per block lost at the error queue
===================  ======  =========================  ==========================================

Storm detection
===============

The storm sum of a crossing is its accepted plus drop_full pixel hits. A
crossing whose storm sum reaches STORM_THR is a storm crossing and starts
a storm, or extends the storm in progress. After the last crossing at
or above the threshold, the next STORM_HOLDOFF crossings are storm crossings
too, and the storm ends at the first crossing after them that is below the
threshold. STORM_THR = 0 turns the detector off.

Each storm start increments ``storms`` and queues a STORM error block.

``o_xflags`` is valid for one cycle per sampled crossing, SUM_LVL + 3 cycles
after the sample, where SUM_LVL is ceil(log2 N_DC) and at least 1. It
carries the crossing's matrix timestamp, ``storm`` for a storm crossing and
``drop`` when the crossing's drop_full sum is not zero.

Recovery after a storm
----------------------

Let s be the last crossing whose storm sum reaches STORM_THR. Crossings after
s + STORM_HOLDOFF are no longer storm crossings, so an event whose window
starts after that crossing is neither flagged storm nor drained. The entries
that the storm left in the regions and pools are freed at the decisions of
their crossings, all by crossing s + LATENCY + 1, except those of triggered
storm crossings, which are freed when the drain sweeps of their tags read
them. An event whose window starts after s + max(LATENCY, STORM_HOLDOFF)
therefore carries neither the storm nor the hits_lost flag and holds every
pixel hit of its window, provided that fewer than eight triggered storm
crossings of any region wait for their drain sweeps and that the traffic
itself fills no region. A matrix reset clears the status pipeline, so the
sums of up to STATUS_LAT crossings before it are lost, and a storm whose
threshold crossings fall only there can end early and start again after the
reset.

Broadcast
=========

``o_bc`` is a register that changes only at the clk_per edge that ends a
``bx_stb`` cycle, so the matrix sees every value at exactly one clk_bx edge.
Its fields are set as listed below.

==============  ==============================================================
Field           Value for the next crossing
==============  ==============================================================
win_stb         1 in one crossing of every GUARD_WINDOW, 0 if GUARD_WINDOW is 0
win_restart     1 with the ``win_stb`` that starts the windows, otherwise 0
rate_thr        RATE_THR, 0 if GUARD_WINDOW is 0
automask_en     1 while budget_used is below AUTOMASK_BUDGET
flag_clr        1 for the region taken in the crossing before
flag_clr_dc     double column of that region, otherwise 0
flag_clr_row    region row of that region, otherwise 0
==============  ==============================================================

A ``win_stb`` without ``win_restart`` ends a window, which has then lasted
at least GUARD_WINDOW crossings, with GUARD_WINDOW as it is at that
``win_stb``. A write that shortens the window ends the running one at the
next crossing if it has already lasted that long.

GUARD_WINDOW = 0 turns the rate guard off, so no region sets a hot or stuck
flag (:doc:`region`). The first broadcast after a periphery reset, and the
first after GUARD_WINDOW is written from 0 to another value, carry
``win_stb`` and ``win_restart``, and the windows are counted from that
crossing. The region counters and stuck checks live in the matrix and
outlast both, so that strobe restarts them without ending a window. No hit
counted before then reaches a window, and no pixel is found stuck at it.

Flagged regions
===============

Each status word reports the lowest flagged region of its double column.
In every crossing the guard takes the flagged region of the lowest double
column that is not on hold, clears it through ``flag_clr`` in the next
crossing, counts it in ``hot_regions``, ``stuck_regions`` and
``budget_used``, and queues a HOT or STUCK error block with its address.

A region stays visible in the status chain until its clear has gone round
the matrix and back up the chain, which takes up to STATUS_LAT + 2
crossings. A double column is therefore on hold for CLR_HOLD crossings
after one of its regions is taken, and a region is counted once for each
time it is flagged. A shorter CLR_HOLD would count one region twice.

When ``budget_used`` reaches AUTOMASK_BUDGET, ``automask_en`` falls and one
BUDGET error block is queued. Regions flagged after that are still cleared,
counted and reported. Raising the budget or clearing the counters turns
auto-masking on again, and the next exhaustion queues another BUDGET block.
An AUTOMASK_BUDGET of 0 keeps auto-masking off and sends no BUDGET block.

BCID check
==========

The guard keeps the crossing count *b* of the last BCR. At the first sync
*s* after that BCR it records the phase (s - b) mod 128. At every later sync
it compares (s - b) mod 128 with the recorded phase, and a mismatch
increments ``bcid_err`` and queues a BCID error block with both phases. The
recorded phase is kept after a mismatch. Syncs before the first BCR after
reset are not checked.

Error and status blocks
=======================

The payload layouts of both block types are given in :doc:`link_format`.
Each source has one pending block. In every cycle the highest pending
source in the list below enters an 8-entry queue.

1. STORM
2. HOT or STUCK
3. BUDGET
4. BCID
5. CMD_SLIP
6. status
7. EVQ_OVF
8. ERRQ_OVF, while blocks have been lost and the queue has room

If the queue is full, the chosen block is dropped, ``errq_ovf`` is
incremented and the loss is added to the count of the next ERRQ_OVF block.
Event queue overflow pulses are merged, so one EVQ_OVF block reports every
pulse since the previous one. A status block is queued every STATUS_PERIOD
crossings and none is sent when STATUS_PERIOD is 0. A source is served in
the cycle it is chosen, whether its block is queued or dropped. The two
merging sources come last, so the other six wait at most five cycles even
when overflow pulses arrive in every cycle. Each of them fires at most once
per crossing, so a pending block is never overwritten.

Every ``i_cmd_slip.valid`` pulse makes a CMD_SLIP block pending with the
fields of the report. Slips are declared more than 120 crossings apart
(:doc:`command`), so a second slip always finds the first one's block
queued or counted as lost. A CMD_SLIP block that meets a full queue is
lost like any other, counted in ``errq_ovf`` and in the next ERRQ_OVF block,
and the events of its interval still carry their cmd_slip flags.

Reset
=====

During reset ``o_ctrl_valid``, ``o_xflags.valid`` and every field of
``o_bc`` are low, and the sync, BCR, slip and event queue inputs are
ignored. The
queue, the counters, the storm state, the holds and the recorded BCID phase
are cleared. Blocks waiting in the queue are lost. After reset the first
crossing is sampled at the next ``bx_stb``, and the BCID check waits for the
next BCR.

Verification
============

The unit testbench (dv/unit/guard) drives 20 double columns from a matrix
model that raises flagged regions at random and removes each one 1 to
STATUS_LAT + 2 crossings after its clear. A model written from this
document predicts every ``o_xflags`` value, every broadcast, every error
block and the counters. A run is about 3,100 crossings. Every run contains
storms, crossings one below and at the threshold, BCID slips, a stall of
the queue that loses blocks, a counter clear, a reset in mid-traffic and
slip reports with random fields 128 to 700 crossings apart, each expected as
a CMD_SLIP block. A run fails if it sees no slip report, no report with
the held bit and none without it, no BCID error, no
storm while the detector is on, no budget exhaustion while
AUTOMASK_BUDGET is not 0, or no restart of the windows after a reset and
after a write of GUARD_WINDOW from 0. The results of the seeds are listed below.

========  ==================================  ==================  ==================  ========
Seeds     Settings                            Restarts by reset   Restarts by write   Result
========  ==================================  ==================  ==================  ========
1 to 3    random                              2                   1                   pass
4         AUTOMASK_BUDGET = 3                 2                   1                   pass
5         AUTOMASK_BUDGET = 0                 2                   1                   pass
6         STORM_THR = 0                       2                   1                   pass
8         GUARD_WINDOW = 0 at the start       1                   1                   pass
========  ==================================  ==================  ==================  ========

The proof dv/formal/guard_errq.sby (k-induction, depth 16) shows for the
error queue that every storm, flag, budget, BCID, slip and status event is
pending, queued or counted as lost, that no pending block is overwritten
when each of these sources fires at most once in ten cycles and overflow
pulses arrive in any cycle, that the ERRQ_OVF blocks and the pending lost
count together equal the blocks dropped, and that the queue never holds
more than 8 blocks.

The proof dv/formal/guard_window.sby (k-induction, depth 8) shows for the
broadcast, with the crossing strobe and every configuration field free in
every cycle, that a ``win_stb`` without ``win_restart`` comes at least
GUARD_WINDOW crossings after the ``win_stb`` before it and at the first
crossing at which that many have passed, that the first crossing with
GUARD_WINDOW above 0 after a reset or after a crossing with GUARD_WINDOW 0
carries ``win_stb`` and ``win_restart`` and no other crossing carries
``win_restart``, and that a crossing with GUARD_WINDOW 0 broadcasts no strobe
and ``rate_thr`` 0. dv/formal/guard_window_reach.sby reaches a window ended
after a restart, a restart after the window was off and a window cut short by
a smaller GUARD_WINDOW.

The testbench does not reach the 32-bit saturation of the sums, and it
clears the counters only while the matrix is quiet.

==============================
Electrum-ROC Reference Model
==============================

.. sectnum::

The reference model predicts, at transaction level, what the TRIG build sends
for a given stimulus. It is written in Python with NumPy from the interface,
command, event format and lane format documents, and it reads no RTL. For
each top-level case it writes the stimulus that the testbench plays into
``erc_top`` and the expected decoded output that the testbench compares with
the lanes. The model lives in ``dv/model`` and the case descriptions in
``dv/tests/cases``.

Model
=====

The parts of the chip that the model follows, the parts it leaves out and
the assumptions it makes are given below.

What is modelled
----------------

The model works in crossings, numbered by clk_bx edge from the start of the
testbench. It builds the waveform of every pixel from the pulses of the
stimulus and from calibration injection, gates it with the pixel mask and the
matrix reset, and takes a hit at every rising edge with the ToT of its run,
saturating at 15. Adjacent or overlapping pulses of one pixel therefore make
one hit. Triggers are taken from the command stream in order, with the
crossing, window, label, BCID and trigger count of the interface document.
Spacing and capacity are checked as specified, and every trigger gives one
event. Each accepted event has one frame per window crossing holding every
stored hit of that crossing, in core order and then tree order, less the
entries that the column and hit limits hold back. Storms, drains, auto-masks,
region overflow and the command decoder are modelled as given in the next
section.

The modules of the model are listed below.

================  ==============================================================
Module            Contents
================  ==============================================================
``params``        geometry, widths and timing figures
``registers``     register addresses
``stimulus``      cluster shapes, ToT distribution, Poisson hits and triggers
``command``       [16,11,4] symbol code, CRC-16 frames, symbol slots and syncs,
                  and the decoder with its lock, frames and error counters
``trig``          pixel waveforms to hits, triggers to events and flags
``event``         event encoder, decoder and text form
``link``          block assignment, scrambler, gearbox and lane receiver
``gen``           case builders and the file writer
``targets``       bits per hit and link load on the 48-column slice
``test_model``    self-checks
================  ==============================================================

What is left out
----------------

The model has no clock-level timing inside the chip. It cannot tell when a
sweep reads a kept entry or when a tag is freed, so it keeps conservative
bounds instead. Where an outcome follows from the specification alone it is
predicted exactly, and where it depends on readout timing the event is
compared in conservation mode (:doc:`testbench`) and the drop counters are
checked by relations. Stimulus whose outcome can be neither is refused, and a
refused case stops the generator with the reason. The outcomes are listed
below.

=========================  =====================================================
Outcome                    Treatment
=========================  =====================================================
Spacing, capacity          Predicted. A trigger is rejected for capacity only
                           when 64 earlier tags are certainly still in flight,
                           and accepted only when fewer than 64 can be, and
                           refused otherwise.
Storm                      Predicted from the accepted plus dropped pixel hits
                           of each crossing, which are all the hits of the
                           crossing, by the guard's rule with STORM_THR and
                           STORM_HOLDOFF. An accepted event with a storm
                           crossing in its window carries the storm flag, has
                           no hits, and counts its stored hits as dropped. A
                           STORM error block is expected for every storm.
                           Storm flags come only from broadcast decisions, so
                           a crossing before a history-lost point whose
                           decision falls after it adds none.
Column and hit limits      Predicted from the entry order: core column, core
                           row and DC within a crossing, window crossings in
                           order. A stimulus with two entries in one DC slice
                           of a core where a limit acts is refused, because
                           their order is round robin.
Hot and stuck pixels       Predicted in the noisy_stuck, clear_hold, guard_off
                           and guard_restart cases. A hot pixel counts in the
                           window that a write of GUARD_WINDOW from 0 opens, and
                           every hit up to the one that reaches RATE_THR is
                           decided from POINT_MARGIN after the write's effect to
                           POINT_MARGIN before the window can end. Elsewhere no
                           region may reach RATE_THR within two guard windows,
                           with storm crossings and the hits decided while the
                           guard is off left out.
Region or pool overflow    Conservation. An entry is counted from its crossing
                           to its decision, and a kept one DRAIN crossings
                           longer. A crossing whose group finds more than 8
                           entries in its region is at risk, and an event
                           holding one may lose hits to hits_lost. Where more
                           regions of a core than the pool holds are certainly
                           full, the crossing certainly drops and the event
                           must carry hits_lost.
                           HITS_ACCEPTED plus DROP_FULL must equal the model's
                           hits, and DROP_FULL must cover every hit missing.
Timeout                    Conservation in the timeout case. Every accepted
                           event may lose hits to the timeout flag, TIMEOUTS
                           equals the events flagged, and DROP_PURGE equals the
                           hits they miss. Elsewhere EVB_TIMEOUT is set out of
                           reach.
Matrix reset               A kept entry that the reset may wipe before its
                           sweep, or a tag that may be in flight at it, is
                           refused, except in cases with ``reset_loss``, where
                           the event may lose hits to hist_lost. A pixel
                           configuration request sent while the pin is low
                           is applied by the regions at edge b + 6, and any
                           other request that may meet the reset is refused.
Periphery reset            Predicted. Hits sampled before the history-lost
                           point, edge e + 5 with e the edge at which the
                           reset ends, are freed, later ones are recorded,
                           and a window that starts before the point
                           carries hist_lost. A tag
                           accepted before the reset whose last window
                           crossing is decided two or more crossings after
                           the reset starts is never swept, and its event is
                           lost. Any other tag that may be in flight at the
                           reset is refused. DROP_FLUSH counts the freed hits
                           sampled from edge e - 4 on, and then every hit
                           that still waits at the flush of a later latency
                           or window write and lies before its history-lost
                           point. A hit whose crossing or decision meets the
                           uncertainty of that point is refused.
Event queue                Fewer than 128 events may be waiting at any trigger.
History lost               A trigger whose window starts near a matrix reset
                           end or a latency or window write, or whose event may be in
                           flight at that point, is refused. A tag whose sweep
                           bound ends after the latest point of a latency or
                           window write is certainly in flight at the flush.
Command errors             Predicted. The decoder of the command document runs
                           over the corrupted nibble stream and decides which
                           symbols act, the lock, the error counters and the
                           BCID check of the guard at every sync.
=========================  =====================================================

A pixel level that lasts a whole guard window may be flagged stuck at a
strobe that the model cannot place, so such a level is refused outside the
regions that a case expects to be flagged stuck (``expected_stuck``).
Touching or overlapping pulses of one pixel, injections included, form one
level, and the level is refused when it lasts at least the shortest of 4096
and every value above 0 written to GUARD_WINDOW. The edges at which
GUARD_WINDOW is certainly 0, and every periphery reset from POINT_MARGIN
after its first low edge to the edge after its end, cut a level into parts
that are measured alone. The first strobe after such a span carries
``win_restart`` and ends no window (:doc:`guard`), so a part that starts at
the end of a span needs a whole window after it to be flagged. gen_stream.py
applies the same rule with the spans of GUARD_WINDOW 0 alone, so a level
held across a periphery reset is measured whole there.

The decoder model keeps a suspect mark for the interval of the last good
sync. Every symbol at the lock alignment that counts in CMD_INVALID sets it,
an inexact sync at the slot included, and every good sync, move and loss
clears it. When the slot window is sync-like while the mark is set and a
command has acted in the interval, the model records a held report at the
nibble after the slot, with the ``first``, ``span`` and kinds that a move
at that slot would have. gen.py sends it as a CMD_SLIP block with bit 4 set
and marks the accepted events of the interval as it does for a move. A case
of either build that does not run the decoder model itself is run through it
once after it is built, and is refused when the model gives a slip report
there.

Fine time
---------

Every pulse of the stimulus gets a fine-time bin, drawn uniformly from 0 to
2\ :sup:`FT_BITS` - 1 by a generator of its own, seeded from the case seed
and the constant 0xF7. The hits, triggers and commands of a case therefore
stay those of the release 1.0 model. An injected pulse takes bin
(3 row + col) mod 2\ :sup:`FT_BITS`, with global pixel coordinates, and a
stimulus pulse that starts at the same edge as an injection gives its own
bin. A hit carries the bin of the pulse that starts at its first edge, if
the pixel input was low at the edge before and the matrix was sampling then.
A hit whose input was already high at the edge before (a pixel unmasked while
high, or joined pulses) carries bin 0, and so does a hit at edge b + 5, the
first sample after a matrix reset that ended at b.

erc_enc takes ft_en at the start item of each event, and the model cannot
know that cycle. The start item comes after the trigger's arrival, edge
x + LATENCY - 8 for window crossing x, and before the event has left, which
the model bounds by DRAIN crossings after the decision of the last window
crossing. A CTRL write has its effect at some edge from the last nibble of
its frame to REG_SETTLE crossings later. An event whose span from arrival to
that bound meets the effect interval of a write may take either mode, and
its expected lines are written with fine time and preceded by
``EITHER <mode>``, where mode is 1 when the write sets ft_en. Every other
event takes the mode in effect over its whole span. A case in which ft_en
may change twice within the span of one event is refused, and so is a case
that changes tot_drop while events are sent. A periphery reset counts as a
write of 0.

Event queue overflow is not modelled, and every case keeps the queue below
its depth. Status blocks are predicted only in the quiet tail of the
noisy_stuck case, where every one carries the final counts and their number
is left open. Every other case keeps STATUS_PERIOD at 0.

Assumptions
-----------

The figures that the model assumes and that no document gives are listed
below.

=================  =======  ====================================================
Name               Value    Meaning
=================  =======  ====================================================
DRAIN              500      crossings from the decision of a tag's last window
                            crossing until its event has left and its entries
                            are read (a case may set its own, ``drain``)
TRIG_CHECK_SLACK   8        crossings from a trigger nibble to the capacity check
KEEP_SLACK         8        crossings from a keep decision to the earliest flush
                            that still finds the entry kept
REG_SETTLE         8        crossings from the last nibble of a register frame
                            to its effect
POINT_MARGIN       8        uncertainty of a history-lost point or a flush
QUIET_MARGIN       16       pulse-free crossings around a reset or a mask change
COUNT_SETTLE       32       hit-free crossings before a read of HITS_ACCEPTED
RESET_LOST_SLACK   2        crossings from the start of a periphery reset to the
                            earliest last-window decision of a tag whose event
                            is taken as lost
=================  =======  ====================================================

The model ends a periphery reset at edge e, its last low edge or the seventh
edge after its first low edge, whichever is later, in both builds. The
power-up reset at edge 0 is taken to end at its last low edge. A periphery
reset that starts while an earlier one is held, or with fewer than two high
samples of the pin after an earlier one, is refused. A periphery reset that
meets a matrix reset takes its count from the matrix timestamp, at power-up
and later in a run, by the rules of the interface. A matrix reset whose
pin is last sampled low at edge b ignores the pixel inputs from its first
low edge to edge b + 4, and its history-lost point is taken to lie anywhere
from b + 1 to b + 4 + POINT_MARGIN. The case reset_bx_leaf places it
exactly, at b + 6, after the flush at the release has freed the entries of
edge b + 5. The interface document gives the counts of a periphery reset
for both builds.
In TRIG a hit sampled at an edge from e - 3 to e + 4 is counted in
HITS_ACCEPTED and in DROP_FLUSH, a hit sampled at edge e - 4 in DROP_FLUSH
alone, and an earlier one in neither.

The auto-mask bound uses the tightest of the reset value and every written
value of RATE_THR, and the longest GUARD_WINDOW above 0 that is written, or
the reset value 4096 when none is or a periphery reset restores it. The
guard is off while GUARD_WINDOW or RATE_THR is 0, so the hits decided while
either is certainly 0 are left out of the bound. A write of 0 holds from
REG_SETTLE after its last nibble to the last nibble of the next write of that
register, or to the start of a periphery reset. The decision of crossing c
is taken to lie within POINT_MARGIN of c + LATENCY, for every LATENCY that
may be in effect. Storms and limits use the written STORM_THR, STORM_HOLDOFF,
HIT_LIMIT and COL_LIMIT. A case that writes one of them twice gets the
tightest value and is refused if that value acts.

The BCID follows the interface rule in edges, so a matrix reset does not
change the BCID of a crossing. A periphery reset loses the BCR history, so
until the next BCR the BCID is the crossing count of the interface document
modulo 4096, with the count taken from the reset edges. A crossing from
before the reset is counted back from the first edge after it that has a
count.

Stimulus
========

The stimulus of a case consists of pixel hits and commands, both written by
the model.

Pixel hits
----------

Clusters arrive as a Poisson process in every crossing. At 3 GHz/cm2 a pixel
sees 1.875e-3 hits per crossing, so the cluster rate of the matrix is the
number of pixels times 1.875e-3 divided by the mean cluster size. A case may
scale this rate. Every cluster lies wholly inside the matrix at a uniform
random offset. The shapes and their mix are given below, with a mean of
exactly 4 pixels.

=======  =======  ======  ===========  ==========================
Shape    Columns  Rows    Probability  Kind
=======  =======  ======  ===========  ==========================
2x2      2        2       0.500        compact
1x4      1        4       0.250        column-elongated
2x3      2        3       0.125        column-elongated
1x2      1        2       0.125        small
=======  =======  ======  ===========  ==========================

Each pixel of a cluster gets its own pulse length in crossings. With
probability 0.95 it is drawn from 1 to 14 with weight k exp(-k/4), which
peaks at 4, and otherwise from 15 to 20, which saturates the ToT.

Commands
--------

The command stream starts at edge 16, after both resets have been held for
edges 0 to 7. Symbol slot i holds its four nibbles at edges 16 + 4i to
16 + 4i + 3, every 32nd slot holds SYNC and free slots hold IDLE. The first
command is sent after three syncs, so the decoder has locked even if it
missed the first one. A trigger for crossing x is placed in the slot and bit
whose nibble edge is x + LATENCY - 8, and triggers of one slot share a
symbol. Random triggers whose slot holds a sync or another command are left
out. Trigger IDs count up modulo 64 per trigger symbol. After the last command
the stream runs up to a sync slot, where a K record hands it to the player.
The player then sends SYNC in every 32nd slot and IDLE between until the run
ends, so the decoder keeps its lock and no case ends with a loss of its own
making.

Every case starts with the same preamble. It locks the decoder, sends a BCR
and writes the registers listed in the case file. A write sends the value
as the case gives it, and the model takes the value that the register
stores from it (registers document), so the cases check the chip's limits
and the width of CTRL. Hits and triggered
crossings begin after the history-lost point of the last latency or window
write. The nominal case repeats BCR every 3,564 crossings.

Cases
=====

The cases are listed below. All use N_CCOL = 2, N_CROW = 2 and TAG_BITS = 6,
and every one can be generated with another seed through ``--seed``.

=================  =============================================================
Case               Contents
=================  =============================================================
nominal            Poisson clusters at 3 GHz/cm2, 1 MHz Poisson
                   triggers, window 1, latency 500, BCR every 3,564 crossings,
                   counters read at the end
overlap            windows 2 to 8 at latency 120. Per window, W + 1 triggers in
                   consecutive crossings and one more sharing the last crossing
                   of the previous, over dense clusters, so shared hits appear
                   in up to W events
spacing_capacity   SPACING 4 with ten triggers 1 to 4 crossings apart, then window 8
                   and 70 triggers in consecutive crossings, whose first eight
                   crossings fill every region of DC 0. The last 6 are rejected
                   for capacity
reset_bx           window 8, latency 200, a 2-crossing matrix reset in
                   mid-traffic, a trigger in flight across it, a trigger after
                   it for a crossing before it, and a pulse in the first cycle
                   after it, which is ignored
reset_per          a 20-crossing periphery reset in Poisson traffic that runs
                   through it, clusters from 60 crossings before it to 8
                   after it, a pulse held through it and one that starts in
                   it, a trigger symbol in the first cycle after it (which
                   does not act), relock, window-1 triggers for every
                   cluster and Poisson triggers up to the first BCR, a read
                   of LATENCY at its reset value, and no write of LATENCY or
                   WINDOW, which would flush the hits that wait
reset_per_groups   reset_per with seed 2 at the full hit rate, played on erc_top
                   built with end-of-column groups of 3
reset_per_windows  two 20-crossing periphery resets in Poisson traffic, with
                   WINDOW 8 before the first and 4 before the second. Before
                   each reset its Poisson events leave, and two tags are
                   accepted whose last window crossings are decided after it
                   starts. After the relock WINDOW is written first, then
                   triggers follow for crossings from W + 1 before the reset
                   to 8 after the edge e at which it ends and for crossing
                   e + 516, one timestamp period after e + 4, with clusters
                   from 12 before the reset to e + 9. The counters are read
                   once every event after the reset has left
reset_per_flush    reset_per_windows with window 1 and seed 3, so that no
                   write follows the reset
reset_per_counts   reset_per_flush without the trigger for crossing e + 516
reset_bx_wrap      matrix resets of 2 and 4 edges at window 1, a hit in every
                   crossing from 3 before the last low edge b to b + 40, none
                   triggered, and a trigger for every crossing 512 later
reset_bx_leaf      a 64-edge matrix reset in traffic at window 2, exact at the
                   release, with the hits of b + 5 freed by its flush and the
                   history-lost point at b + 6, a PIXCFG mask write sent while
                   the pin is low and applied at b + 6, a read of PIXCFG whose
                   frame starts at b + 5, one-edge pulses on b + 2 to b + 4,
                   clusters on b + 5 to b + 7, the masked pixel and its
                   neighbour on b + 7, and triggers for b + 1 to b + 7
reset_bx_idle      latency 60 and window 1 with ft_en set, and matrix resets of
                   10, 3, 10 and 64 edges, each once every event has left. After
                   the first, second and fourth, the first triggered crossing
                   (b + 20, b + 6 and b + 12) holds hits in one, two and eight
                   DCs and the next one other hits. After the third, triggers
                   for crossings from 36 before it to b + 7 over hits before
                   it, one-edge pulses on b + 2 to b + 4 and clusters on b + 5
                   to b + 7. Poisson traffic between the resets
reset_bx_idle_ft0  reset_bx_idle on erc_top built with FT_BITS = 0
reset_both         latency 60 and window 1 with ft_en set, and five resets of
                   both pins, each after exactly one sweep since the last
                   periphery reset (the power-up reset, the previous round or
                   a periphery reset alone). The matrix pin is last low at
                   b = e, e + 13, e + 52, e - 18 and e - 1. After the relock
                   a read of LATENCY and BCR, and one or two triggers at the
                   reset registers for crossings before that BCR, with hits
                   in every DC or in both core columns. Then a window-8 tag at
                   EVB_TIMEOUT 1 decided eight crossings into a 200-edge
                   matrix reset alone, and a trigger after it. Background
                   hits between the rounds and counters before each reset
flush_wrap         WINDOW 4, LATENCY 300 and WINDOW 1 written in turn, a hit
                   in every crossing from 16 before each frame's last nibble
                   to 31 after it, none triggered, and a trigger for every
                   crossing 512 later. DRAIN is 1,200 here, because a burst of 48 window-4
                   triggers takes longer than 500 crossings to sweep
regs               chip ID, write and read of seven registers, out-of-range
                   values and their limits, writes to CHIP_ID and VERSION,
                   an unlisted address, the lock bit, the sorter counters,
                   SEU_CORR and BCID_DERR at 0, a read in the frame
                   after a write, a frame with a bad CRC, a stray DATA
                   symbol, a non-codeword with the held report of its
                   interval, the error counters and CNT_CLEAR
pixcfg             injection enables and their readback, calibration injection
                   triggered at its crossing, a pixel masked while its hit
                   waits and then unmasked, a broadcast mask of every pixel,
                   and calibration with every enable clear
tot_drop           nominal traffic at window 2 with CTRL.tot_drop set, so HIT
                   lines carry ``-`` in place of the ToT
expiry_trigger     latency 24 and 511, windows 1 and 2. Hits in five
                   consecutive crossings of one region, triggers on the middle
                   three, the middle one taking each pattern bit in turn, and
                   a triggered hit of the same region in the crossing that
                   decides the middle one
mask_wait          a pixel masked through PIXCFG while two of its hits wait, a
                   pulse that saturates before the mask can land and stays
                   high past it, hits while masked and after the unmask, and
                   a neighbour in the same region that is never masked
latency_change     LATENCY 120 to 200, 200 to 40, then WINDOW 8 to 3, each
                   written while a tag with 48 hits in one DC is still being
                   swept. Crossings flushed while waiting are triggered under
                   the new settings, followed by crossings after the
                   history-lost point and Poisson traffic
storm              a 20-crossing storm of every pixel (one-crossing pulses in
                   every other crossing) in Poisson traffic with none in the
                   latency before it, STORM_THR 128, RATE_THR 32 with a guard
                   window of 256, triggers on storm, holdoff, drop and
                   recovered crossings and at 1 MHz
storm_reset_bx     the storm with a 3-crossing matrix reset in its middle, no
                   pulse from 9 crossings before to 5 after it, so the storm
                   restarts after it, and a pulse in the first cycle after it
storm_reset_per    the storm with a 20-crossing periphery reset in its
                   holdoff, Poisson hits through it and pulses in it and
                   just after it, a trigger symbol in the first cycle after
                   it, relock, a trigger for a crossing before it and traffic
                   at the reset value of LATENCY
sweep_lag          a storm on core column 0 triggered at every crossing with
                   window 8, whose drain sweeps hold later sweeps back by
                   about 1,000 crossings, and hits 512 crossings apart in one
                   region of core column 1, both triggered
timeout            windows of 4 with five triggers in consecutive crossings
                   over dense hits and one full DC, in 12 groups with
                   EVB_TIMEOUT from 2 to 8, written between groups
truncation         window 2 and HIT_LIMIT 24 over events of up to 16 entries
                   per crossing, one per DC slice
col_limit          window 3 and COL_LIMIT 5 over the same kind of events
noisy_stuck        a pixel firing every 24 crossings until RATE_THR 16 masks
                   it, in the window of 65,535 crossings opened by a write of
                   GUARD_WINDOW from 0, then GUARD_WINDOW written 0 and 64 and
                   a pixel held high across two window strobes, with their
                   neighbours, error blocks, auto-mask readback and counters
clear_hold         two pixels of one double column, each firing every 24
                   crossings until RATE_THR 16 masks it in the window of
                   65,535 crossings opened from GUARD_WINDOW 0, the upper one
                   CLR_HOLD crossings later (CLR_HOLD - 1 in clear_hold_early,
                   CLR_HOLD + 1 in clear_hold_late)
guard_off          LATENCY 40, RATE_THR 5 and GUARD_WINDOW 0. One pixel high
                   for one crossing in every 15 (up to 4 more where a sync
                   holds the trigger slot) for 20 hits, a pixel held high
                   for 1,000 crossings and pulsed after it, Poisson clusters at
                   3 GHz/cm2 in the other regions, every hit of both pixels
                   triggered, HOT_REGIONS, STUCK_REGIONS and BUDGET_USED read
                   as 0 and both regions read back with no flag and no
                   auto-mask bit. Then GUARD_WINDOW written 128 and a second
                   pixel of the first region with five hits from the first
                   decision that certainly counts in the new window, masked
                   at the fifth, and three more hits more than a window
                   apart, all triggered, with the HOT block, the auto-mask
                   bit and the counters
guard_restart      the guard registers at their reset values, a periphery reset
                   of two edges that ends at e, and pixel (5, 6) high from
                   e + 4090 across the strobe that ends the first window. In
                   guard_restart_reset it is high for 44 crossings with a
                   one-edge periphery reset at e + 4103, and in
                   guard_restart_write for 120 crossings with GUARD_WINDOW
                   written 0 to act at e + 4140 and 4096 at e + 4176, so the
                   restart strobe comes while it is high. A later hit of the
                   pixel is triggered, HOT_REGIONS, STUCK_REGIONS and
                   BUDGET_USED read as 0, the region reads back with no flag and
                   no auto-mask bit, and one more hit is triggered.
                   guard_restart_reset_ft0 and guard_restart_write_ft0 run the
                   same on erc_top built with FT_BITS = 0
lanes_reset_bx     window-8 events of about 190 hits, each followed by a
                   2-crossing matrix reset 5 to 50 crossings after its last
                   decision, a trigger after each reset for a crossing before
                   it and a pulse in the first cycle after it
lanes_bx_groups    lanes_reset_bx with seed 2, played on erc_top built with
                   end-of-column groups of 3
cmd_errors         20,000 crossings of bit errors at 1e-4, a lost and a
                   repeated nibble, a burst over two syncs with triggers in
                   every other slot around it, a write with a bad CRC and one
                   with a flipped bit, and every command error counter
cmd_slip_back      a lost and a repeated command nibble 12 slots apart in one
                   sync interval, a trigger symbol between them read one
                   nibble late, triggers before, early and late in the
                   interval and after it, and the command error counters
bcr_burst          BCR symbols in 30 % to all free slots around triggered
                   crossings (at least 12 BCRs within each latency), and BCRs
                   on triggered crossings
ft_nominal         nominal with ft_en set by the preamble, 8,000 crossings and
                   seed 3, so every HIT line carries its bin
ft_switch          nominal traffic at window 2 and 2 MHz triggers with ft_en
                   written 1 after 30 % of the crossings and 0 after 65 %, and
                   DRAIN 100. The events near each write take either mode,
                   and every other event the mode in effect
ft_tot_drop        tot_drop with ft_en set, so each hit field is the fine time
                   alone and HIT lines carry ``-`` and the bin
ft_unmask          latency 200. A pixel masked through PIXCFG, a pulse of bin
                   7 that starts while it is masked and stays high until 15
                   crossings after the latest landing of the unmask, and a
                   trigger on every crossing of the unmask's settle interval.
                   The hit, ToT 15 and bin 0, must show in exactly one of those
                   events (``MAYHIT``). Hits of the pixel and its neighbour
                   before the mask and after the unmask carry their bins
ft_reset_high      a 16-edge matrix reset, exact at the release. Four pixels
                   high from edges b + 2 and b + 4 to past b + 7 give no hit,
                   because the hits of b + 5 are freed by the flush, a pulse
                   that rises at b + 5 is freed as well, and pulses that rise
                   at b + 6 and b + 7 carry their bins. Triggers on b + 4 to
                   b + 8, then Poisson traffic
ft_storm           storm with ft_en set and seed 8, so the events after the
                   recovery bound carry fine time
ft_spill           one region of core 0, 0 with hits in 12 crossings 2 apart,
                   every one triggered, so the last four wait in the spill
                   pool. DROP_FULL must read 0, and HITS_ACCEPTED every hit
ft_none            nominal with ft_en written 1 on erc_top built with
                   FT_BITS = 0 (geometry key ``ft_bits: 0``). CTRL reads 0,
                   and the events keep the release 1.0 format
=================  =============================================================

The nominal case runs at the full 3 GHz/cm2. A case geometry may name
``ft_bits`` (0 to 3, default 3), which the testbench build must match. Every
fine-time case compares the bin of every hit it sends.

Files
=====

``python3 dv/model/gen.py --case dv/tests/cases/<name>.yaml --out <dir>``
writes the files below. It exits with 1 and prints ``FAIL`` with the reason
when the case is refused.

=============  =================================================================
File           Contents
=============  =================================================================
stim.txt       stimulus for the testbench player
events.txt     every event in the decoded text form of the event format, with
               ``LOSS`` and ``DRAIN`` lines before events compared in
               conservation mode, ``EITHER`` before events that may take
               either fine-time mode and ``MAYHIT`` before events that may
               hold one more hit
ctrl.txt       one ``RDBK <addr hex4> <data hex8>`` line per readback, in order,
               with ``*`` as data where a relation checks it
blocks.txt     every status and error block, value and care mask
relations.txt  relations between counters and the events seen
lanes.txt      ``W <n>`` and four lane words per crossing, the expected events
               and readbacks sent by the model's own link encoder
summary.txt    counts and the worst region occupancy bound
=============  =================================================================

The records of ``stim.txt`` are listed below. Lines are sorted by edge, and
lines starting with ``#`` are comments.

==========================  =====================================================
Record                      Meaning
==========================  =====================================================
``P N_CCOL N_CROW TAG FT``  configuration the case needs, first record. FT is
                            left out when it is 3
``H n col row len bin``     pixel discriminator high from edge n for len edges,
                            with the fine-time bin of its leading edge. bin is
                            left out in a case with FT_BITS = 0 and then reads 0
``C n nibble``              i_cmd at edge n, in hexadecimal, for every edge from
                            the first to the last command
``R n bx|per len``          that reset input low at edges n to n + len - 1
``E n``                     last stimulus edge
==========================  =====================================================

Injected pulses are not in ``stim.txt``, because the testbench front end
makes them from ``o_cal`` and ``o_inj``. The file ``lanes.txt`` uses the
reset values of ALIGN_PERIOD and CTRL_CAP, offers one event every eight
crossings and all readbacks at the start, and is meant for the lane
self-test of the testbench (``tb_lanes +lanes=``), which checks its receiver
against an encoder it did not write.

``python3 dv/model/flag_vectors.py`` writes the flag vectors of the lane
self-tests into ``dv/tests/cases/flags``, where they are committed. They are the
model's lane words for a fixed set of TRIG events and STREAM frames that
carry bcid_err and the other flags, the expected text, and a copy of each
lane file with one bcid_err bit inverted. ``test_flag_vectors.py`` fails when
the committed files differ from a new run of the script, and decodes them
with the model's own receiver.

Targets
=======

``python3 dv/model/targets.py model``, the first step of ``make targets``,
encodes the events of the 48-column slice (N_CCOL = 6, N_CROW = 48) at
3 GHz/cm2 with the cluster mix above, 1 MHz Poisson triggers, window 1 and
latency 500 over 50,000 crossings, seed 1. It fails when the encoded bits
per pixel hit exceed the specification's 14. Its bits per pixel hit on the
present tree are given in :doc:`release` (section Measured results), and its
other results on commit e79cb39 below.

=========================  ==========
Figure                     Result
=========================  ==========
Pixel hits per crossing    34.0
Triggers                   1,254
Pixel hits in events       42,885
Bits per event             416
Payload load of the link   8.4 %
Data blocks of all blocks  8.9 %
=========================  ==========

The payload load is the encoded bits over the data capacity of four lanes
(124 bits per crossing). The block figure also counts fill and alignment
markers every 1,024 blocks. Status and readback blocks are not included.

With ``--ft-en 1`` (``make targets FT_EN=1``) every event carries the option
field and three fine-time bits per pixel hit. The model then fails its
bits-per-hit check, whose target of 14 is that of the release 1.0 format.
Its bits per pixel hit are given in :doc:`release` (section Measured
results, ``make targets FT_EN=1``), and its payload load on commit 1e86ad0
below.

=========================  ==========
Figure                     Result
=========================  ==========
Payload load of the link   10.6 %
=========================  ==========

``python3 dv/model/targets.py rate`` (``make slice-rate-model``) repeats the
model at hit-rate scales from 1 upwards in steps and reports the highest at
which the link keeps up. The model offers each event at the decision of its
last window crossing and waits for its last bit to leave in a data block.
The link is taken to keep up while fewer events wait than the event queue
holds (128) and while the latency plus the 99.9th percentile of that wait
is under 25 us. Events lost to the event queue (evq_ovf) and an end-of-column
overflow (col_ovf) are the outcomes of a link that does not keep up. The
model does not give the region and pool overflow (hits_lost) that a higher
hit rate causes in the matrix, and prints only the share of hit groups that
find their region full as a lower bound.

With fine time, over 20,000 crossings of seed 1 in steps of 1, the model's
link keeps up to scale 10 (300 pixel hits per crossing, 13.0 bits per pixel
hit, 79.9 % of the payload, a wait of 324 crossings at the 99.9th
percentile). At scale 11 latency and wait reach 26.7 us. The share of hit
groups that find their region full is 0.16 % at scale 1, 6.1 % at scale 2 and
28 % at scale 3, so the region and pool overflow of the matrix limits the hit
rate long before the link does. ``make slice-short FT_EN=1 SLICE_RATE=<s>``
and ``make targets FT_EN=1 SLICE_RATE=<s>`` run the RTL slice at scale s,
where the link fits when no event is lost to the event queue (TRIG_EVQ_OVF 0,
no evq_ovf) and none carries col_ovf.

Self-checks
===========

``python3 -m unittest discover -s dv/model`` runs the checks below.

=========================================  =====================================
Check                                      Property
=========================================  =====================================
CommandCode                                all 2,048 codewords at distance 4 or
                                           more, no single or double error is a
                                           codeword, the named symbols, CRC
                                           check values, a sync in every 32nd
                                           slot
EventFormat                                the worked example bit for bit, the
                                           Exp-Golomb and mask tables, a full
                                           core in 126 bits, and 300 random
                                           events through encoder and decoder
Lanes                                      scrambler round trip and recovery
                                           after 58 bits, random events and
                                           readbacks through the lanes and the
                                           receiver, alignment marker period
Stimulus                                   mean cluster size, hit and trigger
                                           rates, saturated fraction
Decoder                                    lock after two syncs with clean
                                           symbols acting, loss at the second
                                           missed sync and relock one interval
                                           later, a lost nibble moving the lock
HeldLock                                   a held report after a slip and a slip
                                           back around a trigger, after a single
                                           bit error or an inexact slot sync in
                                           an interval with a command, span 257
                                           after a missed slot, none without a
                                           command, held clear on a move
FineTime                                   the worked example with options bit
                                           for bit, fine time without ToT, the
                                           release format without options, bad
                                           option fields rejected, 300 random
                                           events of every width through
                                           encoder and decoder, the bin rules
                                           of leading edges, the stimulus bin
                                           over an injection, nominal stimulus
                                           and events unchanged by the bins,
                                           every ft_nominal hit against the
                                           bin of its record, the ft_switch
                                           modes, the ft_unmask hit and the
                                           FT_BITS = 0 build
MatrixReset                                the crossing count after both
                                           resets at power-up and later in a
                                           run, by the cases of the interface,
                                           and the inputs ignored up to b + 4
Behaviour                                  pixel edge rules, spacing, certain
                                           capacity rejection and refusal,
                                           history lost, overflow risk, storm
                                           crossings and starts, column and
                                           hit limits, the auto-mask bound
                                           with the guard off in part of a run
Cases                                      every case generates all its files,
                                           trigger
                                           symbols decode to their crossings,
                                           nominal, expiry_trigger and
                                           latency_change events against an
                                           independent edge detector, the
                                           mask_wait hits of the masked pixel,
                                           the latency_change history-lost
                                           flags, the lost tags, hist_lost
                                           windows and DROP_FLUSH counts of
                                           the three reset window cases, the
                                           flush_wrap and reset_bx_wrap
                                           triggers, the reset_bx_leaf events
                                           around the release, the
                                           reset_bx_idle events after each
                                           reset, the reset_both events and
                                           BCIDs after each reset of both
                                           pins, the
                                           cmd_slip_back held
                                           block and its flagged events, the
                                           hits of the guard_off pixels, and
                                           the nominal events through the
                                           lanes
=========================================  =====================================

Where the specification leaves a field open, the model writes ``*`` in its
place and the testbench accepts any value there.

STREAM model
============

The STREAM model (``stream``, ``frame`` and ``gen_stream``) predicts the
frames of ``erc_stream_top`` from the same stimulus. It was written from the
interface, event format and link format documents, reads no RTL, and reuses
the pixel edge rules, the command stream, the quad-tree code and the link of
the TRIG model by import.

Frames and labels
-----------------

Every crossing with pixel hits gives one frame with the hits of that
crossing. The crossing count follows the reset rules of the interface
document, so with both resets last sampled low at edge 7 the count of edge n
is n - 9, and after a periphery reset alone the count is moved by a multiple
of 512 into 1 to 512 at its first defined edge. The BCID counts from the
latest BCR of the same periphery-reset epoch, or from count 0 before the
first one. The frame encoder chooses increment and full headers by the
rules of the frame format and splits a crossing of more than 16 region
entries into sorted groups in arrival order, which the decoder joins again.

Fates and bounds
----------------

The model has no clock-level timing, so it bounds the arrival of every
region entry at erc_sort instead. An entry is ready when the ToT of all its
pixels has ended, and the DC bus of its double column is taken as a server
that moves one entry per crossing. Every entry of a busy period of that
server may wait until the period ends. The figures that the model assumes
and that no document gives are listed below.

=============  =======  ====================================================
Name           Value    Meaning
=============  =======  ====================================================
READY_SLACK    16       crossings from the end of an entry's ToT until it
                        may request the bus, covering the storm decision
PIPE_SLACK     8        crossings from a grant to the arrival at erc_sort
RELEASE_SLACK  8        crossings by which a slot release may trail
                        SORT_RELEASE while the link keeps up
DECISION_LAG   32       crossings from a hit to the decision that adds it
                        to the rate count of its region, at most, for the
                        auto-mask bound while the guard is off
=============  =======  ====================================================

From these bounds each hit gets a fate (the fates are listed in
:doc:`testbench`). A hit whose region may hold four other live entries at its
leading edge, or whose entry may reach STR_AGE_MAX, may be dropped. A
crossing whose entry may arrive SORT_RELEASE crossings or more after it may
give late frames. The bound does not follow a stall of the end-of-column
FIFOs, so every hit of an overload is given the fate drop by its case.

erc_sort also drops, and counts in SORT_DROP_AGE, the entries of a frame
that it cannot load within BCID_TABLE (512) crossings of the crossing. An
entry that may arrive STR_AGE_MAX crossings after its crossing already has
the fate drop, and any other entry is loaded within RELEASE_SLACK of its
release or, when late, behind at most one frame while the link keeps up, so
the model gives this outcome only through the drop fate of an overload.
The late-entry minimum of the late64 case holds for the same reason.

Around a matrix reset the hits whose entries may still be in the matrix at
its start may be wiped, and the inputs sampled from its first low edge to
four edges after its last are ignored. The specification flags every frame
of a crossing from STR_AGE_MAX crossings before the reset to four crossings
after it, but frames of the older crossings have already left the chip
when the reset starts. The model therefore allows the flag on that whole
range and requires it only from SORT_RELEASE - RELEASE_SLACK crossings
before the reset on. Around a periphery reset the hits sampled up to two
edges after its last low edge are lost, the frame of the third carries
hist_lost, and earlier hits whose frames may still be in the chip may be
wiped. A crossing less than SORT_RELEASE crossings before the first low
edge cannot have been released when the reset starts, so its hits are lost
as well, whatever the length of the reset.

A case is exact when every hit is certain to be sent on time. The model
then writes every expected frame, and refuses the case with the reason when
any hit is uncertain. Other cases are checked by conservation.

Fine time in frames
-------------------

The STREAM model takes the bins of the TRIG model (Fine time above). Every
pulse has a bin from the generator of its own, and a hit carries the bin
of the pulse that raised its input. A hit whose input was high at the edge
before, or which is the first sample after a matrix reset, carries bin 0. A
frame with fine time carries the build's FT_BITS in its options, set from
the geometry key ``ft_bits`` (3 when it is absent), and every hit field is
the ToT, unless tot_drop is set, followed by the bin.

erc_enc takes ft_en as it starts a frame, a cycle that the model cannot
know. A frame of crossing n starts no earlier than the release of its slot
at n + SORT_RELEASE. While the link keeps up it starts no later than
RELEASE_SLACK crossings after the later of that release and the latest
arrival of an entry of the crossing at erc_sort (Fates and bounds), which
also covers a late frame. A write of CTRL takes effect at some edge from
the last nibble of its command frame to REG_SETTLE (8) crossings later, and
a periphery reset returns ft_en to 0 at some edge from its start to its
end. A crossing whose start interval meets the effect interval of a change
may give frames of either mode, and every other crossing gives the mode in
effect over its whole interval. The expected lines of a frame of either mode
carry ``*`` in place of ``<ft_bits>`` and of every ``<ft>``, which the line
checker matches whether the field is sent or not. The checker still
compares every bin that such a frame carries. Because the option field is
sent in every full header and inherited by every increment header, a frame
cannot be split between the modes.

A pixel unmasked while its input is high gives its hit at the edge at which
the unmask lands, which is known only to lie in the settle interval of the
PIXCFG write. Such a hit is written once at the model's edge with a
``SPAN`` line that lets it arrive in the frame of any crossing of that
interval, and its pulse stays high long enough that its ToT is 15 wherever
the unmask lands.

Cases
-----

The STREAM cases are in ``dv/tests/cases/stream`` and are listed below.

================  ========  =============  ==============================================
Case              Geometry  Mode           Stimulus
================  ========  =============  ==============================================
cluster_regions   2 x 2     exact          48 clusters of 2 x 2, 2 x 3, 3 x 2 and 1 x 4
                                           across region and core borders, ToT 1 to 15
                                           and saturated, four trigger symbols, sparse
                                           background
bcr_period        1 x 2     exact          BCR every 3,564 crossings for three periods,
                                           ten clusters from 20 crossings before to 5
                                           after each BCR, STATUS_PERIOD 500
rate              2 x 4     exact          80 MHz/cm2 for 20,000 crossings in Poisson
                                           bursts of three crossings of clusters
output_lag        2 x 4     conservation   every pixel hit in two crossings two apart
                                           and every other row in a third, about 76
                                           crossings of link time, then background
overload          2 x 4     conservation   15.4 pixel hits per crossing (twice the full
                                           chip's rated 7.7) for 2,000 crossings, then
                                           normal traffic after the drain
storm             2 x 4     conservation   half of the pixels in every one of 20
                                           crossings, STORM_THR 64, RATE_THR 16
late64            2 x 4     conservation   a saturated hit in every region of core
                                           column 0 in each of four crossings, later
                                           frames from core column 1
reset_bx          2 x 2     conservation   a 4-crossing matrix reset in traffic with
                                           clusters up to one crossing before it
reset_bx_leaf     2 x 2     conservation   a 64-crossing matrix reset with a mask
                                           write held through it and applied at
                                           b + 6, a read of PIXCFG at b + 5,
                                           one-edge pulses on b + 2 to b + 4 and
                                           clusters on b + 5 to b + 7, whose frames
                                           must carry no flag
reset_per         2 x 2     conservation   a 20-crossing periphery reset in traffic, a
                                           read frame in the first symbol after it,
                                           clusters on the last lost and the first
                                           recorded edge
reset_per_groups  2 x 2     conservation   reset_per with seed 2, played on
                                           erc_stream_top built with end-of-column
                                           groups of 3
reset_per_short   2 x 2     conservation   periphery resets of 1 to 7 edges at the
                                           rated flow, two hits in every crossing
                                           from 40 before each reset to e + 4,
                                           long pulses through it, counters
                                           read after each relock, every
                                           hit certain to be sent or lost, and as
                                           reset_per_short_groups with seed 2 on
                                           end-of-column groups of 3
wrap              1 x 2     exact          70,000 crossings of traffic
noisy_stuck       2 x 2     conservation   16 one-crossing hits of one pixel within a
                                           guard window at RATE_THR 8, a pixel held
                                           high for two windows, PIXCFG read and
                                           auto-mask clear
guard_off         2 x 2     exact          RATE_THR 5 and GUARD_WINDOW 0, 20
                                           one-crossing hits of one pixel 15 crossings
                                           apart, a pixel held high for 1,000
                                           crossings and then pulsed, clusters at
                                           3 GHz/cm2 in the other regions, both
                                           regions read back with no flag and no
                                           auto-mask bit, guard counters 0
tot_drop          1 x 2     exact          CTRL.tot_drop written three times, each
                                           400 crossings after the last hit so that
                                           the next frame has a full header
ft_rate           2 x 4     exact          rate for 12,000 crossings with seed 3 and
                                           ft_en set by the preamble, every hit with
                                           its bin
ft_switch         2 x 2     exact          background at scale 0.1 with ft_en written
                                           1 and then 0, 2,000 crossings apart, and
                                           traffic at scale 0.6 for 100 crossings
                                           either side of each write, so that several
                                           frames may take either mode
ft_tot_drop       1 x 2     exact          tot_drop with ft_en set, so each hit field
                                           is the bin alone while tot_drop is set
ft_high           2 x 2     conservation   five pixels high through an 8-edge matrix
                                           reset and two rising at b + 5, whose hits
                                           at b + 5 carry bin 0, two pulses rising at
                                           b + 6 with their bins, and a pixel masked,
                                           raised with bin 6 and unmasked while high,
                                           whose hit carries ToT 15 and bin 0
ft_storm          2 x 4     conservation   storm with ft_en set and seed 2, so the
                                           traffic after the storm carries its bins
ft_off            2 x 2     exact          erc_stream_top built with FT_BITS = 0
                                           (geometry key ``ft_bits: 0``), CTRL written
                                           2 in traffic, CTRL read as 0 and VERSION as
                                           0x0102, frames in the release 1.0 format
================  ========  =============  ==============================================

STREAM has no spill pool, so no STREAM case fills one. The cases ft_rate,
ft_tot_drop, ft_high and ft_storm keep ft_en set from the preamble on, so
their hits file holds ``BINS_ALL`` and every hit sent must come with its bin.
ft_switch holds ``FT_SWITCHES 2``, and the decoded frames must change mode
exactly twice, once at each write.

``python3 dv/model/gen_stream.py --case <yaml> --out <dir>`` writes the
files of a case, ``--lanes`` adds the model's own lane words and
``--faults`` the copies with planted faults.

Full-chip link load
-------------------

``python3 dv/model/gen_stream.py --chip-load`` (``make stream-load``)
encodes the frames of the full chip (N_CCOL = 50, N_CROW = 48) at 80 MHz/cm2
with the cluster mix above over 4,000 crossings, seed 1, and fails when the
load of the link exceeds the specification's 85 %. The load is the frame
bits over the data capacity of four lanes with alignment markers every
1,024 blocks. Readback and status blocks and fill are not included. Its
link load on the present tree is given in :doc:`release` (section Measured
results), and its other results on commit a9e90f2 below.

=========================  ==========
Figure                     Result
=========================  ==========
Pixel hits                 30,609
Frames                     3,402
Payload bits               409,195
Bits per pixel hit         13.37
=========================  ==========

``make stream-ft-rates`` encodes the same hits with a 3-bit bin on every hit
(a generator of its own gives the bins) and finds, by bisection on a grid of
0.5 MHz/cm2 with the same seed, the highest hit rate whose load stays within
the 85 % budget and the highest one that the link carries at all. Its
results on commit 8b24611 are given below.

=========================================  ===================================
Figure                                     Result
=========================================  ===================================
Bits per pixel hit with fine time          16.41
Link load at 80 MHz/cm2 with fine time     101.3 %
Highest rate within the 85 % budget        66.0 MHz/cm2 (84.5 % of the link)
Highest rate within the link               79.0 MHz/cm2 (99.6 % of the link)
=========================================  ===================================

With fine time the full chip therefore cannot send its rated flow of
80 MHz/cm2. The rate at which the RTL keeps every hit in its own crossing's
frame is measured on the STREAM slice (:doc:`test_plan`, STREAM slice).

STREAM self-checks
------------------

``python3 -m unittest discover -s dv/model`` also runs the checks below.

=========================================  =====================================
Check                                      Property
=========================================  =====================================
FineTime                                   a full header with options written
                                           by hand, the bin after the ToT and
                                           alone under tot_drop, an increment
                                           header that keeps the options, a
                                           change of fine time that forces a
                                           full header, no increment header
                                           that reads as options, refused
                                           option fields, 300 random frames
                                           with and without fine time through
                                           encoder and decoder
FineTimeModel                              the bin of a leading edge, bin 0
                                           after an unmask while high and at
                                           the first sample after a matrix
                                           reset, joined pulses, a build
                                           without fine time, the modes near a
                                           CTRL write and behind a late entry
FrameFormat                                a full header written by hand from
                                           the format, increment headers, every
                                           rule that forces a full header, one
                                           full header in 32, the count wrap,
                                           400 random frames with fill and
                                           groups through encoder and decoder
Behaviour                                  crossing count and BCID after both
                                           resets, the hist_lost range, drops in
                                           a crowded region, exact sparse hits,
                                           the count of certain late entries
Cases                                      every STREAM case generates, exact
                                           cases have only certain hits, the
                                           fates around both resets, the
                                           reset_bx_leaf frames at the
                                           release, the relock
                                           after resets of 1 to 7 edges, the chip
                                           load below 85 % on 500 crossings
=========================================  =====================================

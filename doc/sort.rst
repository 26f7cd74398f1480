==============================
Electrum-ROC Time-Order Sorter
==============================

.. sectnum::

Design
======

erc_sort is the STREAM unit between the end-of-column FIFOs and erc_enc. It
takes one region entry per clk_per cycle, labels it with the BCID of its own
crossing, holds it in a calendar of crossing slots until the slot is
released, sorts each released slot by core and gives it to erc_enc as one
frame. Entries that arrive after their slot was released leave in late
frames, which late entries of one crossing can share, and entries too old
to be labelled, on arrival or when their frame is loaded, are dropped and
counted. The unit is split into the modules below.

================  ===========================================================
Module            Contents
================  ===========================================================
erc_sort          round-robin input, arrival stage, classification, counters
erc_sort_bcid     BCID table and the queue of pending BCRs
erc_sort_cal      calendar slots, linked lists, release pointer, list walk
erc_sort_free     free list of calendar entries
erc_sort_group    16-entry insertion sorter
erc_sort_frame    output buffer, late buffer, frame items, frame drop by age
erc_sort_flags    per-crossing hits_lost and hist_lost flags
erc_sort_pkg      entry and crossing types, BCR lag, sort key
================  ===========================================================

The ports of erc_sort are listed below. Every port is in clk_per.

============  ===  ======================  ======================================================
Port          Dir  Type                    Meaning
============  ===  ======================  ======================================================
i_clk         in   logic                   clk_per
i_rst_n       in   logic                   periphery reset, synchronous, active low
i_bx_stb      in   logic                   crossing strobe
i_bx_count    in   logic [BX_W-1:0]        crossing count
i_bcr         in   bx_cmd_t                BCR with the crossing at which it acts
i_xflags      in   xflags_t                matrix drop flag of one crossing, from erc_guard
i_mat_rst     in   logic                   matrix reset as seen in clk_per (erc_tbase o_mat_rst)
i_cnt_clear   in   logic                   clear the counters (pulse)
i_item        in   str_item_t [N_DC-1:0]   head entry of each end-of-column FIFO
i_valid       in   logic [N_DC-1:0]        entry valid
o_ready       out  logic [N_DC-1:0]        entry taken when valid and ready, at most one per cycle
o_item        out  evb_item_t              frame item to erc_enc
o_valid       out  logic                   item valid
i_ready       in   logic                   item taken when valid and ready
o_stat        out  sort_stat_t             counters and the correction report ``seu_corr``
============  ===  ======================  ======================================================

The parameters are listed below. Every default comes from ``erc_pkg`` or
``erc_sort_pkg``, and smaller values are used only by the proof.

==========  ==============  ====================================================
Parameter   Default         Meaning
==========  ==============  ====================================================
N_DC        8               end-of-column FIFOs (FIFO d is DC d)
SLOTS       128             calendar slots (SORT_SLOTS), a power of two
ENTRIES     512             calendar entries (SORT_ENTRIES), a power of two
RELEASE     64              crossings from a crossing to its release (SORT_RELEASE)
AGE_DROP    480             age on arrival at which an entry is dropped (SORT_AGE_DROP)
GROUP       16              insertion sorter size (SORT_GROUP)
TABLE       512             BCID table and flag entries (BCID_TABLE), a power of two
BCR_LAG     4               crossings from a crossing to the write of its BCID (SORT_BCR_LAG)
HIST_BACK   384             crossings before a matrix reset that are flagged (STR_AGE_MAX)
FT_BITS     3               fine-time bits kept per pixel (FT_MAX), 0 to 3
==========  ==============  ====================================================

No ready output is high and o_valid is low while i_rst_n is low. The reset
empties every stage, the calendar, the free list, the BCR queue and both flag
arrays. The BCID table RAM is not cleared, because the entry of every
crossing after the reset is written before it is read.

Arrival
=======

A round-robin arbiter grants the lowest valid FIFO above the one granted
last, wrapping to the lowest valid FIFO. The granted entry is taken into the
arrival stage whenever that stage is empty or hands its entry on in the same
cycle, so the input takes one entry per cycle. The FIFO index is the DC
index, so the entry's core column is ``dc / 4`` and its DC in the core is
``dc % 4``. Its core row is ``row / 4`` and its row in the core is
``row % 4``.

In the cycle an entry is taken, its crossing addresses the BCID table, and
the table is read again in every cycle the entry waits, so the table output
always belongs to the entry in the arrival stage. The age of the entry is
the crossing count less its crossing, modulo 2\ :sup:`16`. The entry is then
handled by the first row of the table below that applies.

======================================  ================================================
Condition in the arrival stage          Action
======================================  ================================================
age >= AGE_DROP                         dropped and counted in ``drop_age``
age <= BCR_LAG                          waits, its BCID table entry is not final
crossing before the release pointer     joins the late buffer, or waits while the buffer
                                        cannot take it (see Late frames)
slot holds another unreleased crossing  waits, counted once in ``stalls``
no free calendar entry                  waits, counted once in ``stalls``
otherwise                               inserted into its slot with its BCID
======================================  ================================================

A waiting entry holds the arrival stage, so the whole input stalls. An entry
counted in ``stalls`` is counted once however long it waits and for either
reason. An entry that waits on its slot may become late or too old while it
waits, and is then handled as such.

BCID table
==========

The BCID of crossing C is (C - b) mod 4096, where b is the crossing of the
latest BCR at or before C. Every BCR goes into a 4-entry queue when it
arrives. At every strobe with count N the table entry of crossing W = N -
BCR_LAG is written. The queue head is applied first if its crossing is at
or before W, and the BCID is W less the crossing of the last BCR applied.
The write lands three cycles after the strobe. Until the first BCR after a
reset the BCID is W mod 4096, as the interface requires.

The entry of crossing C is therefore final once every BCR with a crossing at
or before C has arrived by the strobe of C + BCR_LAG. erc_cmd gives a BCR in
the third cycle after the strobe of its crossing plus three, so BCR_LAG of 4
leaves a crossing for register stages between the decoder and erc_sort. An
assertion checks that no BCR arrives more than BCR_LAG crossings late and
that the queue never overflows. BCRs are at least four crossings apart, so
at most two are pending at once.

An entry younger than BCR_LAG + 1 crossings holds the whole input until its
entry is final. In the STREAM matrix an entry requests the bus only after
the storm decision of its crossing has arrived, more than STATUS_LAT (6)
crossings after its hit, so few entries should arrive that young. This has
not been measured on the STREAM top level. The unit test sends 11 % of its
entries at ages of 0 to 8 crossings. In its periphery reset phase at 0.5 entries per cycle with the
output always ready, BCR_LAG of 8 let the input fall so far behind that
all 1,805 frames were late, and BCR_LAG of 4 gave 17 late frames of 350.

An entry is read at an age of at least BCR_LAG + 1, which is after the
write of its crossing when strobes are at least four cycles apart, and at
an age below AGE_DROP. The table holds TABLE crossings, so the entry read
was written for the entry's own crossing. The BCID then travels with the
entry through the calendar or the late buffer, so however long a frame is
held back, its BCID is never read again.

Upsets of the BCR state
-----------------------

The BCR queue, its count and the base (the crossing of the last BCR
applied) are held in three copies in one ``erc_tmr_reg``, 83 bits in all.
Every field is read through the bitwise majority of the copies, and every
copy loads the next value computed from that majority in every cycle, so an
upset of one copy is outvoted in the cycle it occurs and gone at the next
edge. It never changes a written BCID. An upset of one of these fields would
otherwise give the wrong BCID to every crossing up to the next BCR. In every
cycle in which the copies are not all equal a correction is reported.

The write pipeline (the two strobe stages and the two crossings they carry)
and the registered read slot are not triplicated. An upset of one of them
can write a wrong BCID, apply a waiting BCR at the wrong crossing or give
one entry the BCID of another slot, with no report. The two crossings act
only when an upset falls in the cycle between their load and their use, one
cycle of every four or more, and the read slot only in the cycle an entry
is handed on. An upset of the same bit in two copies of
the BCR state in one cycle is not corrected either.

Upsets of the table
-------------------

The table RAM holds lines of four BCIDs, crossings 4k to 4k + 3 in line k
mod TABLE / 4, and each line carries the extended Hamming code of the BCID
table of erc_trig (:doc:`trigger`), which corrects one flipped bit of the
line and detects two. At the default size the RAM is 128 lines of 55 bits,
one register file macro as before. A code on each BCID would need five check bits, and 17-bit
entries no longer fit four to a 64-bit row, so they would take a second
macro.

The line buffer holds the first three BCIDs of the line being filled with
the seven check bits formed from each value written. Every write stores the whole
line, the new BCID beside the buffered ones, with check bits that are the
XOR of those of its slots. The RAM therefore holds each BCID from the same
cycle as a table of single entries, and no read needs a bypass. An upset of
a buffered BCID or its check bits reaches the RAM as one bad bit under a
good code, and two upsets in the buffer reach it as two bad bits, which are
detected. No read is served from the buffer. The last slot is written as zero under a zero code until its
crossing is written, and the buffer is reset to zero, so every line written
after a reset agrees with its code, whichever slot the first write takes.

The syndrome is computed from the line read, and the bit of the entry's
slot that it names is flipped in the same cycle, so the BCID reaches the
arrival stage in the cycle it did without the code. A register stage is not
possible there, because the arrival stage hands an entry on in the cycle
after it is taken, and a stage would halve the input rate. The corrected
BCID goes only to the data inputs of the head RAM and the late buffer, and
the syndrome only to the correction report, so no handshake waits on the
code. A syndrome that names a check bit or a bit of another slot leaves the
BCID as read, and so does a double error, a syndrome that is not zero and
has even parity. The double error sets ``bcid_err``, which travels with the
BCID.

A correction is reported when an entry leaves the arrival stage into the
calendar or the late buffer and the line it read had a syndrome of odd
parity, whichever slot the bad bit is in. An entry dropped at the input is not
counted, and the repeated reads of a waiting entry count once. The RAM is
not written back, so every entry of the line's four crossings counts once
until the line is written again, which for a complete line is TABLE
crossings later.

A double error is reported in the same way, when an entry that read a line
with a double error leaves the arrival stage, and sets
``o_stat.bcid_derr`` instead of ``seu_corr`` in the next cycle. erc_cfg
counts it in BCID_DERR (:doc:`registers`). The frame of a crossing takes
its BCID and ``bcid_err`` from the read of the first entry inserted into its
slot, and a late frame from the read of its last entry, so the flag marks
exactly the frames whose BCID came from a line with a double error. Three
flipped bits in one line give an odd syndrome and can give a wrong BCID with
no flag.

The reports of the table and of the BCR state are ORed and set
``o_stat.seu_corr`` in the next cycle, so a table correction and a BCR
correction in one cycle count once. erc_cfg counts ``seu_corr`` in SEU_CORR
(:doc:`registers`).

Calendar
========

Slot s holds the entries of one crossing C with C mod SLOTS = s. The slot
state is listed below, with the storage of each array at the default
sizes.

==============  ================================  ===============  ==============
Array           Contents                          Size (bits)      Storage
==============  ================================  ===============  ==============
occ             slot holds an unreleased list     128              flops
epoch           crossing of the slot, upper bits  128 x 9          flops
tail            last entry of the slot's list     128 x 9          flops
head            first entry, BCID and bcid_err    128 x 22         erc_ram_1r1w
next            next entry of each entry          512 x 9          erc_ram_1r1w
payload         DC, row, hit map, ToT, fine time  512 x 48         erc_ram_1r1w
free list       free entries                      512 x 9          erc_ram_1r1w
BCID table      four BCIDs and their code a line  128 x 55         erc_ram_1r1w
==============  ================================  ===============  ==============

Occupancy, crossing and tail are read and written by every insert in one
cycle, so they are flops. Every other array is behind the RAM wrapper, and
those over 4,096 bits become macros in synthesis.

An entry carries the binary fine-time bin of each pixel from erc_eoc in the
``ft`` field of ``sort_entry_t``, FT_MAX (3) bits per pixel. The arrival
stage keeps the low FT_BITS bits of each and sets the others to 0, and the
sorter group, the output buffer and the late buffer store only those bits. The
payload RAM keeps FT_BITS bits per pixel, packed to 4 x FT_BITS bits on
write and widened again on read, so its word is 36 + 4 x FT_BITS bits, 48 at
the default. Every width from 36 to 48 bits fits one 64-bit tile of the
register file macro per row, so the payload stays four macros of 128 x 64 at
every FT_BITS. The assertion ``a_ft_packed`` of erc_sort_cal checks that the
packing loses no bit of an entry written.

An insert takes an entry from the free list and writes its payload. The
first entry of a slot writes head and BCID and sets occ and epoch. A later
entry writes its index into the next field of the tail. Either way the new
entry becomes the tail. The free list is a FIFO of returned entries in a RAM
with a two-entry head queue. Entries are handed out from a counter until
each has been used once, so the list needs no fill after reset. One insert
and one return can happen in every cycle.

The release pointer R is the next crossing to release, and it starts at the
crossing count less RELEASE - 1 after reset. R moves on when the crossing
count has reached R + RELEASE. If slot R mod SLOTS holds crossing R, the
slot is released: occ is cleared, its tail and crossing are kept, and its
head is read. A slot that holds no entry or another crossing is passed in
one cycle. A release waits while the released slot before it has not
started its walk, and in any cycle in which the arrival stage inserts into
the slot at R, so no entry joins a slot while it is read.

The walk reads payload and next of one entry per cycle. The next field read
from the RAM addresses the following read in the same cycle, and the walk
stops at the tail it kept, so the next field of the tail is never read. The
next released slot starts in the cycle after the last entry of the previous
one is taken. An entry goes back to the free list when the sorter takes it.
The crossing and BCID of the slot go with every entry, together with the
first and last marks.

An entry of crossing C waits at the arrival stage while its slot holds an
earlier unreleased crossing, so a slot never holds two crossings. Slots hold
later crossings only when the release pointer has fallen SLOTS crossings
behind the count, which happens only when erc_enc holds the output back.

Sorter and frames
=================

The insertion sorter holds up to GROUP entries of one slot in order of core
column, then core row. A new entry is placed after every held entry with the
same key, so entries of one core keep their order. A group is complete with
GROUP entries or with the last entry of its slot, so a slot of more than
GROUP entries gives several groups, each sorted, in one frame. The output
buffer holds a second group, and a complete group moves to it in the cycle
the buffer gives its last item. The sorter takes the first entry of the next
group in that cycle, so a long slot passes at one entry per cycle.

The output buffer gives the items below, one per cycle while i_ready is
high. Fields that are not listed are 0.

==========  ====================================================================
Item        Fields
==========  ====================================================================
ITEM_START  bx (16-bit crossing), bcid, late, flags.bcid_err, flags.hist_lost,
            flags.hits_lost
ITEM_HIT    ccol, crow, dc_in_core, row_in_core, hitmap, tot, ft
ITEM_END    none
==========  ====================================================================

The first group of a slot starts with ITEM_START and the last ends with
ITEM_END, so a frame has n + 2 items for n entries.

Slots are released in the order of the crossing count and pass the walk,
the sorter and the output buffer in that order, so frames that are not late
leave in strictly increasing crossing count, modulo 2\ :sup:`16`. A BCR
changes only the BCID labels. Crossings without entries send nothing.

Late frames
===========

Late entries are collected in a late buffer of GROUP entries, and the whole
buffer is loaded into the output buffer as one late frame. A late entry in
the arrival stage joins the buffer in a cycle in which one of the following
holds:

* the buffer is empty;
* the buffer holds entries of the same 16-bit crossing, fewer than GROUP of
  them, and is not loaded into the output buffer in that cycle.

Otherwise the entry waits in the arrival stage, and the whole input with it,
until the buffer has been loaded. An entry that joins an empty buffer opens
a new late frame, which is counted in ``late`` when it is loaded into the
output buffer.

The buffer is loaded only between frames, never between the groups of one.
It goes before a waiting group, except directly after another late frame,
so late entries cannot hold back the released slots. The late frame has
``late`` set, the crossing and BCID of its entries and the flags of that
crossing read at the load. Its hit items follow the order in which the
entries joined the buffer and are not sorted by core. A late frame
therefore holds 1 to GROUP entries of one crossing.

While the output is held back, the late entries of one crossing that arrive
one after another share a frame, so n of them cost n + 2 items rather than
3n. A late entry of another crossing closes the collection, because it
waits until the buffer has been loaded.

Frame flags
===========

The flags of a frame are read from two 512-entry flag arrays, indexed by the
low bits of the crossing, when its first group or its late buffer is loaded
into the output buffer.

``hits_lost`` of crossing C is the ``drop`` bit of the last ``i_xflags`` with
``ts`` equal to C mod 512. erc_guard gives the flags of each crossing about
ten crossings after it, well before its release.

``hist_lost`` marks every crossing from HIST_BACK crossings before a matrix
reset up to the crossing in which it ended. A crossing N is in reset when
i_mat_rst is high in its strobe cycle or in any cycle since the previous
strobe. For each such N the flags of crossings N - HIST_BACK to N are set in
the cycle after its strobe, and at each other strobe the flag of the new
crossing is cleared. erc_tbase holds o_mat_rst high through a periphery
reset, so the first crossing after that reset counts as in reset too. A
frame is flagged when the mark of a crossing within HIST_BACK crossings
after it was made before the frame was loaded. Frames already sent are not
flagged afterwards.

A frame is loaded only while its crossing is less than TABLE crossings
old, because the flag entry of crossing C is reused for crossing C + TABLE.
A late frame, or the first group of a frame, that would be loaded at an age
of TABLE or more is dropped in place of the load, and each of its entries is
counted once in ``drop_age``. The remaining groups of a dropped frame are
dropped in the same way, one per load, and a frame whose first group was
loaded in time is sent whole. A drop takes the place of a load, so the
order of frames and the rule between late and released frames do not
change, and erc_enc sees no trace of the dropped frame.

Output backlog
--------------

The rule above is needed, because nothing else bounds the age at which a
frame is loaded. An entry can join the late buffer at an age of up to
AGE_DROP - 1 (479) crossings. Directly after a late frame, a waiting group
goes first, and the late buffer then waits for the whole of that frame,
which can hold up to ENTRIES (512) entries and takes at least 51 crossings
at one item per cycle, more at the rate of the link. A late entry of age
461 or more that joins in that window would be loaded 512 or more crossings
after its crossing. Released slots can be held back as long, because a late
frame of up to GROUP entries may go between each pair of released frames.

The STREAM top level holds no input that stops the output, but the link
sends at most four words per crossing and drains a large crossing in tens of
crossings. Entries reach erc_sort at ages up to 479 when the end-of-column
FIFOs wait at a busy sorter input, which the STREAM slice at twice the rated
flow shows (``SORT_DROP_AGE`` above 0 in ``make stream-slice``). A crossing
of several hundred region entries, from a cluster or a beam loss below the
storm threshold, gives the long frame. A periphery reset empties every
stage, and the BCR queue only labels frames, so neither adds to the age.
The 2 x 4 core top-level cases hold at most 128 region entries per crossing
and did not reach a load age of TABLE (see the test plan).

Counters
========

The counters are listed below. They saturate, ``i_cnt_clear`` clears them,
and a count that arrives in the cycle of the clear is kept. ``late`` and
``drop_age`` count one cycle after the load or drop.

=========  ======  ===================  ==================================================
Counter    Width   Register             Increment
=========  ======  ===================  ==================================================
frames     32      SORT_FRAMES          ITEM_END taken by erc_enc
late       32      SORT_LATE            late frame loaded into the output buffer
drop_age   32      SORT_DROP_AGE        entry dropped for age, at the input or in a frame
stalls     16      SORT_STALLS          entry held by an occupied slot or a full calendar
eoc_ovf    16      EOC_OVF              not counted here, 0 at the output
seu_corr   1       SEU_CORR             a pulse, counted in erc_cfg (Upsets of the table)
bcid_derr  1       BCID_DERR            a pulse, counted in erc_cfg (Upsets of the table)
=========  ======  ===================  ==================================================

Timing
======

erc_sort is synthesized alone at N_DC of 200 on ASAP7 with the synthesis of
the OpenROAD flow and timed with OpenSTA before placement (make synth-sort,
settings in syn/erc_sort.mk). Setup is checked at the slow corner (WC) and
hold at the fast corner (BC), to register data pins and output ports only,
because clocks are ideal and resets unbuffered before placement. The clock
is clk_per at 2,500 ps. Every other port has an external delay of 20 % of
the period for setup and 5 % for hold (syn/erc_sort.sdc). FSM extraction
does not finish on the round-robin pointer over 200 requests, so it is
turned off and the unit is flattened.

The results are listed below. A path is named by the register or port it
starts from, and its slack is that of the worst path from there.

=======================================  ====================================
Quantity                                 Result
=======================================  ====================================
Cells                                    59,602
Area                                     10,002 um2, RAM macros included
Worst setup slack, registers             1,005.7 ps
Worst setup slack, outputs               584.3 ps (i_bx_count to o_ready)
Round-robin pick, from i_valid           671.7 ps (to o_ready)
Classification, from the arrival stage   967.0 ps (to o_ready)
List walk, from the next RAM             1,931.3 ps (to its read address)
hist_lost marks, to the 512 flags        1,747.4 ps
Worst hold slack                         -2.3 ps (BCID table write enable)
Run time and peak memory                 21 minutes, 0.65 GB
=======================================  ====================================

No path needs a pipeline stage at this clock, so the arrival stage, the
list walk, the arbiter and the flag update keep their structure. The arbiter
is written as two loops over N_DC requests, and synthesis builds them as
trees. The output o_ready has the least margin, because the pick and the
classification both end there. Wire delay is not included, and erc_sort is
laid out only unit by unit (:doc:`release`, section Layout). The BCID table
write enable comes straight from a flop and
misses the hold time of the register file macro by 2.3 ps, which is left to
the hold repair of layout.

These figures were taken on commit a4aef39, before the frame drop of Frame
flags. The drop
adds a 16-bit age compare to the load of the output buffer, beside the
handshake of ``i_ready``, and counts late frames and drops a cycle after
the event, so no counter adder follows the compare.

make synth-sort was run on the tree before the sorter carried fine time and
on the tree with it (commit 2dcd71b), at FT_BITS of 3. The fine time adds 12
bits to the arrival stage and to every entry of the sorter group, the output
buffer and the late buffer, 588 flops in all, and widens the payload within
its four macros. The results are listed below.

=======================================  ==================  ==================
Quantity                                 Without fine time   FT_BITS = 3
=======================================  ==================  ==================
Cells                                    61,254              67,156
Area, RAM macros included                10,224.9 um2        10,987.1 um2
Flops                                    8,839               9,427
Register file macros                     7                   7
Worst setup slack, registers (WC)        990.4 ps            961.3 ps
Worst setup slack, outputs (WC)          612.4 ps            560.3 ps
Worst hold slack (BC)                    -1.7 ps             -1.7 ps
Run time and peak memory                 7 minutes, 0.65 GB  12 minutes, 0.65 GB
=======================================  ==================  ==================

The worst hold path of both runs ends at an address input of the free list
macro and is left to the hold repair of layout.

The figures of commit a4aef39 were also taken before the code of the BCID
table (Upsets of the table). The code adds a 54-bit syndrome, a slot decode
and a 12-bit XOR after the table RAM, ahead of the head RAM and late buffer
inputs, and a check bit tree and a line merge between the BCID subtractor
and the table write data. erc_sort_bcid was synthesized alone with the same
flow, settings and constraints, before and after the change, and timed at
WC. The results are listed below. The unit's output has the external delay
of 20 % of the period, and the path on from it through erc_sort has not been
timed.

=====================================  ==============  ==============
Quantity                               Before          After
=====================================  ==============  ==============
Cells                                  605             2,526
Area, the table macro included         366.1 um2       612.5 um2
Setup slack, table RAM to o_bcid       1,678.7 ps      1,237.8 ps
Setup slack, registers                 1,577.3 ps      1,577.3 ps
=====================================  ==============  ==============

These figures were taken before the overall parity bit of the line code and
the bcid_err flag. The parity bit adds a 28-input XOR to the syndrome, a
seven-input parity for the double error and one bit to each of the twelve
slot compares after the RAM, a tree of six to eight XORs to the check bits
of each slot on the write side, three flops to the line buffer and one bit
to each table line, which uses 55 of the 64 bits of its macro. The flag
adds one flop to the crossing held by the list walk, the late buffer, the
sorter group and the output buffer, and one to each of the 128 slot heads,
which stay flops at 128 x 22 bits. The figures of erc_sort_bcid alone do
not include them.

Verification
============

The unit test and the proof are listed below. Unit tests run with assertions
on and random initial state, and each run ends with a PASS line.

=============  ===============================================================
Test or proof  Contents
=============  ===============================================================
tb_sort        N_DC of 8 at the default sizes against a model of this
               document (make unit-sort). Random traffic with young, late
               and old entries, BCRs every 4 to BCR gap crossings given 1
               to 3 crossings late at phase 5 of the crossing, random
               matrix drop flags and output backpressure. Seeds 31 and 32
               give the BCRs at phase 1 and as little as one crossing
               apart, and must see one arrive as the queue head leaves.
               Then one crossing
               of 40 to 49 entries taken and sent at one entry per cycle,
               ages around the late and drop limits, 20 to 31 late entries
               of one crossing behind a held output, which must leave in at
               most three late frames, a slot stall, a full
               calendar, frames held back until their crossing is TABLE
               crossings old, matrix resets, one crossing in matrix reset
               with late entries on both sides of its reach, three
               periphery resets in mid-traffic and two counter clears.
               Seeds with upsets flip bits of the BCID table, its line
               buffer and one copy of the BCR state after the random phase.
               Every entry carries fine-time bins on the pixels of its hit
               map, which its hit item must carry. A copy with FT_BITS of 1
               takes the same inputs and must keep step in ready, valid,
               item kind and the frame, late, drop and stall counters, its
               hit items equal to those of the full copy with the fine time
               cut to one bit.
sort_lists     Unbounded proof (make formal-sort_lists). Every calendar
               entry is in exactly one place: the list of a slot, the
               pending slot, the walk, the free list or the entries not yet
               handed out. Heads, tails, links and list lengths agree with
               the free list count.
sort_frames    Unbounded proof (make formal-sort_frames). Frames are a start
               item, one or more hit items and an end item, a late frame
               holds at most GROUP hit items, nothing is transferred in
               reset, the walk, sorter and output buffer agree on the
               frame in progress or the frame being dropped, and no frame
               is loaded at an age of TABLE or more.
sort_count     Unbounded proof (make formal-sort_count). Every entry taken
               leaves once as a hit item or is counted once as an age drop,
               at the input or with its frame.
sort_release   Unbounded proof (make formal-sort_release). The release
               pointer, the pending slot and the slot being walked stay
               behind the count in release order and within half its range.
sort_sorter    Unbounded proof (make formal-sort_sorter). A sorter group
               that opens a frame is newer than the frames ahead of it and
               older than the slots behind it.
sort_output    Unbounded proof (make formal-sort_output). A frame start in
               the output buffer is older than every new frame behind it.
sort_order     Unbounded proof (make formal-sort_order). Frames that are not
               late leave in crossing order.
sort_reach     Cover run of the same harness (make formal-sort_reach, 15
               cycles). Two frames in order, a late frame after an ordered
               one, an age drop, a stall on an occupied slot, a stall on a
               full calendar, a frame of two groups, a dropped late frame
               and the dropped second group of a frame are each reached.
=============  ===============================================================

The model takes the arrival time of every entry from the input handshakes.
An entry is handled between the cycle after it is taken and the cycle the
next entry is taken, so the model knows its age at handling within that
window. Every entry must leave once in a frame of its own crossing or be
dropped, and the drop, late and frame counters must match at the end of each
phase. An entry that was too young to be dropped at the input may be
dropped only with its frame, and only if ``drop_age`` stepped after it was
taken in a cycle in which its crossing was TABLE or more crossings old. The
PASS line gives the number of such entries. Frames that are not late must
leave in increasing crossing order and not before their release, and the
item taken before a frame's start item must have been taken while the
frame's crossing was younger than TABLE. BCID, hits_lost and hist_lost are
compared with the model for every frame, and each group of 16 must be in
core order. Ages of 40, 62, 66,
70, 300, 470, 478 to 481, 520, 700 and 62,000 crossings and entries of ages
0 to 3 are sent alone, so their outcome is exact. The held-back frames are
exact too. With the output held, a frame whose load falls due at an age of
TABLE - 1 is sent with its own flags, one due at TABLE is dropped, and a
frame of two groups whose first group was loaded in time is sent whole,
while the late frame and the frame of two groups behind it are dropped. The results of the seeds
are listed below.

========  ==========================================  ========
Seed      Settings                                    Result
========  ==========================================  ========
1         random phase of 1,500 crossings             pass
2         output ready 60 % in the random phase       pass
3         count starts at 64,000, BCR gap 40          pass
4         3,000 crossings, BCR gap 300, ready 85 %    pass
11        0.5 entries per cycle, ready 57 %, which    pass
          overloads the output in the random phase
21        8 RAM, 6 buffer and 9 BCR state upsets      pass
22        5 RAM, 8 buffer and 6 BCR state upsets,     pass
          ready 60 %
23        3 RAM, 3 buffer and 12 BCR state upsets,    pass
          BCR gap 40
24        8 RAM, 8 buffer and 4 BCR state upsets,     pass
          half of the RAM and buffer upsets double
25        6 RAM and 6 buffer upsets, 60 % of them     pass
          double, ready 60 %, BCR gap 40
========  ==========================================  ========

The upset phase of seeds 21 to 25 follows the random phase, with no other
traffic. Each RAM upset flips a random bit of a complete line, 21 to 24
crossings old, in the register file model by a hierarchical deposit, and
then sends an entry of every crossing of the line, two on the slot of the
flipped bit. Each buffer upset flips a random bit of a buffered BCID or of
its check bits, up to the slot last written, right after the write of slot
1 or 2 of a line. Entries of that line's crossings are sent once the line
and the same slot of the next line have been written. Each BCR state
upset flips a random bit of the base, the count or the queue head in one
copy, the copies in turn, while young random traffic and BCRs run. The
copies must agree two cycles later. In seeds 24 and 25 a RAM or buffer
upset is a double upset with the probability given, which flips a second
bit of the same line, or of a buffered slot up to the one last written, at
another line bit. Every frame's BCID and bcid_err are checked against the
model, which takes the BCID of a line with two flips as stored, with
bcid_err set, for every crossing of the line. The ``seu_corr`` pulses of
the phase must equal the entries sent for lines with one flip plus the BCR
state upsets, and the ``bcid_derr`` pulses the entries sent for lines with
two. Seeds 24 and 25 fail unless a frame read a flipped BCID from a line
with two flips and a single upset was made as well. The BCID and bcid_err
of a frame whose crossing has no defined BCID are not checked, because it
can read a line that was never written since power-up.

Four faults were each put into a copy of the tree and run with make
unit-sort. A read that is not corrected failed seed 21 on frame BCIDs. A
vote that passes the first copy failed seed 21 on the vote assertion of
``erc_tmr_reg``, and again on frame BCIDs with that assertion removed. Line
check bits that take the stale code of the slot being written failed seed
1 on frame BCIDs. A report of every table read with a syndrome, instead of
every entry handed on, failed seed 21 on the correction count.

The RTL carries concurrent assertions of the same properties as the proofs:
frames that are not late leave in crossing order, the entries taken less
those sent and dropped equal the entries held inside, and a frame is a start
item, one or more hit items and an end item, with at most GROUP hit items in
a late frame. It also asserts a few of the proofs' invariants at full size:
the rule that completes a sorter group, the free list counts, one load per
late frame, an open frame until its end item, and no load at an age of
TABLE or more (``a_load_age``). The proofs share one
harness (dv/formal/sort_order.sv) at N_DC of 2, four slots and entries,
groups of two, BCR_LAG of 0, release after three crossings, age drop
after six and a table of eight crossings, so that a frame held back for a
few crossings meets the rule of Frame flags. It writes the properties as immediate assertions over its own
auxiliary state. Its environment holds every input entry until taken, keeps
ages from 0 to 7 crossings, starts the count six crossings before its wrap
and lets the strobe come in any cycle. Matrix flags, matrix resets, counter
clears and BCRs are held off, because they only set labels and counters.
ToT and fine time are held at 0, because they only ride along. The
entry count is checked step by step from the empty design after reset, which
equals comparing the totals.

Each unbounded task is a k-induction of length one over invariants of the
design state and of auxiliary state kept by the harness. For every
calendar entry the harness keeps its owner (a slot, the pending slot, the
walk, the free list or unused) and its place in its list, and for every
list its length. The invariants are grouped by task, and a task assumes
only groups that other tasks proved without it, so no proof rests on
itself. The order is proved in steps along the path of a frame: the release
pointer and the walk, then the sorter group, then the output buffer, then
the last frame sent. The groups each task assumes, its solver, run time and
peak memory are listed in the test plan.

The order assertion forgets the last frame once its crossing is 2\ :sup:`15`
crossings behind the count, so that two frames are compared on the 16-bit
count only while they are less than half its range apart. The concurrent
assertion ``a_frame_order`` of erc_sort does the same. This rule alone does
not hold when the output is held back for 2\ :sup:`16` crossings or more. A
frame that waits that long leaves with a crossing that looks only a few
crossings old, and the next frame, released a few crossings later, can then
look older than it. The frames still leave in release order, but the
assertion would fire. The proofs therefore hold the count while any crossing
on the ordered path (the release pointer, the pending and walked slots, the
sorter group and the output buffer) is 32,767 crossings old. erc_enc holding
the output back that long is outside the proofs, as it is outside the age
rule of Frame flags, which also compares ages on the 16-bit count.

Twelve mutants of the erc_sort files (M32 to M43) were drawn against
unit-sort. M34 has left the table, because the late buffer replaced its
line (the reset of the former late entry register). Of the other eleven,
nine fail the test. M40 and M42 change the reset values of the mark
crossing and the mark reset bit of erc_sort_flags, which are read only
after a strobe has loaded them, and dv/mutants/M40_M42_equiv.sby proves both
equivalent by k-induction. The fill draw over both builds added seventeen
rows on the erc_sort files (M152 to M167 and M173), and their state is kept
in the mutant table of the test plan.

=================================
Electrum-ROC Interface
=================================

.. sectnum::

Electrum-ROC reads a hybrid pixel matrix of 400 x 384 pixels (50 x 50 um)
through two clocks from one PLL. The TRIG build buffers every hit for the
trigger latency and sends triggered events on four 64b/66b lanes. The STREAM
build sends every hit, in one frame for each crossing with hits, on the same
lanes. This document specifies what is visible at the ports and registers. The command
code, the register map, the event format and the lane format are given in
their own documents, which belong to this specification:
:doc:`command`, :doc:`registers`, :doc:`event_format` and
:doc:`link_format`.

Parameters
==========

The top level ``erc_top`` has the parameters listed below.

==========  =========  ========  =============================================
Parameter   Range      Product   Meaning
==========  =========  ========  =============================================
N_CCOL      1 to 50    50        core columns of 8 pixel columns (4 DCs)
N_CROW      1 to 48    48        core rows of 8 pixel rows
TAG_BITS    2 to 6     6         2\ :sup:`TAG_BITS` tags in flight
EOC_GROUP   1 or more  8         buffers per group of reset and broadcast copies
FT_BITS     0 to 3     3         fine-time bits per pixel, 0 builds no fine time
==========  =========  ========  =============================================

EOC_GROUP sets only how resets and broadcasts are copied along the matrix
foot (:doc:`microarchitecture`). The periphery reset and the sweep
descriptor are copied to groups of EOC_GROUP end-of-column buffers, and the
matrix reset and the broadcast to groups of EOC_GROUP / 4 core columns,
rounded up. Nothing seen at the ports depends on it.

Ports
=====

The ports of ``erc_top`` are listed below. Pixel arrays are indexed
``[row][column]`` with ``8 * N_CROW`` rows and ``8 * N_CCOL`` columns.

=============  ===  =================================  ==========================================
Port           Dir  Width                              Description
=============  ===  =================================  ==========================================
i_clk_per      in   1                                  periphery clock, 400 MHz
i_clk_bx       in   1                                  crossing clock, 40 MHz, edges aligned
i_rst_per_n    in   1                                  periphery reset, active low
i_rst_bx_n     in   1                                  matrix reset, active low
i_disc         in   8*N_CROW x 8*N_CCOL                discriminator of each pixel
i_ft           in   8*N_CROW x 8*N_CCOL x FT_BITS      Gray-coded fine time of each pixel
o_inj          out  8*N_CROW x 8*N_CCOL                injection enable of each pixel (level)
o_cal          out  1                                  calibration strobe to the front ends
i_cmd          in   4                                  command nibble, one per crossing
o_lane         out  4 x 32                             lane words, one per crossing per lane
=============  ===  =================================  ==========================================

Both resets are asserted asynchronously and released synchronously inside,
through a two-flop synchronizer and two rows of a reset tree in their own
domain (Resets in :doc:`microarchitecture`).
The rising edges of the two clocks coincide, and clk_per is exactly ten times
clk_bx.

``i_ft`` is a flat vector in which the code of the pixel in row r and column
c occupies bits ``(r * 8 * N_CCOL + c) * FT_BITS`` upwards, the same order as
``i_disc`` with FT_BITS bits per pixel. With FT_BITS = 0 the port is one
unused bit wide, because a port cannot have zero width, and the design
holds no fine-time flop.

Timing at the ports
===================

Crossing n is the n-th rising edge of i_clk_bx. Every input is sampled at
clk_bx rising edges, and every output changes at them.

Pixel hits
----------

A pixel has a hit in crossing n when i_disc is sampled high at edge n and
was sampled low at edge n - 1. Its ToT code is the number of consecutive
edges at which it is sampled high, saturating at 15. A pixel whose input
stays high after saturation gives no new hit until it has been sampled low.
A masked pixel (configured mask or auto-mask) gives no hit, and a mask set
during a pulse ends the pulse at that point, with the ToT counted so far.

Fine time
---------

The front end of each pixel gives the phase of its leading edge within the
crossing as a Gray code of FT_BITS bits on ``i_ft``. Bin b (0 is the
earliest, 3.125 ns wide at FT_BITS = 3) is given as b XOR (b >> 1). The code
is sampled with ``i_disc`` and is valid at the edge at which i_disc is first
sampled high, and the chip ignores it at every other edge.

A hit in crossing n carries the bin whose code was sampled at edge n when
i_disc was sampled low at edge n - 1. A hit whose input was already high at
edge n - 1 has no valid code and carries bin 0, the bin of an edge that came
before the crossing began. This holds for a pixel unmasked (configured mask
or auto-mask) while its input is high, and for a hit at edge b + 5, the
first sample after a matrix reset that ended at b, which only STREAM sends
(Crossing count). An injected pulse carries the code that its front end
gives.

The chip decodes the Gray code at the end of column and sends the bin in
binary after the hit's ToT when the ft_en bit of CTRL was set at the start
of the event or frame (:doc:`event_format`). FT_EN changes only which
events and frames carry fine time, never which hits are stored or sent.

Triggers and events
-------------------

A trigger symbol carries a 4-bit pattern. Pattern bit k (bit 0 belongs to
the first nibble) of a symbol whose nibble k is sampled at edge n\ :sub:`k`
triggers crossing

  x = n\ :sub:`k` - (LATENCY - 8)

where LATENCY is the register of that name (legal values 24 to 511). An
accepted trigger covers the crossings x to x + W - 1, where W is the WINDOW
register when the trigger is accepted. Its event has one frame per covered
crossing, and frame f holds every pixel hit of crossing x + f that was
stored, in the order given in :doc:`event_format`.

Triggers are taken in order. A trigger closer than SPACING crossings to the
last accepted trigger is rejected for spacing, so SPACING values 0 and 1
reject none. A trigger that finds
2\ :sup:`TAG_BITS` tags in flight is rejected for capacity. A rejected
trigger still produces an event, with its flag and no frames. Events leave
in trigger order, one for each trigger that entered the 128-entry event
queue. A trigger that finds the queue full is counted, and the number lost
is reported in the next event.

The readout of a frame takes 3 + N crossings, where N is the largest number
of region entries (the hits of one 2 x 2 pixel region in one crossing) that
one double column (DC) holds for the frame's crossing, and an event takes
one crossing more after its last frame. The event builder
takes one region entry per clk_per cycle, ten per crossing, so a frame of E
entries takes at least E / 10 crossings. A window of W frames without hits
therefore sustains a trigger every 3W + 1 crossings (4 at W = 1, 25 at
W = 8). A higher trigger rate fills the tags, and triggers are then
rejected for capacity.

The BCID of crossing x is (x - b) mod 4096, where b is the edge that sampled
the first nibble of the latest BCR symbol at or before x. The rule holds
however many BCR symbols arrive within one latency. A matrix reset does not
disturb BCIDs. A periphery reset clears the BCR history, so until the first
BCR after it the BCID of crossing x is C(x) mod 4096, where C is the
crossing count given below. An event for a crossing x from before a
periphery reset that ends at edge e (Crossing count) takes the count
C(x) = C(e + 3) - (e + 3 - x), counted back from the first edge at which C
is defined again. The same rules give the BCID after the reset at power-up.

The BCIDs are kept in a table whose code corrects one upset bit of a line
and detects two. An event whose BCID was read from a line with two upset
bits carries that BCID as read and the bcid_err flag, and the read is
counted in BCID_DERR (:doc:`registers`).

Crossing count
--------------

Both builds keep a 16-bit crossing count C(n) of edge n. STREAM sends it
with every frame, and TRIG shows it only through the BCID. Edge numbers
here only enter as differences, so any fixed numbering of the i_clk_bx edges
can be used. C is tied to the edges by the rules below.

* C(n + 1) = C(n) + 1 modulo 65536 at every edge at which C is defined.
* A matrix reset alone never changes C.
* After a periphery reset, C is defined from edge e + 3. The reset ends at
  edge e, the last edge at which ``i_rst_per_n`` is sampled low or the
  seventh edge after the first one, whichever is later. A periphery reset
  shorter than eight edges is held inside until edge e. At power-up the
  periphery reset must be sampled low at eight or more edges, because the
  hold starts from an unknown state, and a shorter power-up reset ends
  anywhere from its last low edge to the seventh edge after its first.
* Between two periphery resets ``i_rst_per_n`` must be sampled high at two
  or more edges, because the hold learns of a reset through a synchronizer.
  A low pulse that is sampled at no edge still resets the periphery, and
  that reset ends at the third edge after the pin rises.
* If ``i_rst_bx_n`` is sampled low at edge e or later, C(e + 3) is 1.
  Otherwise C(e + 3) is the number from 1 to 512 that equals M(e + 3)
  modulo 512.

M(n) is the 9-bit matrix timestamp of edge n. It also counts one per edge
modulo 512, and only a matrix reset sets it. When the last edge at which
``i_rst_bx_n`` is sampled low is b, the matrix leaves reset after edge
b + 4. M(b + 4) is C(b + 4) modulo 512 if C is defined at edge b + 3, and 0
if it is not, and pixel inputs are sampled again from edge b + 5. In TRIG
the flush that follows the reset frees the hits of edge b + 5 and counts
them in HITS_ACCEPTED and DROP_FLUSH, so events hold hits from edge b + 6.
A low pulse of ``i_rst_bx_n`` that is sampled at no edge resets the matrix,
with b the last edge before the pulse.

The cases that follow from these rules are listed below.

=========================================  =====================================================
Reset                                      Crossing count afterwards
=========================================  =====================================================
Both resets, ending at edge R              C(n) = n - R - 2, so C(R + 3) = 1
Both resets, periphery ending at e and     C(n) = n - e - 2, so C(e + 3) = 1
matrix at b > e
Both resets, periphery ending at e and     C(n) = n - b - 4
matrix at b from e - 512 to e - 2
Both resets, periphery ending at e and     C(n) = n - b + 508, so C(e + 3) = 512
matrix at b = e - 1
Matrix reset alone                         unchanged
Periphery reset alone, ending at e         C(n) = C'(n) - 512 k from edge e + 3, where C' is the
                                           count without the reset and k is chosen so that
                                           C(e + 3) lies in 1 to 512
=========================================  =====================================================

Calibration
-----------

Each calibration command sets o_cal high for one clk_bx cycle, at the time
given in :doc:`command`. Pulses of two commands that fall in adjacent
crossings join into one longer pulse. A front end injects a pulse into each
pixel whose o_inj is high.

Command slips
-------------

The command decoder moves its lock after a nibble slip of the command input
and loses it after a burst of errors over two syncs. Symbols decoded between
the last good sync and that move or loss may have been misaligned windows
(:doc:`command`). Every move and loss therefore sends a CMD_SLIP error block
with the crossing count of the last good sync, the crossings from it to the
declaration and the kinds of command that acted in between
(:doc:`link_format`). A slip and a slip back within one sync interval leave
the lock in place. When such an interval held an invalid symbol and a
command acted in it, the decoder sends a CMD_SLIP block with the held bit
set at the next sync. A bit error marks the interval in the same way, so at
a bit-error rate of 1e-4 about 5 % of the intervals with a command are
reported. In the TRIG build, every event of a trigger accepted in a reported
interval whose end item has not yet been built carries the cmd_slip flag.
Events of the interval that have already left, and the empty events of
rejected triggers, are reported by the error block alone.

Lanes
-----

Each lane carries one 32-bit word per crossing, taken from o_lane at the
clk_bx edge. While the periphery is in reset the lane words are 0.

Resets of one domain
====================

Either reset may be asserted alone at any time. The outcome is given below.

=================  ===========================================================
Reset              Outcome
=================  ===========================================================
i_rst_bx_n alone   Regions, masks and DC buses return to their reset state
                   and pixel inputs are ignored. Every sweep is reported done
                   with no data. The command input, the periphery and the
                   lanes keep running, and events already in the periphery
                   leave unchanged. The hits that the reset wipes are
                   counted in no counter. Every event whose window starts
                   before edge b + 6 (Crossing count) carries the
                   history-lost flag, whether it was in flight or triggered
                   later. A pixel configuration request written during the
                   reset waits and is sent after it (:doc:`registers`).
i_rst_per_n alone  The matrix keeps its configuration and keeps recording,
                   and every region frees its entries while the reset lasts.
                   No command is accepted and the lanes carry 0. Events in
                   flight are lost. After the reset the command decoder
                   must lock again and the registers hold their reset
                   values. Pixel hits sampled at edges up to e + 4 are
                   freed, where e is the edge at which the reset ends
                   (Crossing count), and hits from edge e + 5 are recorded.
                   Every event whose window starts before edge e + 5
                   carries the history-lost flag and holds only the hits of
                   its crossings from e + 5 on.
=================  ===========================================================

The periphery restarts with a flush at the first counted crossing, edge
e + 3, and its history-lost point lies two crossings later (:doc:`trigger`),
which gives edge e + 5. The flush is broadcast at the crossings of edges
e + 3 and e + 4, so the hits of edge e + 4 are freed with the others and
never sent.

The counters restart with the periphery reset, and they count part of the
hits that the reset freed. A hit sampled at an edge from e - 3 to e + 4 is
counted in HITS_ACCEPTED and in DROP_FLUSH, a hit sampled at edge e - 4 in
DROP_FLUSH alone, and a hit sampled earlier in neither. Hits from edge e + 5
on are counted as in normal operation. After a low pulse sampled at no edge,
DROP_FLUSH also counts the earlier hits that the reset frees.

No port accepts a transfer while the logic behind it is in reset. The first
command symbol that can act after a periphery reset is the first symbol
decoded after the command decoder has locked again.

Requests that meet
==================

Where two requests can meet on one resource, the outcome is fixed as listed
below.

========================================  =====================================================
Case                                      Outcome
========================================  =====================================================
Counter clear and increment in one cycle  The counter restarts from that cycle's increment.
Register write and read in one frame      Frames act in arrival order, so a read after a
order                                     write returns the written value.
Latency or window write with triggers     The change acts at once for new triggers. Waiting
in flight                                 entries are flushed, triggers in flight keep their
                                          window, and the history-lost point moves.
Auto-mask by the guard and a pixel        Auto-mask bits are separate from the configured
configuration write                       mask. A configuration write never changes them. When
                                          a clear of auto-mask bits meets a set in the same
                                          crossing, the bit stays set.
Readback, status and error blocks on      Readback blocks and guard blocks take turns within
one lane                                  the control-block cap.
Trigger and register frame symbols        A trigger symbol may stand between the symbols of a
                                          frame and acts at once.
========================================  =====================================================

STREAM build
============

The STREAM build has no trigger. Every pixel hit that the matrix stores is
sent in the frame of its own crossing, in the frame format of
:doc:`event_format`. The sections above hold for STREAM except where this
section says otherwise.

Parameters and ports
--------------------

The top level ``erc_stream_top`` has the parameters listed below.

==========  =========  ========  =============================================
Parameter   Range      Product   Meaning
==========  =========  ========  =============================================
N_CCOL      1 to 50    50        core columns of 8 pixel columns (4 DCs)
N_CROW      1 to 48    48        core rows of 8 pixel rows
EOC_GROUP   1 or more  8         end-of-column FIFOs per reset and broadcast copy
FT_BITS     0 to 3     3         fine-time bits per pixel, 0 builds no fine time
==========  =========  ========  =============================================

Its ports are those of ``erc_top``, with the same names, widths and timing:
``i_clk_per``, ``i_clk_bx``, ``i_rst_per_n``, ``i_rst_bx_n``, ``i_disc``,
``i_ft``, ``o_inj``, ``o_cal``, ``i_cmd`` and ``o_lane``. Fine time follows
the rules of the TRIG build, and each frame carries it when ft_en was set
at the start of the frame.

Crossing count
--------------

Every frame carries the crossing count C(n) of the edge n at which its pixel
hits were sampled, so a hit sampled at edge n is in the frame with crossing
C(n). Frames leave in
the order of C, and late frames (:doc:`event_format`) are the only frames
out of that order.

The sorter keeps the flags and the BCID of a crossing for BCID_TABLE (512)
crossings. A region entry that reaches the sorter SORT_AGE_DROP (480) or
more crossings after its crossing, and every region entry of a frame that
has not been loaded for sending BCID_TABLE crossings after its crossing, is
not sent and is counted once in SORT_DROP_AGE. A frame whose first region
entries were loaded in time is sent whole. Such drops need the output held
back by the link for tens of crossings behind an input backlog of hundreds
(:doc:`sort`).

BCID
----

The BCID of a frame is (C - C\ :sub:`b`) mod 4096, where C is the frame's
crossing count and C\ :sub:`b` is the crossing count of the edge that
sampled the first nibble of the latest BCR symbol whose C\ :sub:`b` is at or
before C in time, across the wrap of the count. Before the first BCR after
a periphery reset, C\ :sub:`b` is 0, so the BCID is C mod 4096, as in
TRIG. A matrix reset does not disturb BCIDs. A frame whose BCID was read
from a table line with two upset bits carries that BCID as read and the
bcid_err flag in a full header, as in TRIG.

Commands
--------

STREAM decodes every command symbol as TRIG does, with the lock and error
counts of :doc:`command`. The action of each symbol is listed below.

=============  ================================================================
Symbol         Action in STREAM
=============  ================================================================
TRIGGER        none, and it is not counted
BCR            sets the BCID reference for the frames that follow
ECR            none
SYNC           command lock and the BCID check of the guard, as in TRIG
CAL            calibration pulse, as in TRIG
register       register write or read, as in TRIG
IDLE           none
=============  ================================================================

Registers
---------

STREAM has the register map of :doc:`registers`. The registers of the
trigger and the event builder read 0 or have no effect, DROP_ALIAS counts
the pixel hits freed at the region age limit, DROP_PURGE those of storm
crossings, and the sorter counters SORT_FRAMES to SORT_STALLS are added. The
registers document lists the differences in its STREAM section.

Storms and noisy pixels
-----------------------

The guard finds storm crossings as in TRIG. Every hit of a storm crossing is
freed in its region and counted in DROP_PURGE, so a storm crossing sends no
frame, and each storm start sends a STORM error block. Storm crossings are
left out of the rate counters. Hot and stuck regions are auto-masked,
counted against the budget and reported in error blocks as in TRIG.

Lanes
-----

The lanes carry the frame stream in data blocks, packed and filled as events
are in TRIG, together with readback, error, status and alignment blocks
under the same rules (:doc:`link_format`). Every frame ends with a chunk
shorter than 64 bits, so a partial block closes with fill FLUSH_TIMEOUT
cycles after the last frame. While the periphery is in reset the lane words
are 0.

Resets of one domain
--------------------

The outcome of a reset of one domain alone in STREAM is given below.
Crossings are named by their count C.

=================  ===========================================================
Reset              Outcome
=================  ===========================================================
i_rst_bx_n alone   Regions, masks and DC buses return to their reset state.
                   Pixel inputs sampled at edges s to b + 4 are ignored,
                   where s and b are the first and last edges at which the
                   input is sampled low. The crossing count runs on.
                   A frame of a crossing from C(s) - STR_AGE_MAX (384) to
                   C(b) + 4 carries the hist_lost flag unless erc_sort
                   released it before the reset started. A crossing is
                   released SORT_RELEASE (64) crossings after it, so every
                   frame of such a crossing from C(s) - 56 on carries the
                   flag, and an earlier one carries it only when it was
                   held back (a late frame or a backlog at erc_sort).
i_rst_per_n alone  The matrix keeps its configuration and keeps recording,
                   and every region frees its entries while the reset lasts.
                   Pixel hits sampled at edges up to e + 2 are not sent,
                   where e is the edge at which the reset ends, as in TRIG,
                   and hits from edge e + 3 are recorded. Frames in
                   the periphery are lost, no command is accepted and the
                   lanes carry 0. The crossing count continues as given
                   above. The first frame after the reset has a full
                   header, and the frame of crossing C(e + 3) carries the
                   hist_lost flag, as after a matrix reset that ends there.
=================  ===========================================================

The counters restart with the periphery reset, and they count part of the
hits that the reset freed. A hit sampled at an edge from e - 3 to e + 2 is
counted in HITS_ACCEPTED and in DROP_FLUSH, a hit sampled at edge e - 4 in
DROP_FLUSH alone, and a hit sampled earlier in neither. After a low pulse
sampled at no edge, DROP_FLUSH also counts the earlier hits that the reset
frees.

A periphery reset sampled low at one to seven edges is held inside to
the seventh edge after its first low edge in both builds. Its first flush
frees every entry of the regions at once, and the counts of that flush must
reach the periphery while it is still in reset, or DROP_FLUSH would also
count hits from before edge e - 4. A second reset that starts while the
first is held restarts the eight edges from its own first low edge.

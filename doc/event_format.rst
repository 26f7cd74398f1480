==========================
Electrum-ROC Event Format
==========================

.. sectnum::

erc_enc turns the items of erc_evb into one bit stream per event. Every
field is written most significant bit first, and the stream is read in the
same order. Bits are shown here in the order they are sent, so the code
``01`` is a 0 bit followed by a 1 bit.

Event layout
============

An event is a header, zero or more frames, an event-level stop bit and a
trailer. An accepted event with window W has exactly W frames, numbered 0 to
W - 1 in crossing order. A rejected event has no frames. A frame is a list of
core records followed by an end-of-frame code. The grammar is given below.

.. code-block:: text

   event   := header [ "00" options ] { "1" frame } "0" trailer
   frame   := { core } "00"
   core    := address tree { [ tot ] [ ft ] }

The symbols that a decoder reads at each point are listed below.

================  ======  ==============================================
Position          Code    Meaning
================  ======  ==============================================
event start       0       header follows
event start       1       fill, skip to the next 64-bit block boundary
after header      00      the option field follows
after header      1       a frame starts
or options or     0       the trailer follows (not ``00`` directly after
a frame                   the header)
inside a frame    1       core in the same core column as the last one
inside a frame    01      core in a higher core column
inside a frame    00      end of frame
================  ======  ==============================================

Header
======

The header is 38 bits and starts with the 0 bit that marks an event. Its
fields are given below in transmission order.

=========  =====  ===================================================
Field      Bits   Contents
=========  =====  ===================================================
start      1      always 0
tot_drop   1      1 when the core records of this event carry no ToT
label      8      trigger label of the event queue entry
bcid       12     BCID of the triggered crossing
trig_cnt   16     trigger count, full width
=========  =====  ===================================================

``tot_drop`` is the value of ``i_tot_drop`` when erc_enc takes the start
item, and it holds for the whole event. The BCID is read from the BCID table
of erc_trig, whose code corrects one flipped bit of a table line and detects
two. When the line read for the event holds a detected double error, the
BCID field carries the value of its slot as read, without correction, and
the trailer carries the bcid_err flag.

Option field
============

An event whose header is followed by ``00`` carries the 4-bit option field
below, sent most significant bit first. The code is free in release 1.0,
because an event with no frames is rejected and its trailer is extended, so
``00`` never follows a header there. An event without options is read with
the release 1.0 rules.

=========  =====  ========================================================
Bits       Width  Contents
=========  =====  ========================================================
3:2        2      reserved, sent as 0
1:0        2      fine-time bits per hit pixel (FT_BITS, 1 to 3)
=========  =====  ========================================================

erc_enc sends the option field when the ft_en bit of CTRL is set as it
takes the start item, the same instant at which tot_drop is taken, and that
value holds for the whole event. A write of ft_en therefore never splits an
event. A build with FT_BITS = 0 never sends it. A decoder rejects an event
whose reserved bits or fine-time width are not as listed.

Core records
============

Cores of a frame are sent in ascending core column, and within a column in
ascending core row. Only cores with at least one pixel hit are sent. A core
record is the address, the quad-tree code of its 8 x 8 hit map and, for
every hit pixel, its ToT unless ``tot_drop`` is set and its fine time when
the event has options.

Core address
------------

The address is relative to the previous core of the same frame. At the start
of each frame the previous core is taken as column 0, row -1. With the
previous core at (c\ :sub:`p`, r\ :sub:`p`) and this core at (c, r) the
address is coded as follows.

=================  =============================================
Case               Code
=================  =============================================
c = c\ :sub:`p`    ``1``, EG1(r - r\ :sub:`p` - 1)
c > c\ :sub:`p`    ``01``, EG0(c - c\ :sub:`p` - 1), EG1(r)
=================  =============================================

EGk(v) is the Exp-Golomb code of order k. With u = v + 2\ :sup:`k` and n
the number of significant bits of u, it is n - k - 1 zero bits followed by
the n bits of u. Examples are given below.

=====  =======  ========
v      EG0(v)   EG1(v)
=====  =======  ========
0      1        10
1      010      11
2      011      0100
3      00100    0101
6      00111    001000
=====  =======  ========

The longest address on a 50 x 48 core matrix is 23 bits.

Quad-tree code
--------------

Pixel (x, y) of a core is pixel column ``8*ccol + x`` and pixel row
``8*crow + y``, with x = 2 * dc_in_core + (p % 2) and y = 2 * row_in_core +
p / 2 for hit map bit p of a region. A square of side 8, 4 or 2 is split into
four children with index ``2*ybit + xbit``, where xbit and ybit select the
upper half in x and y. Child 0 is the lower left, child 1 is to its right,
child 2 is above it, and child 3 is diagonal.

The code is written depth first. For a square its 4-bit child mask is sent
(bit i set when child i holds a hit), then the code of each non-empty child
in index order. A 2 x 2 square ends the recursion, because its child mask is
its pixel map, which is the region hit map. Children are visited in index
order, and this visit order is the tree order of pixels.

A child mask m is never zero. It is coded in two steps, first for the left
column (bits 0 and 2) against the right column (bits 1 and 3), then within
each non-empty column for the lower bit against the upper bit. Each step
sends ``0`` when only the first is set, ``10`` when only the second is set
and ``11`` when both are set. The 15 codes that result are listed below.

=========  ========  =========  ========
m (3:0)    Code      m (3:0)    Code
=========  ========  =========  ========
0001       00        1001       11010
0010       100       1010       1011
0011       1100      1011       11011
0100       010       1100       111010
0101       011       1101       111110
0110       11100     1110       111011
0111       11110     1111       111111
1000       1010
=========  ========  =========  ========

A core with one hit pixel has a tree code of 6 to 12 bits, and a full core
has 126 bits.

ToT and fine time
-----------------

The tree code is followed by one hit field for every hit pixel, in tree
order. Without options the hit field is the 4-bit ToT value, or nothing when
``tot_drop`` is set. With options each hit field is the ToT followed by the
fine time, a binary bin of FT_BITS bits (:doc:`interface`), or the fine time
alone when ``tot_drop`` is set. The ToT value is the region's ToT field of
the pixel, and ``4'hF`` is the saturation code.

Trailer
=======

The trailer is one bit when the event is clean, which means that dropped,
evq_lost and every flag are zero. Its layouts are given below.

=========  =====  ========================================================
Field      Bits   Contents
=========  =====  ========================================================
extended   1      0 for a clean event, and the trailer ends here
flags      11     evt_flags_t, bit 10 first
dropped    16     pixel hits counted and not sent (markers and truncation)
evq_lost   16     triggers lost to a full event queue before this one
=========  =====  ========================================================

The flags are listed below, with the conditions that set them.

====  ============  ===========================================================
Bit   Flag          Set when
====  ============  ===========================================================
10    bcid_err      the BCID was read from a BCID table line with a detected
                    double error
9     cmd_slip      the trigger was accepted in a sync interval that a slip
                    report of the command decoder named before the end of
                    the event was built (:doc:`interface`)
8     rej_spacing   the trigger was rejected for spacing
7     rej_capacity  the trigger was rejected for capacity
6     hist_lost     the tag was in flight at a flush or a matrix reset, or
                    the window starts before the history-lost point
                    (:doc:`trigger`)
5     hits_lost     pixel hits of a window crossing were dropped in the
                    matrix because a region and its pool were full
                    (DROP_FULL)
4     storm         a window crossing was a storm crossing (:doc:`guard`),
                    and the pixel hits that the sweeps of the event read are
                    counted in dropped and not sent
3     evq_ovf       evq_lost is not zero
2     col_ovf       a region entry would take the event's pixel hits in its
                    double column above COL_LIMIT, and from that entry on
                    the column's hits of the event are counted in dropped
1     trunc         a region entry would take the event's forwarded pixel
                    hits above HIT_LIMIT and was counted in dropped
0     timeout       the event builder waited EVB_TIMEOUT crossings for an
                    item of the event and aborted the sweep
====  ============  ===========================================================

The trailer does not carry the hit count. The number of pixel hits of an
event is the number of hit pixels in its core records, and erc_evb forwards
exactly that number in the hits field of its end item.

Chunks and fill
===============

erc_enc gives the stream in ``enc_chunk_t`` chunks of 0 to 64 bits, left
aligned with the first bit in bit 63. Every event starts at the first bit of
a chunk and ends with a chunk shorter than 64 bits. An event that fills its
last chunk is followed by a chunk of 0 bits, so the link always sees the end
of an event.

The link packs chunks back to back into 64-bit data blocks. Where a block has
no more event data, the link fills it with a 1 bit followed by any bits, so a
decoder that finds a 1 bit where an event may start skips to the start of
the next data block.

Decoded text form
=================

A decoded event is written as lines of text, which the reference model and
the testbenches compare. Numbers are decimal, except the flags, which are
three hexadecimal digits of evt_flags_t (section Trailer) in lower case.
The lines are given below.

==================================================  ==============================
Line                                                Written
==================================================  ==============================
``EVENT <label> <bcid> <trig_cnt> [<ft_bits>]``     once, from the header and options
``FRAME <index>``                                   for every frame, from 0
``HIT <pixel column> <pixel row> <tot> [<ft>]``     for every hit pixel
``END <hits> <dropped> <evq_lost> <flags>``         once, from the trailer
==================================================  ==============================

HIT lines follow stream order, that is core order and then tree order within
a core. Pixel coordinates are global. ``<tot>`` is ``-`` when ``tot_drop`` is
set. ``<ft_bits>`` and ``<ft>`` are written only for an event with options,
the first as the option field's fine-time width and the second as the bin
of the hit. ``<hits>`` is the number of HIT lines of the event, and a clean trailer
gives ``0 0 000``. As an example, a window-1 event with label 9, BCID 100,
trigger count 7 and one 2 x 2 cluster at pixel columns 6 and 7, rows 0 and 1
(core 0, 0, region in DC 3, row 0), with ToT 3, 4, 5 and 6, decodes as below.

.. code-block:: text

   EVENT 9 100 7
   FRAME 0
   HIT 6 0 3
   HIT 7 0 4
   HIT 6 1 5
   HIT 7 1 6
   END 4 0 0 000

Its bits are ``0 0 00001001 000001100100 0000000000000111`` (header),
``1`` (frame), ``1 10`` (core 0, 0), ``100 100 111111`` (tree),
``0011 0100 0101 0110`` (ToT), ``00`` (end of frame), ``0`` (stop) and
``0`` (clean trailer), 74 bits in all.

Bit budget
==========

The budget below is for the 48-column slice (N_CCOL = 6, N_CROW = 48) at
75 kHz per pixel, window 1, with Poisson clusters of four pixels at random
offsets, 34.6 pixel hits per event on average. It is an estimate. The
figure that counts is the one that the reference model measures on the
same slice with window 1 over 50,000 crossings (``make targets``,
:doc:`reference_model`), which :doc:`release` gives.

==========================  =================  ==================
Bits per event              2 x 2 clusters     1 x 4 column
==========================  =================  ==================
Cores per event             10.6               11.6
Core addresses              82                 82
Tree codes                  157                156
ToT                         137                138
Header, frame and trailer   43                 43
Bits per pixel hit          12.2               12.2
Bits per pixel hit, no ToT  8.2                8.2
==========================  =================  ==================

The event overhead for window 1 is 43 bits (38 header, 1 frame start, 2 end
of frame, 1 stop, 1 trailer). Each further frame of a wider window adds
3 bits, and an extended trailer adds 43 bits. Fine time adds the 6-bit option
code to each event and FT_BITS bits to each pixel hit, about 15.2 bits per
pixel hit in all at FT_BITS = 3. The measured figure and the highest hit
rate at which the link carries it are given in :doc:`reference_model`.

STREAM frames
=============

The STREAM build sends one frame for every crossing with at least one pixel
hit, in the order of the 16-bit crossing count, with flagged late frames as
the only exception. A frame that erc_sort cannot load for sending within
BCID_TABLE (512) crossings of its crossing is not sent, and its region
entries are counted in SORT_DROP_AGE (:doc:`registers`), so the flags and
BCID of every frame sent are those of its own crossing. erc_enc writes frames with the core records, quad-tree
code and ToT of the TRIG event format, and the link carries them in the same
chunks and fill. Frames are written back to back. The grammar is given
below.

.. code-block:: text

   stream  := { frame | fill }
   frame   := "0" header { "1" core } "0"
   header  := "1" EG0(delta - 1)
            | "0" tot_drop crossing bcid flags
            | "1" "00000000" options tot_drop crossing bcid flags
   core    := ccol crow tree { [ tot ] [ ft ] }

Frame header
------------

A frame starts with a 0 bit. The header that follows is an increment
header, a full header or a full header with options.

The increment header is a 1 bit and EG0(delta - 1), where delta is the
crossing count of this frame less that of the previous frame, modulo 65536.
The frame's BCID is the previous frame's BCID plus delta, modulo 4096, and
its tot_drop is that of the previous frame. Its flags are zero.

The full header is a 0 bit and the fields below, in transmission order.

=========  =====  ===================================================
Field      Bits   Contents
=========  =====  ===================================================
tot_drop   1      1 when the core records of this frame carry no ToT
crossing   16     crossing count of the frame's crossing
bcid       12     BCID of the frame's crossing
flags      4      bcid_err, late, hist_lost and hits_lost, bcid_err first
=========  =====  ===================================================

The full header with options starts with a 1 bit and eight 0 bits, a code
that no increment header gives, because EG0(delta - 1) has at most seven
leading zeros for delta up to FRAME_DELTA_MAX. The 4-bit option field of the
TRIG format follows, and then the fields of the full header. erc_enc takes
ft_en once per frame, as it takes tot_drop, and writes every full header of
a frame with fine time in this form. An increment header takes the options
of the previous frame.

erc_enc writes an increment header only when all of the following hold, and a
full header otherwise:

* a frame has been written since the periphery reset;
* delta is 1 to FRAME_DELTA_MAX (255);
* the BCID equals the previous frame's BCID plus delta, modulo 4096;
* tot_drop and ft_en equal those of the previous frame;
* every flag is zero;
* fewer than FRAME_FULL_PERIOD - 1 (31) increment headers have been written
  since the last full header.

The previous frame is the frame written just before, late or not. A BCR, a
late frame, a gap of more than 255 crossings and every 32nd frame therefore
give a full header, and a decoder can start at any full header.

The flags are defined below.

==========  ==============================================================
Flag        Set when
==========  ==============================================================
bcid_err    The BCID of the frame was read from a line of the BCID table
            of erc_sort with a detected double error. The bcid field then
            carries the value of the slot as read, without correction.
late        The frame's hits reached erc_sort after the crossing's slot
            was released (SORT_RELEASE crossings after the crossing). A late
            frame holds 1 to SORT_GROUP (16) region entries of one crossing
            and may be out of crossing order.
hist_lost   The crossing lies from STR_AGE_MAX crossings before the start
            of a matrix reset up to the crossing at which it ended, so hits
            of the crossing may have been wiped.
hits_lost   The status chain reported pixel hits of the crossing dropped
            in the matrix because a region buffer was full.
==========  ==============================================================

Core records in frames
----------------------

Each core record starts with a 1 bit, and a 0 bit ends the frame. The core
address is absolute, 6 bits of core column and 6 bits of core row, followed
by the quad-tree code and the hit fields exactly as in the TRIG format. Within a frame, cores are in ascending core column and
then core row, except where the crossing held more than SORT_GROUP (16)
region entries. Such a frame is written as several groups, each of at most
16 entries and sorted, so a core can appear in more than one record of the
frame. The records of a late frame are in the order in which its entries
reached erc_sort. Late entries of one crossing that reach erc_sort one after
another while the output is held back share one late frame, by the rule of
the late buffer in :doc:`sort`. A decoder takes the union of the records.

Decoded text form of frames
---------------------------

A decoded frame is written as the lines below, which the reference model and
the testbench compare. The flags are one hexadecimal digit with bcid_err in
bit 3, late in bit 2, hist_lost in bit 1 and hits_lost in bit 0.

==================================================  ==============================
Line                                                Written
==================================================  ==============================
``FRAME <crossing> <bcid> <flags> [<ft_bits>]``     once, from the header
``HIT <pixel column> <pixel row> <tot> [<ft>]``     for every hit pixel
==================================================  ==============================

HIT lines of a frame are compared as a set, sorted by pixel column and then
pixel row, because the split of a full crossing into groups depends on
arrival order. ``<ft_bits>`` and ``<ft>`` are written for every frame that
carries fine time, whether its header is full or an increment.

Frame budget
------------

At 80 MHz/cm2 the full chip has 7.7 pixel hits in 2.4 cores per crossing
with hits. With an increment header of 3 bits, 13 address bits per core, the
tree code and ToT, a frame is about 95 bits against 124 payload bits per
crossing on four lanes, so the link load is near 77 %. The figure that counts
is the one measured by the STREAM rate case.

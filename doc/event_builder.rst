=============================
Electrum-ROC Event Builder
=============================

.. sectnum::

erc_evb joins the item streams of the end-of-column buffers in a merge tree
and turns them into events, one for each event queue entry and in queue
order. erc_enc then writes each event in the format of :doc:`event_format`.
Both run in clk_per and take one item per cycle in steady state.

Ports
=====

The ports of erc_evb are listed below. The parameter N_DC is the number of
double columns. DC d is core column ``d / 4`` and DC ``d % 4`` in the core,
and the row of an end-of-column item is the region row in the DC, so its core
row is ``row / 4`` and its row in the core is ``row % 4``. The ``ft`` field of
an item holds the binary fine-time bin of each pixel, FT_MAX (3) bits per
pixel in the order of ``tot``, as decoded by erc_eoc. The parameter FT_BITS
(FT_MAX) is the number of those bits kept per pixel. Every buffer of the
tree and the output buffer store only these bits and give the others as 0,
so FT_BITS = 0 adds no flop.

=============  ===  ============================  ===============================================
Port           Dir  Type                          Meaning
=============  ===  ============================  ===============================================
i_clk          in   logic                         clk_per
i_rst_n        in   logic                         periphery reset, synchronous, active low
i_bx_stb       in   logic                         crossing strobe
i_eoc_item     in   eoc_item_t [N_DC-1:0]         end-of-column items, packed array
i_eoc_valid    in   logic [N_DC-1:0]              item valid
o_eoc_ready    out  logic [N_DC-1:0]              item taken when valid and ready
i_evq          in   evq_entry_t                   head of the event queue
i_evq_valid    in   logic                         event queue not empty
o_evq_pop      out  logic                         head taken
o_flag_tag     out  logic [TAG_W-1:0]             tag whose flags are read
i_tag_flags    in   tag_flags_t                   flags of o_flag_tag one cycle earlier
o_tag_free     out  logic                         end item of an accepted event was taken
o_abort        out  logic                         abort request, one cycle
o_abort_seq    out  logic [SEQ_W-1:0]             sweep to abort
i_hit_limit    in   logic [EV_CNT_W-1:0]          forwarded pixel hits allowed per event
i_timeout      in   logic [15:0]                  timeout in crossings, 0 disables it
i_cnt_clear    in   logic                         clear the counters
o_item         out  evb_item_t                    item to the encoder
o_valid        out  logic                         item valid
i_ready        in   logic                         item taken when valid and ready
o_stat         out  evb_stat_t                    counters
=============  ===  ============================  ===============================================

The encoder has the ports below. Its parameter STREAM selects the frame
format of the STREAM build, and FT_BITS (0 to 3, default 3) is the width of
the fine time it sends.

=============  ===  ============  ==============================================
Port           Dir  Type          Meaning
=============  ===  ============  ==============================================
i_clk          in   logic         clk_per
i_rst_n        in   logic         periphery reset, synchronous, active low
i_item         in   evb_item_t    item from erc_evb
i_valid        in   logic         item valid
o_ready        out  logic         item taken when valid and ready
i_tot_drop     in   logic         drop ToT, sampled with each start item
i_ft_en        in   logic         send fine time, sampled with each start item
o_chunk        out  enc_chunk_t   bits of the stream, left aligned
o_valid        out  logic         chunk valid
i_ready        in   logic         chunk taken when valid and ready
=============  ===  ============  ==============================================

No ready output of either unit is high while its reset is asserted, and
o_evq_pop is low during reset.

Merge tree
==========

Every input delivers the entries of one sweep followed by the marker of that
sweep. Entries of one DC arrive in ascending core row. The tree orders the
entries of a sweep by core column, then core row, then DC, and keeps the
arrival order of entries of one DC within one core. The key of an entry is
``{dc[7:2], row[7:2], dc[1:0]}``.

The tree is a binary tree built recursively over the DC range, so N_DC need
not be a power of two. Every input and every node output has a two-entry
buffer whose ready depends only on its own fill state. A node passes an item
only when both of its inputs hold one. It passes the entry with the lower key,
and a marker sorts after every entry. When both heads are markers they leave
as one marker with the sum of the dropped counts (saturating at 16 bits) and
the OR of the column overflow flags. Row, hit map, ToT and fine time travel
with the key and are not changed by the tree. The root therefore gives one
marker per sweep, and with every input busy it gives one item per cycle.

Event building
==============

erc_evb takes the event queue head when it is idle and handles it as
follows.

#. A rejected entry gives a start item and an end item. The end item has
   hits and dropped at zero and carries evq_lost.
#. For an accepted entry with window W the builder waits until the root
   holds an item, reads the flags of the tag (o_flag_tag is the tag of the
   entry and i_tag_flags is sampled one cycle later) and gives the start
   item.
#. For each of the W sweeps it gives a frame item with the sweep index,
   then each entry of the sweep as a hit item with its hit map, ToT and
   fine time, and takes the marker.
#. After the W-th marker it gives the end item.

The flags of the items are listed below. A start item carries only the flags
known at the start, and the end item carries all of them. The hist_lost and
cmd_slip flags are read again for the end item, because a flush or a command
slip can happen while the event is read out.

============  ===========  ==================================================
Flag          Start item   Set when
============  ===========  ==================================================
bcid_err      yes          bcid_err of the entry is set
cmd_slip      yes          set in i_tag_flags at the start or at the end
rej_spacing   yes          the entry was rejected for spacing
rej_capacity  yes          the entry was rejected for capacity
hist_lost     yes          set in i_tag_flags at the start or at the end
hits_lost     yes          set in i_tag_flags
storm         yes          set in i_tag_flags
evq_ovf       yes          evq_lost of the entry is not zero
col_ovf       no           a marker of the event had col_ovf set
trunc         no           an entry of the event was not forwarded
timeout       no           an abort was raised for the event
============  ===========  ==================================================

The hits field of the end item is the number of pixel hits forwarded. The
dropped field is the sum of the markers' dropped counts and the pixel hits
of entries that were not forwarded, saturating at 16 bits. The sweep
sequence numbers of the markers must be 1, 2, 3 and so on after reset, in
steps of one modulo 256, which an assertion checks.

When the end item of an accepted event is taken by the encoder, o_tag_free
is high for one cycle in the following cycle. The event counter counts end
items, and the truncation and timeout counters count end items that carry
those flags. The counters wrap.

Truncation
==========

Every entry is checked on its own. An entry is forwarded only if the pixel
hits forwarded so far plus its own stay within i_hit_limit. Otherwise its
pixel hits are added to dropped and the event is flagged trunc. The entry
leaves the tree whole, so no fine time of it reaches a later hit item. A
later, smaller entry of the same event can still be forwarded. i_hit_limit is
sampled when the entry is taken from the event queue.

Timeout
=======

A counter counts crossings (i_bx_stb) while the builder waits for the root
and the encoder can take an item (i_ready high or o_valid low). It restarts
at every item taken from the root. When it reaches i_timeout, o_abort is
raised for one cycle with the sequence number of the sweep the builder waits
for, the event is flagged timeout, and the counter restarts. The builder
keeps waiting. erc_trig ends the sweep, so its marker arrives, and later
sweeps of the same tag arrive as markers alone. If the marker takes longer
than another i_timeout crossings, the abort is raised again for the same
sweep.

Encoder
=======

The encoder collects the hit items of one core, which are consecutive, into
a 16-region map. A core is closed by a hit item of another core or by any
other item, and the closed core and the item that closed it travel together
through four pipeline stages. The stages build the codes of the masks,
address, hit fields and control fields, then the quadrant strings, then the
tree and hit strings of the core, and last the record, a right-aligned bit
string. The packer sends the record as 64-bit words, the partial top word
first, one word per cycle, and packs them into chunks. The end item of an
event closes the last chunk. When the remainder of an event does not fit,
one extra cycle is used for the short chunk.

The start item samples i_tot_drop and i_ft_en, and both values hold until
the next start item. A hit field is the ToT, then the fine time of
FT_BITS bits from the low bits of the pixel's ``ft`` field. A build with
FT_BITS = 0 keeps no fine-time register and never sends the option field.

The record width is set by the longest record of the build: a core with
all 64 pixels hit at the longest address, closed in TRIG by an extended
trailer after the end of frame. The widths are listed below.

=======  =======  ======================  ============  =============
Build    FT_BITS  Longest record (bits)   Width (bits)  Packer cycles
=======  =======  ======================  ============  =============
TRIG     0        456                     512           8
TRIG     3        648                     704           11
STREAM   0        396                     448           7
STREAM   3        588                     640           10
=======  =======  ======================  ============  =============

The merge tree gives at most one item per cycle, so the encoder keeps pace
as long as a record needs no more words than the items that built it. A
full core is built from 16 items, and with its closing item it takes at
most 11 cycles at FT_BITS = 3. A core of two or more regions stays within
one word per item. A record of one region is at most 61 bits without fine
time, so a sweep of single-region cores passes at one item per cycle. Fine
time adds FT_BITS bits per hit pixel, and at FT_BITS = 3 a one-region TRIG
record of four hit pixels and an address longer than 22 bits can need two
words, which costs one extra cycle. Within 48 core rows such an address is
only written for a core in a core row of 30 or more whose column is at
least 32 above that of the previous core of the frame (column 0 at the
start of a frame). STREAM addresses are 13 bits, so every one-region STREAM
record fits one word.

Verification
============

The unit tests and proofs are listed below. Unit tests run with assertions
on and random initial state, and each run ends with a PASS line.

==============  ============================================================
Test or proof   Contents
==============  ============================================================
tb_evb          N_DC of 8 and 24 side by side against a model of this
                document. Skewed column arrival, random backpressure, marker
                dropped sums, truncation, timeouts of stuck columns with the
                later sweeps of the tag as markers alone, rejected events,
                tag release, and a 1-entry-per-cycle check on a full sweep.
                Every entry carries random fine-time bins on the pixels of
                its hit map, and every hit item must carry those of its
                entry.
tb_enc          Round trip through a decoder written from the event format.
                Every mask code at every tree level, ToT dropped, rejected
                and multi-frame events, back-to-back events, stalled output
                and a 1-item-per-cycle check on single-region cores. Both
                builds at FT_BITS of 0, 1 and 3 with random fine time,
                ft_en and tot_drop, ft_en changed inside events and frames,
                full headers forced by a change of ft_en alone, and the
                longest core record of each build.
evb_node        Full proof (abc pdr) on one merge node. Keys never decrease
                within a sweep, the entries of each input leave once and in
                order, and a marker leaves after every entry of its sweep.
                Fields that only ride along (hit map, ToT above bit 3,
                fine time, dropped) are held at zero.
evb_order       Full proof (abc pdr) of erc_evb with N_DC of 2, windows of
                1 and 2, i_timeout up to 3 and i_hit_limit up to 7.
                Events leave once each in queue order, every accepted event
                has W frames and takes W markers, and marker sequence
                numbers follow each other. ToT and fine time are held at
                zero.
==============  ============================================================

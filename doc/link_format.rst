===========================
Electrum-ROC Lane Format
===========================

.. sectnum::

Design
======

erc_link sends the encoded event stream and the chip's own control blocks on
four lanes. Each lane carries 64b/66b blocks. A block is a 2-bit sync header
and 64 payload bits, the payload is scrambled, and a gearbox cuts the block
stream into one 32-bit word per crossing. A lane sends 16 blocks in every 33
words. The four lanes run in lockstep, so block index *n* leaves on all four
lanes in the same crossings.

The ports of erc_link are listed below. All of them are in clk_per.

==================  ===  ========================  ==================================================
Port                Dir  Type                      Meaning
==================  ===  ========================  ==================================================
i_clk               in   logic                     clk_per
i_rst_n             in   logic                     periphery reset, synchronous, active low
i_bx_stb            in   logic                     crossing strobe
i_chunk             in   enc_chunk_t               encoded bits, left aligned, first bit in bit 63
i_chunk_valid       in   logic                     chunk handshake
o_chunk_ready       out  logic                     chunk handshake
i_rdbk              in   rdbk_t                    register readback
i_rdbk_valid        in   logic                     readback handshake
o_rdbk_ready        out  logic                     readback handshake
i_ctrl              in   ctrl_blk_t                status or error block from erc_guard
i_ctrl_valid        in   logic                     control handshake
o_ctrl_ready        out  logic                     control handshake
i_flush_timeout     in   logic [7:0]               FLUSH_TIMEOUT, clk_per cycles
i_ctrl_cap          in   logic [3:0]               CTRL_CAP, blocks
i_align_period      in   logic [15:0]              ALIGN_PERIOD, blocks
o_lane              out  logic [3:0][31:0]         lane words
==================  ===  ========================  ==================================================

The lane words are clk_per registers that change only at the clk_per edge
that ends a ``bx_stb`` cycle. erc_bx_io copies them to the clk_bx lane
registers at the next clk_bx edge, so each word is sent for one crossing.

Bit order
=========

Every field in this document is written most significant bit first, and the
most significant bit is also the first bit on the wire.

* Lane word bit 31 is sent first and bit 0 last.
* A block is 66 bits, ``b[65:0]``, sent from ``b[65]`` down to ``b[0]``.
  ``b[65:64]`` is the sync header and ``b[63:0]`` the payload.
* In a data block, payload bit 63 is the earliest bit of the data stream,
  which matches the chunk convention of erc_enc.
* In a control block, ``b[63:56]`` is the 8-bit block type and ``b[55:0]``
  the control payload.

The sync header values are given below. The header is never scrambled.

============  ==============  ========================
Block         ``b[65:64]``    First bit on the wire
============  ==============  ========================
data          2'b01           0
control       2'b10           1
============  ==============  ========================

Headers 2'b00 and 2'b11 are never sent, and a receiver treats them as a loss
of block lock.

Scrambler
=========

Each lane has its own self-synchronous scrambler with polynomial
x^58 + x^39 + 1. It runs over the 64 payload bits of every block in wire
order and skips the sync headers. With *d*\ :sub:`k` the k-th payload bit of
the lane and *s*\ :sub:`k` the k-th scrambled bit,

   s\ :sub:`k` = d\ :sub:`k` XOR s\ :sub:`k-39` XOR s\ :sub:`k-58`

and the receiver recovers d\ :sub:`k` = s\ :sub:`k` XOR s\ :sub:`k-39` XOR
s\ :sub:`k-58` from the received bits. The scrambler state is the last 58
scrambled bits. It is set to all ones by reset, so the first payload bit
after reset uses s\ :sub:`-39` = s\ :sub:`-58` = 1. A receiver that starts
anywhere else recovers correct data after 58 payload bits.

Gearbox
=======

The bits of a lane, blocks in order with header first, form one continuous
stream. Each lane word holds the next 32 bits of that stream, the earliest
in bit 31. A block may therefore start at any bit of a word, and 16 blocks
fill exactly 33 words. No bit is ever inserted or dropped between blocks.

During reset every lane word is zero. After a periphery reset that ends at
edge e (:doc:`interface`), the first non-zero lane word is the one sampled
at edge e + 4. The stream starts at bit 31 of that word, because every sync
header contains a 1, and all four lanes start in the same crossing.

Block assignment
================

The link chooses the blocks of one block index *n* for all four lanes
together, lane 0 first. Index 0 is the first block after reset. The rules
below are applied to each lane in this order.

1. An alignment marker is sent on all four lanes at index 0 and then every
   ALIGN_PERIOD indices. ALIGN_PERIOD = 0 turns markers off. After a write
   of ALIGN_PERIOD the next marker comes ALIGN_PERIOD indices after the last
   one, or within two indices of the write if that point has passed, and at
   the next index after a write from 0.
2. A readback, status or error block is sent if one is waiting and the
   lane's CTRL_CAP rule allows it.
3. The next data block is sent if one is ready.
4. Otherwise the lane sends an idle block.

The CTRL_CAP rule limits readback, status and error blocks together. On each
lane two such blocks are at least CTRL_CAP indices apart, so at most one
block in CTRL_CAP is used by them. CTRL_CAP = 1 puts no limit. The
register never holds 0, because erc_cfg clamps every write to 1 to 15
(:doc:`registers`). The link itself would treat 0 like 1, but that value
cannot be reached through the register.
When a readback block and a status or error block wait at the same time,
the two sources take turns.

Data blocks are placed in stream order, in ascending lane order within one
index, on the lanes that carry no other block. A data block that becomes
ready while an index is chosen may take a lane above an idle block of the
same index. A receiver restores the data stream by reading the data blocks
of each index in lane order 0 to 3 and then moving to the next index.
Alignment markers give it the index.

Data stream and fill
====================

erc_link packs the chunks of erc_enc back to back into 64-bit data blocks,
so an event may start anywhere in a block and run across several blocks.
Every event starts with a 0 bit.

Every event ends with a chunk of fewer than 64 bits, a chunk of 0 bits when
the event fills its last chunk, so the link takes such a chunk as the end of
an event. A block that is
only partly written is closed with fill, meaning 1 bits up to the end of the
block, when the last chunk taken was short and the chunk input has since
been idle for FLUSH_TIMEOUT consecutive cycles. The block is closed in the
next cycle that has no valid chunk and room for the block, so with
FLUSH_TIMEOUT = 0 it is closed in the first idle cycle. Only cycles with
``i_chunk_valid`` low count as idle. A chunk held back by ``o_chunk_ready``
does not count. A chunk with ``nbits`` of 0 adds no bits but counts as a
short chunk.

A decoder that finds a 1 bit where an event could start skips to the next
data block. Because fill follows only a short chunk, a pause inside an event
never puts fill into it. An event whose length is a multiple of 64 bits must
be followed by a chunk of 0 bits, or its last bits wait in the link until
the next event completes the block.

Control blocks
==============

The block types are those of ``erc_pkg``. They are listed below with the
source of each.

==========  ========  ================  ====================================
Block       Type      Source            Counts against CTRL_CAP
==========  ========  ================  ====================================
idle        0x1E      erc_link          no
alignment   0x78      erc_link          no
readback    0x33      erc_cfg           yes
status      0x4B      erc_guard         yes
error       0x55      erc_guard         yes
==========  ========  ================  ====================================

erc_link sends status and error blocks from ``i_ctrl`` exactly as given, so
the guard sets their type and payload. Every payload bit that is not listed
in the tables below is zero.

The idle block has an all-zero payload.

The alignment marker payload is given below.

===========  ==========================================================
Bits         Field
===========  ==========================================================
55:52        lane number, 0 to 3
51:36        marker count, 0 for the first marker after reset, +1 per
             marker, wrapping at 16 bits
===========  ==========================================================

The readback payload is given below.

===========  ==========================================================
Bits         Field
===========  ==========================================================
55:40        register address
39:8         register data
===========  ==========================================================

The status block is sent every STATUS_PERIOD crossings. Its payload is given
below.

===========  ==========================================================
Bits         Field
===========  ==========================================================
55:40        crossing count when the block entered the queue
39:24        pixel hits accepted, low 16 bits of the chip counter
23:8         pixel hits dropped by full regions, low 16 bits
7:0          auto-mask budget used
===========  ==========================================================

Every error block starts with the fields below.

===========  ==========================================================
Bits         Field
===========  ==========================================================
55:52        error kind (``err_kind_e``)
51:36        crossing count when the block entered the queue
===========  ==========================================================

The kinds are numbered as in ``err_kind_e``: HOT 1, STUCK 2, BUDGET 3,
BCID 4, EVQ_OVF 5, STORM 6, ERRQ_OVF 7 and CMD_SLIP 8. The remaining bits
depend on the error kind, as listed below. Counts saturate at their field
width.

===========  ===========  ===========================================
Kind         Bits         Field
===========  ===========  ===========================================
HOT, STUCK   35:28        double column of the region
             27:20        region row in the double column
             19:18        flag kind (``flag_kind_e``)
BUDGET       35:28        AUTOMASK_BUDGET in force
BCID         35:29        phase recorded after BCR
             28:22        phase seen at this sync
EVQ_OVF      35:20        event queue overflows reported by this block
STORM        35:20        accepted plus dropped pixel hits of the first
                          storm crossing
             19:11        matrix timestamp of that crossing
ERRQ_OVF     35:20        error blocks lost since the previous ERRQ_OVF
CMD_SLIP     35:20        crossing count of the last good sync
             19:11        crossings from it to the declaring window
             10           1 for a loss of the lock, 0 for a move
             9            a TRIGGER acted in the interval
             8            a CAL acted in the interval
             7            a BCR acted in the interval
             6            an ECR acted in the interval
             5            a register frame acted in the interval
             4            1 when the lock held at the sync but the
                          interval held an invalid symbol
===========  ===========  ===========================================

A region whose flag kind is BOTH is reported with kind HOT. The CMD_SLIP
fields are the ``first``, ``span``, ``loss``, ``acted`` and ``held`` fields
of the decoder's slip report (:doc:`command`).

Reset
=====

While ``i_rst_n`` is low every lane word is zero and every ready output is
low, so no transfer is taken and nothing reaches the lanes. The ready outputs
rise in the second cycle after reset. A partly packed
block, waiting blocks and scrambler states are lost. After reset the lanes
start again as described in the gearbox section, with block index 0, an
alignment marker and scramblers at all ones.

Verification
============

The unit testbench (dv/unit/link) decodes the four lanes with its own
serial descrambler and block decoder, written from this document. Random
events with gaps inside and between them, closing chunks of 0 bits, garbage
past ``nbits``,
backpressure, readback and guard blocks are sent for 60,000 cycles, about
2,900 block indices or 11,700 blocks. Every run resets the link twice in
mid-traffic. The testbench checks the following.

* Every data block equals the block predicted from the accepted chunks and
  the fill rule, bit for bit and in order.
* Readback, status and error blocks arrive in order with the payloads given.
* Sync headers are valid and idle payloads are zero in every block.
* Markers are present on all four lanes exactly at the indices of the
  alignment rule, with the right lane number and count.
* The CTRL_CAP rule holds on every lane.
* Lane words change only after a ``bx_stb`` cycle, are zero in reset and
  start within two words after it, and ready outputs are low in reset.
* Everything accepted has been sent when traffic stops.

The seeds and their results are listed below.

========  ====================================================  ========
Seed      Settings                                              Result
========  ====================================================  ========
1 to 3    random                                                pass
4         FLUSH_TIMEOUT = 0, CTRL_CAP = 1                       pass
5         ALIGN_PERIOD = 0, CTRL_CAP = 15                       pass
6         FLUSH_TIMEOUT = 255, CTRL_CAP = 4, ALIGN_PERIOD = 2   pass
========  ====================================================  ========

The proof dv/formal/link_gearbox.sby (abc pdr, unbounded) shows for a
crossing strobe at any phase that a lane never sends a word with fewer than
32 bits buffered after its first block, that a block always fits the
gearbox, that the lanes start by the second strobe after reset, and that
the four gearboxes stay in lockstep.

The testbench does not check that an idle block is sent only when nothing
waits, because that depends on internal timing. It bounds the delay only by
the final drain.

===================================
Electrum-ROC Command Decoder
===================================

.. sectnum::

The command input carries one 4-bit nibble per crossing (160 Mb/s). Four
nibbles form a 16-bit symbol, and every symbol is a codeword of an extended
Hamming [16,11,4] code, so two valid symbols differ in at least four bits.
erc_cmd in the clk_per domain aligns the nibble stream on sync symbols,
decodes one symbol every four crossings and is never stalled. This document
is the bit-exact definition of the code and of the decoder's behaviour at its
ports.

Ports
=====

The ports of erc_cmd are listed below. Pulses last one clk_per cycle.

================  ===  ===============  ==========================================================
Port              Dir  Type             Meaning
================  ===  ===============  ==========================================================
i_clk             in   logic            clk_per
i_rst_n           in   logic            periphery reset, synchronous, active low
i_bx_stb          in   logic            crossing strobe
i_bx_count        in   [BX_W-1:0]       crossing count of the nibble in ``i_nibble``
i_nibble          in   [3:0]            nibble sampled at the last clk_bx edge, read at i_bx_stb
i_cnt_clear       in   logic            clear every error counter
o_trig            out  trig_cmd_t       trigger symbol, pulse
o_bcr             out  bx_cmd_t         BCR symbol, pulse
o_ecr             out  bx_cmd_t         ECR symbol, pulse
o_sync            out  bx_cmd_t         exact sync symbol while locked, pulse
o_reg             out  reg_req_t        register write or read with good CRC, pulse
o_cal             out  logic            calibration level, one crossing long
o_anchor          out  logic            good sync at the lock alignment, pulse
o_slip            out  cmd_slip_t       slip report of a move, a loss or a held lock, pulse
o_stat            out  cmd_stat_t       lock state and error counters
================  ===  ===============  ==========================================================

The ``bx`` field of every command output is the crossing count of the
symbol's first nibble.

Code
====

The code fixes the bits of every symbol, the symbols in use and the order
of their nibbles.

Codeword construction
---------------------

A symbol carries 11 data bits d[10:0], four check bits c[3:0] and an overall
parity bit p. The symbol is ``{d[10:0], c[3:0], p}``, so d[10] is symbol bit
15 and p is symbol bit 0. The check bits are the XOR of the columns of the
set data bits, with the columns given in the table below. The columns are the
eleven 4-bit values of weight two or more in ascending order.

======  ======  ======  ======  ======  ======  ======  ======  ======  ======  ======
d0      d1      d2      d3      d4      d5      d6      d7      d8      d9      d10
======  ======  ======  ======  ======  ======  ======  ======  ======  ======  ======
0011    0101    0110    0111    1001    1010    1011    1100    1101    1110    1111
======  ======  ======  ======  ======  ======  ======  ======  ======  ======  ======

The parity bit p makes the number of ones in the 16-bit symbol even. A
16-bit word is a codeword exactly when its check bits equal those computed
from its data bits and its weight is even. The code has 2048 codewords and a
minimum distance of 4, so every single-bit and double-bit error gives a
non-codeword.

Symbol set
----------

The data bits select the command as given in the table below. Codewords
not listed (control codes with another opcode or argument, data symbols with
d[8] set, triggers with a zero pattern and the all-zero codeword) are
reserved and are treated as invalid symbols.

==============  ===============================  ===========  ======================================
Symbol          d[10:0]                          Codeword     Action
==============  ===============================  ===========  ======================================
IDLE            ``000_0001_0000``                0x0213       none
SYNC            ``000_0010_0101``                0x04BF       alignment, ``o_sync``
CAL             ``000_0011_dddd``                see below    calibration pulse after d crossings
BCR             ``000_0100_0000``                0x0816       ``o_bcr``
ECR             ``000_0101_0000``                0x0A05       ``o_ecr``
WRITE           ``000_0110_0000``                0x0C03       opens a write frame
READ            ``000_0111_0000``                0x0E10       opens a read frame
DATA            ``010_bbbb_bbbb``                see below    one frame byte b
TRIGGER         ``1pp_ppii_iiii``                see below    ``o_trig``, pattern p, trigger ID i
==============  ===============================  ===========  ======================================

For a trigger, d[9:6] is the pattern and d[5:0] the trigger ID. Pattern bit
k asks for a trigger in the crossing of nibble k, so bit 0 belongs to the
first nibble. Two worked codewords are DATA 0xA5 = 0x54BA and TRIGGER with
pattern 0x1 and ID 0 = 0x8809.

The sync codeword was chosen so that any window that overlaps a sync symbol
by one, two or three nibbles differs from SYNC in at least four bits in the
overlapping part, and a window made of two IDLE symbols is at least eight
bits from SYNC and is not a codeword. A one-bit error therefore never makes a
misaligned window look like a sync when the stream around the sync is IDLE
or SYNC.

Nibble order
------------

The first nibble of a symbol is symbol bits [15:12], the second [11:8], the
third [7:4] and the last [3:0]. ``i_nibble[3]`` carries the highest bit of
its group. The sender places a SYNC as every 32nd symbol, so a sync interval
is 32 symbols or 128 crossings. Every other position may hold any symbol,
and IDLE fills positions with nothing to send.

Alignment
=========

The decoder finds the symbol boundary in the nibble stream from sync
symbols, and it locks, loses lock and relocks as described below.

Phase hunters
-------------

The decoder counts received nibbles modulo 4 from its reset. The alignment
of a symbol is this count at its last nibble. At every nibble the last four
nibbles form a window, and the window is sync-like when it differs from
SYNC in at most one bit. Each of the four alignments has a hunter that holds
an anchor, the position of the last sync-like window at that alignment.

A sync-like window at alignment a confirms alignment a when the anchor of
hunter a lies exactly 32, 64, 96 or 128 symbols earlier. Every sync-like
window becomes the new anchor of its hunter, whether or not it confirms. An
anchor that is more than 128 symbols old is dropped. The hunters run at all
times, in lock and out of it.

Lock and loss
-------------

While unlocked, a confirmation at alignment a declares lock at a, and the
confirming sync is slot 0 of the sync interval. While locked, the decoder
expects a sync-like window at every 32nd symbol of its alignment (the sync
slot) and judges the slot at the nibble that follows the slot's last nibble.
The outcomes are given in the table below, in order of priority.

===============================================================  =======================================
Condition at the sync slot                                        Outcome
===============================================================  =======================================
The slot window is sync-like                                      Lock holds and the miss flag clears.
The window one nibble earlier (alignment a - 1) was sync-like     Lock moves to a - 1 (nibble lost).
The window one nibble later (alignment a + 1) is sync-like        Lock moves to a + 1 (nibble repeated).
The miss flag is set                                              Lock is lost.
Otherwise                                                         The miss flag is set.
===============================================================  =======================================

A lock that has missed its last expected sync also moves to any other
alignment, or to another slot position at its own alignment, that a hunter
confirms. A move of either kind makes the confirming or following sync slot
0 and clears the miss flag.

A loss and a move each count one lock loss and discard a register frame in
progress. Symbols decoded before the move at the old alignment have already
acted. Between a nibble slip and the move, misaligned windows are decoded at
the old alignment, and one that happens to be a codeword acts as that
symbol. No framing based on sync symbols can tell these windows from good
symbols before the next sync, so every move and loss is reported with the
interval in which such windows may have acted, as given in the next
section. A slip followed by a slip back before the next sync leaves the
lock where it was, and the interval is then reported when it held an
invalid symbol and a command acted in it.

Slip reports
------------

A good sync is a sync-like window at the sync slot while locked, the
confirming sync of a new lock, and the sync at the new alignment of a move.
Each ends the interval of the previous one, and the symbols that act after
it belong to the interval that it opens. The decoder keeps the crossing
count of the last good sync (the count of its first nibble) and the kinds of
command that acted since then. A good sync of the first two kinds raises
``o_anchor``, in the cycle in which the pulses of its window would be high.

A move or a loss raises ``o_slip.valid`` in the third clk_per cycle after
S\ :sub:`3` of the window at which it is declared, which is the same cycle
in which a command pulse of that window would be high. The fields of
``cmd_slip_t`` are listed below in the order of the packed type. The
``acted`` field is a ``cmd_acted_t`` whose bits tell which kinds of command
acted after the last good sync.

=====================  =====  ===========================================================
Field                  Bits   Contents
=====================  =====  ===========================================================
valid                  1      pulse, a move, a loss or a held lock is declared
loss                   1      1 for a loss, 0 for a move or a held lock
held                   1      1 when the lock held at the sync but the interval held an
                              invalid symbol, 0 for a move or a loss
first                  16     crossing count of the first nibble of the last good sync
span                   9      crossings from ``first`` to the first nibble of the
                              declaring window, modulo 2^16 and saturating at 511
acted.trig             1      a TRIGGER acted
acted.cal              1      a CAL acted
acted.bcr              1      a BCR acted
acted.ecr              1      an ECR acted
acted.reg_frame        1      a register frame passed its CRC and raised ``o_reg``
=====================  =====  ===========================================================

The windows that declare are given by the lock table. A move to a - 1 or to
a + 1 is declared at the nibble that follows the slot, so its span is 129
when it follows the good sync at the previous slot. A loss is declared at the
nibble after the second missed slot, with a span of 257. A move confirmed by
a hunter after a missed slot falls between the two. The sync of a move
becomes the last good sync in the cycle of ``o_slip``, and the kinds are
cleared. Its crossing count is that of the declaring window, or two less
for a move to a - 1, whose sync ended two nibbles before the declaring
window. The report of a second slip therefore covers only the symbols
after the first move. Two declarations are more than 120 crossings apart,
so two reports never meet. After a loss no symbol acts until the next lock, whose
confirming sync raises ``o_anchor``.

erc_trig marks the events of the triggers of the interval that have not yet
left (:doc:`trigger`), and erc_guard sends the report as a CMD_SLIP error
block (:doc:`link_format`). Most events leave erc_evb within a few tens of
crossings of their trigger symbol, while a move or a loss is declared 129
to 257 crossings after the last good sync, so the
events of the earlier triggers of the interval are already sent without the
flag. For those, and for the empty events of rejected triggers, the error
block alone carries the report. In the STREAM build, which has no
triggers, the error block is the only report, and the frames are not
flagged.

Held lock reports
-----------------

While locked, every symbol at the lock alignment that counts in
``invalid_sym`` marks the interval of the last good sync as suspect. This
holds for non-codewords and reserved codewords alike, inside or outside a
register frame. The sync-like window at the slot is decoded before the slot
is judged, so a slot window that is not exactly SYNC marks the interval that
it ends.

When the first row of the lock table holds at a sync slot (the slot window
is sync-like), the interval is suspect and ``acted`` is not zero, the
decoder raises ``o_slip.valid`` with ``held`` set and ``loss`` clear. The
report is declared at the nibble that follows the slot's last nibble and is
raised in the cycle given above for a move declared at that slot. Its
``first`` is the crossing count of the good sync that opened the interval,
so its span is 129 when that sync was at the previous slot, and 257 when the
slot in between was missed. The ``acted`` field holds the kinds that acted
up to the slot. The slot sync raises ``o_anchor`` one nibble before the
report and becomes the last good sync as usual, and the kinds and the
suspect mark are cleared for the interval that it opens. A move or a loss
clears the suspect mark as well, and its ``held`` bit is always 0. A held
lock report is not counted in ``lock_loss`` and does not discard a register
frame in progress.

A suspect interval in which no command acted sends nothing. Its misaligned
windows could only have been lost as invalid symbols, which ``invalid_sym``
already counts. A slip and a slip back whose misaligned windows are all
codewords leave no mark and are not detected. This is the same class of
fault as an error of four or more bits in one symbol, which is beyond the
distance of the code.

A bit error anywhere in the interval marks it as well, so held reports are
not limited to slips. At a bit-error rate of 1e-4 about 5 % of sync
intervals hold an invalid symbol, and about that share of the intervals in
which a command acted are reported, with their waiting events flagged
(:doc:`trigger`) in the same way as for a move. At the error rates of
normal operation such reports are rare.

Relock figure
-------------

The specification requires lock to be regained within two sync intervals
(256 crossings) after every loss at a bit-error rate of 1e-4. Verification
measures two figures from the decoder's ``o_stat.locked`` and its alignment,
and each must not exceed 256 crossings.

* From every loss (``locked`` falls) to the next lock at the sender's
  alignment.
* From every one-nibble slip of the stream to the first crossing at which
  the decoder is locked at the sender's new alignment.

A burst that wipes two consecutive syncs ends in a loss at the second
missing slot, and the hunter of the old alignment still holds the last good
sync as its anchor, so the next sync confirms the lock one interval after
the loss. A burst that wipes more than three consecutive syncs ages the
anchor out, and relock then takes two syncs after the burst.

Register frames
===============

Register reads and writes are carried as frames of command symbols.

Frame format
------------

A register frame is a WRITE or READ symbol followed by DATA symbols. The
frame bytes are listed below in order of transmission.

==========  =============================================================  ==============
Frame       Bytes after the header                                         DATA symbols
==========  =============================================================  ==============
WRITE       addr[15:8], addr[7:0], data[31:24], data[23:16], data[15:8],   8
            data[7:0], crc[15:8], crc[7:0]
READ        addr[15:8], addr[7:0], crc[15:8], crc[7:0]                     4
==========  =============================================================  ==============

The CRC is CRC-16/CCITT-FALSE over the address and data bytes: polynomial
x^16 + x^12 + x^5 + 1 (0x1021), initial value 0xFFFF, each byte entered
most significant bit first, no reflection and no final XOR. The check value
of the ASCII string ``123456789`` is 0x29B1. The decoder runs the same CRC
over the address, data and both CRC bytes and accepts the frame when the
result is zero. For example, a write of 0x000001F4 to address 0x0001 carries
the CRC 0x38EB.

Interleaving
------------

IDLE, SYNC, TRIGGER, CAL, BCR and ECR may appear between the symbols of a
frame, and they act at once, so a frame never delays a trigger. A frame
acts only when its last DATA symbol has arrived and the CRC checks, and
``o_reg`` then pulses once.

Discarded frames
----------------

A frame or symbol that does not complete is discarded and counted as given
in the table below. A discarded frame never acts.

===========================================================  ==================================
Case                                                          Counted in
===========================================================  ==================================
Complete frame, CRC not zero                                  crc_err
Invalid or reserved symbol inside a frame                     invalid_sym and malformed
Lock loss or lock move inside a frame                         lock_loss and malformed
WRITE or READ inside a frame                                  malformed (the new frame starts)
DATA outside a frame                                          malformed, once per DATA symbol
===========================================================  ==================================

Port timing
===========

Every decoder output is timed from the crossings in which the nibbles of its
symbol were read.

Decoded commands
----------------

Let nibble k of a symbol (k = 0 to 3) be read at the ``i_bx_stb`` cycle S\
:sub:`k`. Every pulse of a symbol (``o_trig``, ``o_bcr``, ``o_ecr``,
``o_sync``, ``o_reg``) is high in the third clk_per cycle after S\
:sub:`3`, and its ``bx`` field is the ``i_bx_count`` of S\ :sub:`0`
(``i_bx_count`` of S\ :sub:`3` minus 3, modulo 2^16). ``o_stat`` follows
one cycle later, in the fourth cycle after S\ :sub:`3`. Symbols are
acted on only while locked. Outputs for successive symbols are therefore 40
clk_per cycles apart, and ECR and BCR act in their place in the symbol
sequence, after every trigger of an earlier symbol.

Calibration
-----------

A CAL symbol with delay d (0 to 15) raises ``o_cal`` at the clk_per edge
that ends the ``i_bx_stb`` cycle d + 1 crossings after S\ :sub:`3`, and
lowers it at the edge that ends the next ``i_bx_stb`` cycle. erc_bx_io copies
``o_cal`` to the chip port at the next clk_bx edge. If nibble k is sampled
at clk_bx edge E\ :sub:`k`, the port is high from edge E\ :sub:`3` + d + 2
to E\ :sub:`3` + d + 3, so d = 0 gives the earliest pulse two crossings after
the last nibble. Pulses of two CAL symbols that fall in adjacent crossings
merge into one longer pulse. A pulse already scheduled still fires after a
loss of lock.

Error counters
==============

The counters in ``o_stat`` are listed below. Each is 16 bits and saturates
at 0xFFFF. ``i_cnt_clear`` sets them to zero, and a count in the same cycle
is kept, so the counter reads 1 afterwards.

================  ==============================================================
Field             Counts
================  ==============================================================
locked            level, high while locked
invalid_sym       non-codewords and reserved codewords at the lock alignment
crc_err           complete frames whose CRC is not zero
malformed         frames discarded for any other reason, and stray DATA symbols
lock_loss         losses and moves of the lock
unlocked_drop     symbols that would have acted while unlocked
================  ==============================================================

While unlocked, the decoder keeps its last alignment, or alignment 0 after
reset, and counts in ``unlocked_drop`` every symbol at that alignment that
is a CAL, BCR, ECR, WRITE, READ, DATA or TRIGGER codeword. Other windows
count nothing while unlocked. The sync that declares or moves the lock is
not yet acted on, so it gives no ``o_sync`` pulse. A sync-like window that is not exactly SYNC at
the lock alignment counts as an invalid symbol, although it keeps the lock.

Reset
=====

``i_rst_n`` is the periphery reset. In reset every output is low, every
counter is zero, the decoder is unlocked, every hunter is without an
anchor and the kinds and the suspect mark of the slip report are clear.
After a periphery reset that ends at edge e (:doc:`interface`), nibble 0 of
the decoder's count is the nibble sampled at edge e + 1. Lock needs two
syncs after reset, so no command acts in the first sync interval.

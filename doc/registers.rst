===================================
Electrum-ROC Registers
===================================

.. sectnum::

The registers of Electrum-ROC are reached through register frames on the
command input (:doc:`command`). A write frame carries a 16-bit address and
32 bits of data, and a read frame carries an address. erc_cfg holds the
global configuration registers in three copies, starts pixel configuration
requests on the DC configuration buses, and returns every read through a
4-entry readback queue to the link, which sends it as a readback block.

Register map
============

The registers are listed below. Access RW registers can be written and read
back, R registers are read only, and W registers act on a write. Widths are
in bits, and a read returns the value in the low bits of the 32-bit data
word with the upper bits zero. A read of an address that is not listed
returns 0, and a write to it is ignored.

=======  ===================  =====  ======  ===========  =============================================
Address  Name                 Width  Access  Reset        Meaning
=======  ===================  =====  ======  ===========  =============================================
0x0000   CTRL                 2      RW      0            bit 0 tot_drop: events carry no ToT values,
                                                          bit 1 ft_en: hits carry fine time
0x0001   LATENCY              9      RW      500          trigger latency in crossings
0x0002   WINDOW               4      RW      1            crossings per trigger window
0x0003   SPACING              8      RW      1            minimum crossings between accepted triggers
0x0004   HIT_LIMIT            16     RW      0xFFFF       hits per event before truncation
0x0005   COL_LIMIT            14     RW      0x3FFF       hits per tag and column before overflow
0x0006   EVB_TIMEOUT          16     RW      512          event builder timeout (crossings), 0 is off
0x0007   STORM_THR            16     RW      2048         accepted hits per crossing for a storm
0x0008   STORM_HOLDOFF        8      RW      16           crossings a storm lasts past the threshold
0x0009   RATE_THR             8      RW      128          region hits per guard window for hot
0x000A   GUARD_WINDOW         16     RW      4096         crossings per guard window, 0 is off
0x000B   AUTOMASK_BUDGET      8      RW      32           auto-masked regions allowed, 0 is off
0x000C   FLUSH_TIMEOUT        8      RW      32           idle cycles before a partial block closes
0x000D   CTRL_CAP             4      RW      8            one control block in CTRL_CAP per lane
0x000E   ALIGN_PERIOD         16     RW      1024         blocks between alignment markers, 0 is off
0x000F   STATUS_PERIOD        16     RW      0            crossings between status blocks, 0 is off
0x0010   PIXCFG               28     W       0            pixel configuration request (section 3)
0x0011   PIXCFG_RDATA         32     R       0            last pixel configuration readback
0x0012   CNT_CLEAR            -      W       0            any write clears every counter
0x00FE   VERSION              16     R       0x0102       design release, major in bits 15:8, minor in 7:0
0x00FF   CHIP_ID              32     R       0xE7C00001   chip identifier
0x0100   CMD_STATUS           1      R       0            bit 0: command decoder locked
0x0101   CMD_INVALID          16     R       0            invalid command symbols
0x0102   CMD_CRC              16     R       0            register frames with a bad CRC
0x0103   CMD_MALFORMED        16     R       0            discarded frames and stray frame bytes
0x0104   CMD_LOCK_LOSS        16     R       0            losses and moves of the command lock
0x0105   CMD_UNLOCKED         16     R       0            command symbols dropped while unlocked
0x0110   TRIG_RECEIVED        32     R       0            triggers received
0x0111   TRIG_ACCEPTED        32     R       0            triggers accepted
0x0112   TRIG_REJ_SPACE       16     R       0            triggers rejected for spacing
0x0113   TRIG_REJ_CAP         16     R       0            triggers rejected for capacity
0x0114   TRIG_EVQ_OVF         16     R       0            triggers lost to a full event queue
0x0120   HITS_ACCEPTED        32     R       0            pixel hits accepted by the matrix
0x0121   DROP_FULL            32     R       0            pixel hits dropped, region and pool full
0x0122   DROP_ALIAS           32     R       0            pixel hits dropped by timestamp alias
0x0123   DROP_PURGE           32     R       0            pixel hits purged after a timeout
0x0124   DROP_FLUSH           32     R       0            pixel hits flushed
0x0125   STORMS               16     R       0            storms declared
0x0126   HOT_REGIONS          16     R       0            regions flagged hot
0x0127   STUCK_REGIONS        16     R       0            regions flagged stuck
0x0128   BUDGET_USED          8      R       0            auto-mask budget used
0x0129   BCID_ERR             16     R       0            BCID mismatches at sync
0x012A   ERRQ_OVF             16     R       0            error blocks lost to a full queue
0x0130   EVENTS               32     R       0            events sent
0x0131   TRUNCATED            16     R       0            events truncated at the hit limit
0x0132   TIMEOUTS             16     R       0            events ended by timeout
0x0140   SEU_CORR             16     R       0            cycles with a corrected upset
0x0141   RDBK_DROP            16     R       0            reads dropped at a full readback queue
0x0142   BCID_DERR            16     R       0            BCID table reads with a double error
0x0150   SORT_FRAMES          32     R       0            STREAM frames sent, late frames included
0x0151   SORT_LATE            32     R       0            STREAM late frames
0x0152   SORT_DROP_AGE        32     R       0            region entries too old at erc_sort
0x0153   EOC_OVF              16     R       0            crossings with a word lost at a full FIFO
0x0154   SORT_STALLS          16     R       0            region entries held at erc_sort input
=======  ===================  =====  ======  ===========  =============================================

The counters from 0x0100 to 0x0132 belong to the units named in their
registers and are read as those units report them. SEU_CORR, RDBK_DROP and
BCID_DERR belong to erc_cfg, and the counters from 0x0150 to 0x0154 to the
STREAM sorter (section 7). EVENTS, TRUNCATED and TIMEOUTS wrap at their
width, and every other counter saturates at its maximum (0xFFFF for
SEU_CORR, RDBK_DROP and BCID_DERR). CNT_CLEAR clears every counter.

VERSION 0x0101 adds the bcid_err flag to the event trailer, whose flags
field becomes 11 bits, and to the full header of STREAM frames, whose flags
field becomes 4 bits (:doc:`event_format`). VERSION 0x0102 adds fine time,
the ft_en bit of CTRL and the option field of the event and frame headers.
Release 1.0 reads 0x0100.

Global registers
================

The global registers hold the chip settings, and their write rules,
triplication and timing are given below.

Write values
------------

A write to a global register (0x0000 to 0x000F) stores a legal value, so
the units never see an illegal setting. CTRL takes data bits 1:0 and
ignores the rest, and a build with FT_BITS = 0 stores 0 in ft_en. The other
registers take the 32-bit data word as an unsigned number and limit it as
listed below.

===============  ===========================  ==========================================
Register         Legal range                  Value written outside the range
===============  ===========================  ==========================================
LATENCY          24 to 511 (LATENCY_MIN)      below 24 stores 24, above 511 stores 511
WINDOW           1 to 8                       0 stores 1, above 8 stores 8
CTRL_CAP         1 to 15                      0 stores 1, above 15 stores 15
others           0 to the field maximum       above the maximum stores the maximum
===============  ===========================  ==========================================

A write to a register of access R, to VERSION, to CHIP_ID or to an unlisted
address is ignored. A write of 0 to AUTOMASK_BUDGET turns auto-masking off
and sends no BUDGET error block.

Triplication
------------

Each global register has three copies in one ``erc_tmr_reg``, whose flops
synthesis keeps apart. The value used by the design and returned by a read
is the bitwise majority of the copies, and every copy reloads that majority
(or the written value) at every clk_per cycle, so an upset of one copy
lasts one cycle. Two upsets of the same bit in two copies in one cycle are
not corrected.

SEU_CORR counts the corrections of the global registers and of the BCID
table of erc_trig, whose walk state is triplicated in the same way and whose
RAM lines carry an extended Hamming code (:doc:`trigger`). It rises by one
for each cycle in which at least one copy of any global register differed from the
majority, whether or not a write reached the same register in that cycle,
or in which erc_trig reports a correction. erc_trig reports a walk
correction one cycle after it and a corrected table read three cycles after
the read, so the sources count once together only when their reports meet
in one cycle. A flipped bit of a table line is counted at every read of the
line until the line is written again.

In the STREAM build SEU_CORR counts the corrections of the global registers
and of the BCID table of erc_sort, whose BCR queue and base are triplicated
and whose RAM lines carry the same code (:doc:`sort`). erc_sort
reports a correction of the BCR state one cycle after it, and a corrected
table read one cycle after the entry that read it leaves the arrival stage.
Every entry of a line with a flipped bit counts once, until the line is
written again.

BCID_DERR counts the reads of the BCID table that find a double error in a
line, which the code detects and does not correct. It rises by one for each
cycle in which erc_trig or erc_sort reports such a read. erc_trig reports
every read of a line in use three cycles after the read, and erc_sort every
entry one cycle after it leaves the arrival stage, as for SEU_CORR. A read
that is counted here is not counted in SEU_CORR. Every read of a line with a
double error counts again, until the line is written again.

Timing
------

Let a register request arrive on ``i_reg`` in clk_per cycle c. The outcome
is timed as given below.

======================================  ===============================================
Request                                 Effect
======================================  ===============================================
Write to a global register              ``o_cfg`` shows the new value from cycle c + 3.
Write to CNT_CLEAR                      ``o_cnt_clear`` is high in cycle c + 2.
Write to PIXCFG                         ``o_pcfg`` changes at the end of the first
                                        strobe cycle after cycle c + 1 in which
                                        ``i_mat_rst`` is low.
Read                                    The value is taken in cycle c + 1 and the entry
                                        is in the queue from cycle c + 3.
======================================  ===============================================

Pixel configuration
===================

Pixel configuration is reached through PIXCFG, which sends requests to the
DC feet, and PIXCFG_RDATA, which holds their answers.

Request
-------

A write to PIXCFG sends one request on the DC configuration buses. The
fields of the data word are listed below.

=======  =========  ==============================================================
Bits     Field      Meaning
=======  =========  ==============================================================
27:26    op         0 write, 1 read, 2 clear auto-mask, 3 no operation
25       dc_all     every DC (broadcast); dc is then ignored
24:17    dc         DC index
16       row_all    every region row of the addressed DCs; row is then ignored
15:8     row        region row in the DC (4 x core row + row in core)
7:4      mask       mask bit per pixel of the region (write)
3:0      inj        injection enable per pixel of the region (write)
=======  =========  ==============================================================

Bits 31:28 are ignored. Pixel p of a region is the pixel of hit map bit p.
The request is placed on ``o_pcfg`` at the end of the first ``bx_stb``
cycle after the write and stays there for exactly one crossing. A read
request is sent with dc_all and row_all cleared, because only one DC foot
may answer in a crossing. A second PIXCFG write within the same crossing
replaces the first, which the command rate never allows. Outside a matrix
reset, a PIXCFG write takes effect on ``o_inj`` and on the pixel masks at the
third clk_bx edge after the edge that sampled the last nibble of its frame.

While the matrix is in reset (``i_mat_rst`` high in the strobe cycle, from
erc_tbase), the request waits and ``o_pcfg`` stays invalid, because the
column registers that would take it are cleared. The request is sent at the
first strobe cycle with ``i_mat_rst`` low, and the matrix takes it at
edge b + 5, the first edge after it leaves reset (:doc:`interface`). A later write
replaces a waiting request, so only the last request written during a matrix
reset is sent. A request sent in the crossing in which a matrix reset starts
is lost, and a read then sets no response in PIXCFG_RDATA.

Readback
--------

The matrix answers a read request with ``pcfg_rsp_t`` from its root
register. The response of the crossing is latched in PIXCFG_RDATA, whose
fields are listed below.

=======  =========  ==============================================================
Bits     Field      Meaning
=======  =========  ==============================================================
31       valid      a response has arrived since the last read request
30:14    reserved   0
13       stuck      stuck flag that the guard has not yet reported
12       hot        hot flag that the guard has not yet reported
11:8     automask   auto-mask bit per pixel
7:4      mask       configured mask bit per pixel
3:0      inj        injection enable per pixel
=======  =========  ==============================================================

The stuck and hot flags of a region are cleared when the guard takes the
region and queues its STUCK or HOT block (:doc:`guard`), so they read 0
after that block until the region is flagged again.

A PIXCFG write with op read clears valid, and the response sets it from
the second clk_per cycle after the strobe at which it is sampled. Software
reads PIXCFG_RDATA at least four crossings after the read request. A read of
PIXCFG returns bits 27:0 of the last word written to it.

Readback queue
==============

Every read enters a 4-entry queue that holds ``rdbk_t`` (address and data)
and gives it to the link on a valid and ready handshake. A read that finds
four entries is dropped and counted in RDBK_DROP, even if an entry leaves
the queue in the same cycle. Reads leave in the order they arrived. erc_link
holds one more readback, so while the lanes can send no control block, five
reads wait and the sixth is dropped.

Requests that meet
==================

Where a command write, a unit update and a readback can meet on one
register, the outcome is fixed as listed below.

============================================  ==============================================
Case                                          Outcome
============================================  ==============================================
Write and upset of one register in a cycle    The write is stored in all three copies, and
                                              the upset is counted.
Read and write of one register                Requests act in arrival order, one per frame,
                                              so a read after a write returns the stored
                                              value.
Read of a unit counter while it counts        The read returns the counter as reported in
                                              cycle c + 1.
CNT_CLEAR and an increment in one cycle       The counter restarts from that increment.
CNT_CLEAR and a read that follows it          The read returns the cleared count plus any
                                              later increments.
Read request and response on PIXCFG_RDATA     The response sets valid. A read request
in one cycle                                  clears it only in a cycle without a response.
============================================  ==============================================

Reset
=====

The periphery reset returns every global register to its reset value,
empties the readback queue, clears SEU_CORR, RDBK_DROP, BCID_DERR and
PIXCFG_RDATA and removes any pending pixel request. ``o_rdbk_valid`` and
``o_pcfg.valid`` are low in reset. A request in the first cycle after the reset is accepted.

STREAM build
============

The STREAM build has the same register map. Its sorter fills the counters
from 0x0150 to 0x0154, which read 0 in the TRIG build, and the registers of
the trigger and the event builder keep no meaning. The differences are listed
below.

=================================  ===============================================================
Register                           In STREAM
=================================  ===============================================================
CTRL                               tot_drop and ft_en act on each frame from the next full
                                   header, and a change of either forces a full header
LATENCY, WINDOW, SPACING,          stored and read back, no effect
HIT_LIMIT, COL_LIMIT, EVB_TIMEOUT
TRIG_RECEIVED to TRIG_EVQ_OVF      read 0
EVENTS, TRUNCATED, TIMEOUTS        read 0
DROP_ALIAS                         pixel hits freed in the regions at the age limit STR_AGE_MAX
                                   (384 crossings)
DROP_PURGE                         pixel hits of storm crossings, freed in the regions
=================================  ===============================================================

The sorter counters are defined as follows. Each saturates at its width and
is cleared by CNT_CLEAR.

==============  ===================================================================
Register        Increment
==============  ===================================================================
SORT_FRAMES     one per frame sent to the encoder, late frames included
SORT_LATE       one per late frame (1 to 16 region entries of one crossing) sent
                to the encoder
SORT_DROP_AGE   one per region entry that reaches erc_sort SORT_AGE_DROP (480) or
                more crossings after its crossing, and one per region entry of a
                frame that could not be loaded for sending within BCID_TABLE
                (512) crossings of its crossing, each dropped
EOC_OVF         one per crossing in which a word was lost at a full end-of-column
                FIFO of any column, which the credit count of the DC foot rules out
SORT_STALLS     one per region entry that waits at the sorter input because its
                calendar slot still holds an earlier crossing or the calendar is full
==============  ===================================================================

SORT_DROP_AGE counts region entries, not pixel hits, so the hits not sent
are DROP_FULL, DROP_ALIAS, DROP_PURGE and DROP_FLUSH plus the pixel hits of
the entries in SORT_DROP_AGE.

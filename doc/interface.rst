=================================
Electrum-ROC Interface
=================================

.. sectnum::

Electrum-ROC reads a hybrid pixel matrix of 400 x 384 pixels (50 x 50 um)
through two clocks from one PLL. The TRIG build buffers every hit for the
trigger latency and sends triggered events on four 64b/66b lanes. This
document specifies what is visible at the ports and registers. The command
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
==========  =========  ========  =============================================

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
o_inj          out  8*N_CROW x 8*N_CCOL                injection enable of each pixel (level)
o_cal          out  1                                  calibration strobe to the front ends
i_cmd          in   4                                  command nibble, one per crossing
o_lane         out  4 x 32                             lane words, one per crossing per lane
=============  ===  =================================  ==========================================

Both resets are asserted asynchronously and released synchronously inside,
through two flops in their own domain. The rising edges of the two clocks
coincide, and clk_per is exactly ten times clk_bx.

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

The BCID of crossing x is (x - b) mod 4096, where b is the edge that sampled
the first nibble of the latest BCR symbol at or before x. The rule holds
however many BCR symbols arrive within one latency. A matrix reset does not
disturb BCIDs. After a periphery reset the BCID is not defined until the
next BCR, so a BCR must follow every periphery reset.

Calibration
-----------

Each calibration command sets o_cal high for one clk_bx cycle, at the time
given in :doc:`command`. Pulses of two commands that fall in adjacent
crossings join into one longer pulse. A front end injects a pulse into each
pixel whose o_inj is high.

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
                   leave unchanged. Every event whose window starts before the
                   crossing at which the reset ended carries the
                   history-lost flag, whether it was in flight or triggered
                   later.
i_rst_per_n alone  The matrix keeps its configuration and keeps recording,
                   and every region frees its entries while the reset lasts.
                   No command is accepted and the lanes carry 0. Events in
                   flight are lost. After the reset the command decoder
                   must lock again, the registers hold their reset values,
                   and every event whose window starts before the crossing
                   at which the reset ended carries the history-lost flag.
=================  ===========================================================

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

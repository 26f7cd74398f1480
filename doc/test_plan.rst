=================================
Electrum-ROC Test Plan
=================================

.. sectnum::

Unit tests run each unit against a model of its own document, and top-level
tests run erc_top against the reference model through the ports. Every test
starts from a random initial state, runs with assertions on and has a cycle
watchdog. The make targets are ``unit-<name>``, ``top-<case>`` and
``formal-<name>``.

Top-level cases
===============

The top-level cases are listed below with their state.

==================  ==========================================================  ===========
Case                Contents                                                    State
==================  ==========================================================  ===========
nominal             1 MHz Poisson triggers, window 1, BCR every 3,564           written
                    crossings
overlap             windows 2 to 8 with spacing 1, shared hits                  written
spacing_capacity    triggers too close and beyond the tags in flight            written
regs                register writes and reads through the command input and     written
                    the lanes, chip ID
pixcfg              mask and injection configuration, calibration injection     written
tot_drop            events without ToT                                          written
reset_bx            matrix reset alone in mid-traffic, an access in the first   written
                    cycle after it
reset_per           periphery reset alone in mid-traffic, an access in the      written
                    first cycle after it
latency_change      latency and window written with triggers in flight          written
storm               20-crossing whole-matrix storm followed by normal           planned
                    triggers, hits_lost and storm flags, no auto-mask
sweep_lag           sweeps held back past 512 crossings by a drained storm      planned
timeout             event builder timeout with overlapping windows              planned
lanes_reset_bx      matrix reset while an event is on the lanes                 planned
expiry_trigger      a trigger on the crossing where a hit's latency expires     written
cmd_errors          command bit errors and slips through the decoder            planned
mask_wait           a pixel masked while its hits wait                          written
==================  ==========================================================  ===========

Every written case passes except latency_change. Its three tags that are
still being swept when LATENCY or WINDOW is written are read out in full but
carry no history-lost flag, which the trigger table requires for every tag in
flight at a flush. Its other events match.

STREAM cases
============

The STREAM cases run ``erc_stream_top`` through its ports against the
STREAM reference model. Where the outcome depends on readout timing, every
stimulus hit must appear once in the frame of its own crossing with its
BCID, or be counted once in a drop counter read back at the end. The make
targets are ``stream-<case>``, ``stream-lanes`` for the frame decoder
self-test, ``stream-load`` for the full-chip link load, and ``stream`` for
all of them. The cases are listed below with their state.

================  ==========================================================  ===========
Case              Contents                                                    State
================  ==========================================================  ===========
cluster_regions   clusters across region and core borders, every pixel with   passes
                  its own ToT, each hit in its own crossing's frame
bcr_period        BCR every 3,564 crossings with clusters whose ToT runs      passes
                  across each BCR, status blocks every 500 crossings
rate              80 MHz/cm2 in Poisson bursts of clusters, none dropped,     passes
                  link load in the log and in results.txt
output_lag        two and a half whole-matrix crossings that put the output   passes
                  about 70 crossings behind, every frame with its own BCID
overload          twice the full chip's rated hit flow per crossing, every    passes
                  hit sent or counted once
storm             20-crossing checkerboard storm over the whole matrix, no    passes
                  storm hit sent, STORM block, no auto-mask
late64            every region of a core column full at once, entries read    passes
                  more than 64 crossings late in late frames
reset_bx          matrix reset alone in mid-traffic, a hit and a read in the  fails
                  first cycle after it
reset_per         periphery reset alone in mid-traffic, a hit and a read in   passes
                  the first cycle after it, relock and the new count
wrap              70,000 crossings, so the 16-bit crossing count wraps        passes
noisy_stuck       a noisy and a stuck pixel auto-masked, HOT and STUCK        passes
                  blocks, the auto-mask bits read back and cleared
tot_drop          CTRL.tot_drop set, cleared and set from the next full       passes
                  header, LATENCY and WINDOW stored with no effect
================  ==========================================================  ===========

Every STREAM case has been run against the design. All pass except
reset_bx, which stops at the region's decision-lag assertion in the first
crossings after the matrix reset. The model, the decoder and the checker
have also been run on the model's own lane words for every case
(``stream-lanes``). For cluster_regions and reset_bx four planted faults (a
wrong BCID, a hit moved to the next crossing, two frames swapped and a frame
left out) must each fail that run. The failures and the open points of the
specification are kept in ``dv/tests/stream_failures.md``.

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

The STREAM build is not built. Its planned cases are a cluster across regions
of different ToT checked for each hit's frame BCID, a BCR every 3,564
crossings with hits in flight, the 80 MHz/cm2 rate with the link load, a
storm whose late entries must be dropped and counted or flagged late with
their true time, and an output 70 crossings behind whose frames must keep
their own BCIDs.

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

The top-level cases run erc_top with N_CCOL = 2, N_CROW = 2 and TAG_BITS = 6
against the reference model. Each event is compared exactly, or in
conservation mode where readout timing decides whether it loses hits, and
every status and error block and the counter relations of the case are
checked (:doc:`testbench`). The cases are listed below with their state.

==================  ==========================================================  ===========
Case                Contents                                                    State
==================  ==========================================================  ===========
nominal             3 GHz/cm2, 1 MHz Poisson triggers, window 1, BCR every      passes
                    3,564 crossings, timestamp and tag wrap at full load
overlap             windows 2 to 8 with spacing 1, shared hits                  passes
spacing_capacity    triggers too close and beyond the tags in flight            passes
regs                register writes and reads through the command input and     passes
                    the lanes, chip ID
pixcfg              mask and injection configuration, calibration injection     passes
tot_drop            events without ToT                                          passes
reset_bx            matrix reset alone in mid-traffic, an access in the first   passes
                    cycle after it
reset_per           periphery reset alone in mid-traffic, an access in the      passes
                    first cycle after it
latency_change      latency and window written with triggers in flight          passes
expiry_trigger      a trigger on the crossing where a hit's latency expires     passes
mask_wait           a pixel masked while its hits wait                          passes
storm               20-crossing whole-matrix storm followed by normal           passes
                    triggers, storm and hits_lost flags, drained events, no
                    auto-mask, recovery bound of :doc:`guard`
storm_reset_bx      matrix reset alone during the storm, an access in the       passes
                    first cycle after it
storm_reset_per     periphery reset alone during the storm, an access in the    passes
                    first cycle after it
sweep_lag           sweeps held back past 512 crossings by a drained storm      passes
timeout             event builder timeout with overlapping windows              passes
truncation          events over the hit limit                                   passes
col_limit           columns over the column limit                               passes
noisy_stuck         hot and stuck pixels auto-masked under the budget           passes
lanes_reset_bx      matrix reset while events are read out and on the lanes     passes
cmd_errors          command bit errors, nibble slips and a sync burst           passes
bcr_burst           four or more BCRs within one latency                        passes
==================  ==========================================================  ===========

The checks that each bad-input case adds are given below.

================  ==================================================================
Case              Checked
================  ==================================================================
storm             Storm crossings by the guard's rule on accepted plus dropped hits,
                  the storm flag and a drain (no hits, stored hits as dropped) on
                  every event with a storm crossing, hits_lost on every event with a
                  crossing that certainly drops, one STORM block with the hits of
                  the first storm crossing, HOT_REGIONS and BUDGET_USED 0 with
                  RATE_THR at 32 (which the storm would pass if counted), and exact
                  events for windows starting after the recovery bound. Events whose
                  crossings may find a full region are compared in conservation
                  mode, and HITS_ACCEPTED plus DROP_FULL equals the model's hits.
sweep_lag         Hits 512 crossings apart in one region, both triggered while
                  sweeps lag by about 1,000 crossings, each read by its own tag
                  only. DROP_ALIAS 0.
timeout           TIMEOUTS equals the events flagged timeout, DROP_PURGE equals
                  the hits they miss, and every event without the flag holds all
                  its hits, including those it shares with a timed-out tag. The
                  run must see both kinds of event.
truncation,       Forwarded hits, dropped counts and the trunc and col_ovf flags of
col_limit         every event, and TRUNCATED.
noisy_stuck       The hot pixel masked at the decision that takes its region to
                  RATE_THR and the stuck pixel after two window strobes, each with
                  its HOT or STUCK block (DC, region row, flag kind), auto-mask
                  bits in PIXCFG_RDATA, HOT_REGIONS, STUCK_REGIONS and
                  BUDGET_USED, the hits of their neighbours, and status blocks
                  with the final counts in the quiet tail.
lanes_reset_bx    Every event leaves once and in order. An event in flight at the
                  reset may lose hits only with hist_lost.
cmd_errors        The triggers that act, every command error counter, the lock
                  lost and regained within two sync intervals (127 crossings),
                  a write with a bad CRC that has no effect, and a BCID block at
                  every sync between the lost and the repeated nibble.
bcr_burst         Every BCID from the latest BCR at or before its crossing.
================  ==================================================================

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

Targets and coverage
====================

The specification's three targets are measured on the RTL of the 48-column
slice, and code and functional coverage are collected over the unit and
top-level tests.

Slice run
---------

``make targets`` simulates erc_top with N_CCOL = 6 and N_CROW = 48, which is
24 DCs and 4,608 regions, under the settings listed below. The modules of the
slice are not inlined by Verilator, because the flattened model does not fit
in the memory of a build machine, and the model runs on two threads.

=======================  ====================================================
Setting                  Value
=======================  ====================================================
Crossings with hits      50,000, seed 1
Hit rate                 3 GHz/cm2, 34.6 pixel hits per crossing
Clusters                 Poisson, mean size 4 pixels, shapes of the
                         reference model
Triggers                 1 MHz Poisson, at most one per crossing
LATENCY, WINDOW          500, 1
SPACING                  1
Other registers          reset values (HIT_LIMIT 0xFFFF, COL_LIMIT 0x3FFF,
                         EVB_TIMEOUT 512, STORM_THR 2048, RATE_THR 128,
                         GUARD_WINDOW 4096, AUTOMASK_BUDGET 32)
BCR                      every 3,564 crossings
=======================  ====================================================

``dv/model/targets.py generate`` writes the stimulus with the case builder
of the reference model, the expected events and the trigger windows. At this
rate some region of the slice always exceeds the model's occupancy bound,
which leaves out the spill pool, so the model predicts every hit in its
events and the comparison decides what a missing hit means. The testbench
runs with ``+record_events``, which writes the decoded events without
comparing them line by line, and reads every drop, trigger and event
counter through the register path after the last event. ``targets.py
check`` then compares the run with the model as given below, and every
mismatch fails the target.

==========================  =====================================================
Item                        Check
==========================  =====================================================
Event header                label and BCID as predicted, one event per trigger
                            count, none unexpected
Rejected trigger            the predicted empty event, line for line
Hits of an event            none outside the stimulus, none twice, and a missing
                            hit only in an event flagged hits_lost, col_ovf,
                            trunc or timeout
Complete event              every line as predicted, in stream order
Missing events              equal to the evq_lost counts of later events
Counters                    HITS_ACCEPTED + DROP_FULL equals the pixel hits of the
                            stimulus, and the trigger, event, truncation and
                            timeout counters equal the decoded events
Guard                       no storm, hot or stuck region, no auto-mask
==========================  =====================================================

Figures
-------

The figures are defined as follows.

* The digital inefficiency is the fraction of the pixel hits in triggered
  windows that the chip does not send. It counts region and pool overflow
  (hits missing from an event flagged hits_lost), truncation, the column
  limit, timeouts and dead time. The target is also checked on the matrix
  drop counters, as DROP_FULL + DROP_ALIAS + DROP_PURGE + DROP_FLUSH over all
  pixel hits of the stimulus, and both figures must be below 0.1 %.
* Dead time is the time in which the chip cannot take a trigger. Its loss is
  the pixel hits in the windows of triggers that give no readout, which are
  the triggers rejected for spacing or capacity and those lost to a full
  event queue. Triggers sent while the command decoder is unlocked count as
  well, and the testbench lists them as skipped. A pixel that is still high
  gives no new hit, which is the front end's dead time and is already in the
  stimulus model.
* Encoded bits per pixel hit are the bits of every event from its start bit
  to the end of its trailer, over the pixel hits sent. Fill bits, sync
  headers, markers and control blocks are not counted, and the share of data
  blocks in all blocks is given beside it.
* Latency runs from the edge of the last nibble of a trigger symbol to the
  crossing of the lane word that holds the last bit of the event, at 25 ns
  per crossing. The 99.9th percentile is taken by nearest rank.
* The command decoder figure is the worst relock of the three seeds of
  ``unit-cmd``, each 100,000 symbols at a bit-error rate of 1e-4 with bursts
  and slips, against two sync intervals (256 crossings).

``make slice-short`` runs the same generator, testbench and checks over
2,000 crossings. It is not part of ``make test``, because the slice model
alone did not finish its Verilator front end within an hour of processor
time, which is more than the whole CI budget allows.

Coverage
--------

``make coverage`` builds every unit testbench and the top-level testbench
with ``--coverage-line --coverage-user``, runs every seed and case, merges
the data with ``verilator_coverage`` and reports lines and branches for each
file of ``rtl``, merged over instances. A line counts as covered when a
block that holds it was entered, and a branch is one arm of an ``if`` or
``case``. Exclusions are listed with their reasons in
``scripts/coverage_report.py`` and in the report. The goal is 90 % of lines
and of branches, and every cover point bin hit.

The cover points are covergroups of ``tb_targets_cover``, which watches only
the ports, the played command stream and the decoded events. They are listed
below.

=================  ==========================  ==========================================
Covergroup         Bins                        Hit when
=================  ==========================  ==========================================
cg_flags           one per event flag          a decoded event carries the flag
cg_errors          hot, stuck, budget, bcid,   an error block of that kind is received
                   evq_ovf, storm, errq_ovf
cg_corners         expiry                      a region has a hit in an event in the
                                               crossing that decides another of its hits
                                               sent in an earlier event
                   overlap_shared              one hit is sent in two events
                   mask_wait                   a hit is sent whose pixel was masked by a
                                               PIXCFG write between its crossing and its
                                               decision
                   tag_wrap_full_load          trigger ID 0 follows 63 on an event with
                                               hits, at full load
                   ts_wrap_full_load           an event with hits for a crossing at least
                                               1,024 crossings into the run, at full load
                   storm_then_normal           an event with hits and no storm flag
                                               follows a storm-flagged event
cg_bad_input       noisy_pixel, stuck_pixel,   hot or stuck error block, storm flag,
                   storm, cmd_bit_flips,       CDR bit flips or a slip in a passing run,
                   cmd_slip, trig_spacing,     spacing or capacity rejection, a trigger
                   trig_capacity, evq_full     lost to a full event queue
cg_resets          matrix and periphery,       a reset of one domain alone, begun within
                   crossed with an access in   64 crossings of a pixel edge and one
                   the first cycle after it    latency of a trigger, with a pixel edge
                                               or a command symbol in its first cycle
=================  ==========================  ==========================================

Full load means at least 90 % of the 3 GHz/cm2 rate over the last 512
crossings. The crossing of an event is found from its BCID and the BCRs of
the played command stream.

Measured results
----------------

The figures measured so far are listed below, with the make target and the
tree they were measured on.

=============================  =======================================  =====================
Figure                         Result                                   Measured by
=============================  =======================================  =====================
Bits per pixel hit, model      12.16 over 1,254 events and 42,885       ``targets.py model``
                               pixel hits (target 14)
Command relock                 worst 134 crossings (127 after a loss,   ``make unit-cmd``,
                               134 after a slip) over three runs of     3 seeds
                               100,000 symbols, limit 256 crossings
Line coverage                  97.8 % (997 of 1,019)                    ``make coverage``
Branch coverage                96.8 % (872 of 901)                      ``make coverage``
Cover point bins               28 of 35 hit                             ``make coverage``
Inefficiency, bits per hit     not measured                             ``make targets``
and latency on the RTL slice
=============================  =======================================  =====================

The coverage figures come from commit 8a9d7c0. All 22 top-level cases and
eight of the ten unit testbenches passed. The unit testbenches of the region
and of the double column did not build at that commit (the region testbench
still sets the core's CCOL and CROW and reads ``u_pool``, and the double
column file list lacks ``erc_entry.sv``), so their own runs are missing from
the figures and the coverage target fails on that count. No exclusion was
needed. The lines missed are 116 to 121 of erc_cmd_align, 121 to 124 of
erc_trig_bcid, 229 and 230 of erc_enc, 244 and 245 of erc_evb, 350 and 351
of erc_matrix, 490 to 499 of erc_region, 363 of erc_trig and 126 of
erc_trig_sweep, and the report lists the 29 branches missed by line.

The cover point bins missed are listed below with the reason.

=====================================  ==============================================
Bins                                   Reason
=====================================  ==============================================
cmd_bit_flips, cmd_slip                the bins then looked only at the errors of the
                                       testbench CDR, and cmd_errors writes its
                                       errors into the stimulus. They now also watch
                                       the played stream, and cmd_errors alone hits
                                       them (16 and 2) while nominal does not
evq_full, evq_ovf (flag and block)     no case fills the event queue
budget                                 no case uses up the auto-mask budget
errq_ovf                               no case fills the error block queue
=====================================  ==============================================

The slice targets are not measured. The Verilator build of the 48-column
slice at commit 6a83abb, in which every core is its own module because its
position is a parameter, was still in its front end after 69 minutes of
processor time and was stopped. A build at commit 8a9d7c0, where the core no
longer carries its position, was started late in the session, so the run of
50,000 crossings has no figures yet, and the three targets stay open.

Mutants
=======

A mutant is a one-line fault planted in a copy of the RTL to show that a test
notices it. The faults are deliberate test bugs and never enter the design.
``scripts/mutants_draw.sh`` draws logic lines with ``shuf`` from every file of
both builds and takes each fault from a fixed list of operators (a relation
or logic operator swapped, an addition turned into a subtraction, a constant
or reset value inverted, a negation dropped). Its fill mode gives each file of
more than 100 lines at least four rows and each smaller file with logic one.
Declarations, generate conditions, parameter overrides and the assertion
section of each module are not drawn. The table ``dv/mutants/table.tsv``
holds the old text, the new text and the test that must fail. It is committed
before its rows are run. A row leaves it only when its line is gone or the
mutant does not build (``dv/mutants/removed.tsv``), and later draws only add
rows. A row whose line has moved to another file follows it
(``dv/mutants/moved.tsv``).

``make mutants`` runs ``scripts/mutants_run.sh``, which applies each row to a
copy of the tree, checks the copy with slang, builds the simulator of the
row's test and runs the test. A row is killed only when the built test
fails, and the testbench's cycle watchdog counts as a failure. A build error,
a wall-clock time-out (``MUTANT_TIMEOUT``, 3,600 s by default) and a line
that is no longer found fail the run, and each is reported on its own row
(``LINE-GONE`` with the file and the reason). A row whose text is not on its
own line is looked for by its exact text, first in its file and then in every
RTL file, and is applied where it occurs once. Every such move is listed at
the end of the run.

A survivor is proved equivalent, waived or listed open. The proofs are
listed in ``dv/mutants/equivalent.tsv`` and run by ``make mutant-equiv``.
A reset-value mutant is proved by a SymbiYosys k-induction against the
unchanged module, in which both copies power up alike. A mutant on a line that
no build reads is shown by ``scripts/mutants_netlist.sh``, which requires the
flattened and optimized Yosys netlist of every build holding the file to stay
unchanged at the size of ``make elab``. At most two rows are waived, each with
its reason in ``dv/mutants/waivers.tsv``. An open row names the test that
will kill it in ``dv/mutants/open.tsv``.

The rows of the table are listed below by the test that must kill them, with
the state of each on this tree. ``scripts/mutants_run.sh`` (the script of
``make mutants``) ran them in subsets with at most three at a time, 82 rows
in all, and ``make mutant-equiv`` ran the proofs. A row proved equivalent counts
as such whether or not its test was run.

====================  =====  =======  ===========  =======  =====  ========
Test                  Rows   Killed   Equivalent   Waived   Open   Not run
====================  =====  =======  ===========  =======  =====  ========
``unit-region``       16     1        2            0        0      13
``unit-dcol``         7      0        0            0        0      7
``unit-dcol_stream``  1      1        0            0        0      0
``unit-eoc``          14     13       1            0        0      0
``unit-trig``         25     16       0            0        0      9
``unit-evb``          10     2        0            0        0      8
``unit-enc``          12     2        1            0        0      9
``unit-cmd``          14     1        0            1        0      12
``unit-cfg``          4      4        0            0        0      0
``unit-guard``        13     8        0            1        0      4
``unit-link``         12     10       2            0        0      0
``unit-sort``         29     14       2            0        1      12
``top-nominal``       6      1        0            0        0      5
``stream-storm``      1      1        0            0        0      0
``stream-overload``   4      0        0            0        0      4
``stream-reset_per``  2      0        0            0        0      2
Total                 170    74       8            2        1      85
====================  =====  =======  ===========  =======  =====  ========

The rows not run are owed a run of ``make mutants`` (see the README's known
issues). On the shared machine a row took from 57 s to 2,066 s with up to
three at a time, and a double-column, top or STREAM simulator spent more than
20 minutes in its front end alone.

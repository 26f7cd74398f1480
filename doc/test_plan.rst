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
checked (:doc:`testbench`).

Every case but three uses the default EOC_GROUP of 8, where the eight
end-of-column buffers form one group. reset_per_groups,
reset_per_short_groups and lanes_bx_groups run on a second build with
EOC_GROUP = 3, so the reset tree and the sweep descriptor copies serve three
groups, the last one of two buffers. A case file selects that build with the
line ``build: {eoc_group: 3}``. In a copy of erc_top whose group count was
rounded down, so that DCs 6 and 7 had no sweep copy, reset_per_groups failed
on ``a_start_closed`` of the end-of-column buffer of DC 7.

Each run starts from one random power-up state, that of the simulator's
default seed. ``make start-states``, part of ``make test``, plays the TRIG
case nominal and the STREAM case late64 again from the power-up states of
start seeds 1 to 8 (``+verilator+seed``), each of which must pass as the
default run does. The testbenches switch assertions off up to the second
clk_bx edge, because the reset synchronizers clear only at their first
clock edge with the pin low, and until then the design's assertions judged
the random state. Without that, late64 failed from start seeds 4, 5 and 7,
on ``a_one_report_per_crossing`` of erc_guard_dec and the occupancy
assertions of the STREAM end-of-column buffer, at the first edge.

The cases are listed below with their state.

========================  ==========================================================  ===========
Case                      Contents                                                    State
========================  ==========================================================  ===========
nominal                   3 GHz/cm2, 1 MHz Poisson triggers, window 1, BCR every      passes
                          3,564 crossings, timestamp and tag wrap at full load
overlap                   windows 2 to 8 with spacing 1, shared hits                  passes
spacing_capacity          triggers too close and beyond the tags in flight            passes
regs                      register writes and reads through the command input and     passes
                          the lanes, chip ID and VERSION, a held CMD_SLIP block for
                          the interval of its non-codeword
pixcfg                    mask and injection configuration, calibration injection     passes
tot_drop                  events without ToT                                          passes
reset_bx                  matrix reset alone in mid-traffic, an access in the first   passes
                          cycle after it
reset_bx_wrap             hits in every crossing after matrix resets of 2 and 4       passes
                          edges, triggers one timestamp period later
reset_bx_leaf             64-edge matrix reset alone in traffic, compared exactly     passes
                          at its release, a mask write held through it, a read of
                          PIXCFG in the first cycle after it
reset_bx_idle             matrix resets alone of 10, 3, 10 and 64 edges with no tag   passes
                          in flight, latency 60, the first sweep after three of them
                          read exactly, hist_lost up to b + 5 after the other
reset_bx_idle_ft0         reset_bx_idle on a build with FT_BITS = 0                   passes
reset_both                both resets held together after one sweep since the last    passes
                          periphery reset, with five overlaps of the two pins, the
                          first sweeps after each read exactly, a window-8 tag
                          aborted while the matrix alone is in reset
reset_per                 periphery reset alone in traffic that runs through it,      passes
                          hits before, during and right after it, an access in the
                          first cycle after it, BCIDs before the first BCR after it
reset_per_groups          reset_per at the full hit rate on three end-of-column       passes
                          groups (EOC_GROUP 3)
reset_per_windows         periphery resets alone with windows 8 and 4 in force,       passes
                          tags in flight at each reset, windows across the reset
                          and its first recorded edge after the relock, counters
reset_per_flush           reset_per_windows at window 1, so that no WINDOW write      passes
                          follows the reset, DROP_FLUSH of the reset alone
reset_per_counts          reset_per_flush without the trigger 512 crossings after     passes
                          edge e + 4, so that the run reaches the counter reads
reset_per_short           periphery resets of 1 to 7 edges under traffic and          passes
                          triggers, windows 1, 8, 4, 1, 3, 8 and 1, an access in
                          the first slot after each reset and at the relock,
                          counters after each reset, and the same with seed 4 on
                          three end-of-column groups as reset_per_short_groups
latency_change            latency and window written with triggers in flight          passes
flush_wrap                hits in every crossing around the flush of a WINDOW or      passes
                          LATENCY write, triggers one timestamp period later
expiry_trigger            a trigger on the crossing where a hit's latency expires     passes
mask_wait                 a pixel masked while its hits wait                          passes
storm                     20-crossing whole-matrix storm followed by normal           passes
                          triggers, storm and hits_lost flags, drained events, no
                          auto-mask, recovery bound of :doc:`guard`
storm_reset_bx            matrix reset alone during the storm, an access in the       passes
                          first cycle after it
storm_reset_per           periphery reset alone during the storm, an access in the    passes
                          first cycle after it
sweep_lag                 sweeps held back past 512 crossings by a drained storm      passes
timeout                   event builder timeout with overlapping windows              passes
truncation                events over the hit limit                                   passes
col_limit                 columns over the column limit                               passes
noisy_stuck               hot and stuck pixels auto-masked under the budget           passes
lanes_reset_bx            matrix reset while events are read out and on the lanes     passes
lanes_bx_groups           lanes_reset_bx with seed 2 on three end-of-column groups    passes
                          (EOC_GROUP 3)
cmd_errors                command bit errors, nibble slips and a sync burst, a        passes
                          CMD_SLIP block for every move and loss of the lock and
                          for every held lock whose interval had an invalid symbol
                          and a command
bcr_burst                 four or more BCRs within one latency                        passes
evq_overflow              window-8 sweeps hold the event builder while triggers at    passes
                          every crossing fill the event queue, triggers lost,
                          EVQ_OVF and ERRQ_OVF blocks
errq_overflow             a status block in every crossing against CTRL_CAP 15, so    passes
                          the error queue overflows, ERRQ_OVF blocks
noisy_stuck_budget        noisy_stuck with AUTOMASK_BUDGET 2, used up by the stuck    passes
                          region, BUDGET block
clear_hold                two hot regions of one DC, the upper one flagged CLR_HOLD   passes
                          crossings after the lower one is taken
clear_hold_early          the same, CLR_HOLD - 1 crossings after                      passes
clear_hold_late           the same, CLR_HOLD + 1 crossings after                      passes
guard_off                 rate guard off at GUARD_WINDOW 0, a pixel hit in every 15   passes
                          crossings, a pixel held high and background, nothing
                          flagged or masked, then a write from 0 whose window
                          takes a second pixel of the region to RATE_THR
guard_restart_reset       a pixel high across the strobe that ends the first guard    passes
                          window after a periphery reset and across the restart
                          strobe after a second reset, nothing flagged or masked,
                          later hits of the pixel sent
guard_restart_reset_ft0   guard_restart_reset on a build with FT_BITS = 0             passes
guard_restart_write       the same with GUARD_WINDOW written 0 and back to 4096       passes
                          in place of the second reset, the pixel high across
                          both writes
guard_restart_write_ft0   guard_restart_write on a build with FT_BITS = 0             passes
guard_restart_rearm       a pixel high for 400 crossings, rising while GUARD_WINDOW   passes
                          is 0 after a strobe and held across the restart given by
                          the write of 256, one STUCK block at the next strobe,
                          STUCK_REGIONS and BUDGET_USED 1, the auto-mask bit read
                          back and the later hits of the pixel lost
cmd_slip                  a lost nibble makes the misaligned window after a trigger   passes
                          symbol a trigger, cmd_slip flag and CMD_SLIP block
cmd_slip_back             a lost and a repeated nibble in one sync interval, a        passes
                          trigger symbol between them read one nibble late, held
                          CMD_SLIP block and cmd_slip flag
ft_nominal                nominal traffic with ft_en set, the bin of every hit        passes
ft_switch                 ft_en written on and then off in traffic, each event        passes
                          wholly in one mode, either mode only near a write
ft_tot_drop               fine time with tot_drop, hit fields of the bin alone        passes
ft_unmask                 a pixel unmasked while its input is high sends bin 0        passes
ft_reset_high             inputs high as the matrix leaves reset, bins of pulses      passes
                          that rise on the first edges after it
ft_storm                  storm followed by normal triggers with ft_en set            passes
ft_spill                  a full region whose last four crossings wait in the         passes
                          spill pool, none lost, their bins sent
ft_none                   nominal with ft_en written 1 on a build with FT_BITS = 0,   passes
                          CTRL reads 0 and events keep the release 1.0 format
========================  ==========================================================  ===========

The fine-time cases run on erc_top with FT_BITS = 3, except ft_none, which a
case file selects with ``ft_bits: 0`` in its geometry and which runs on a
build named sim_ft0. Every fine-time case compares the bin of every hit it
sends, so a design that sends a wrong or stale code fails it, and the
front end drives a pseudo-random code at every edge other than a leading
edge (:doc:`testbench`). In TRIG the hit of edge b + 5 after a matrix reset
is freed by the flush at the release, so the bin 0 of that edge is not seen
in an event. ft_reset_high checks instead that a pixel high from inside
the reset gives no hit, and that a pulse rising at b + 6 already carries its
bin.

The matrix leaves reset after edge b + 4, where b is the last edge at which
``i_rst_bx_n`` is sampled low, behind the two rows of its reset tree. On the
RTL before those rows, which released it two edges earlier, the model of
the later release failed reset_bx_leaf at the PIXCFG_RDATA read (the write
sent in reset was lost), while every other TRIG case with a matrix reset
passed, because each keeps its hits away from the release by the model's
margins.

On the RTL that kept counting while GUARD_WINDOW was 0, top-guard_off failed
at the eighth hit of its first pixel, which had been auto-masked after its
fifth with a HOT block of its region, and stream-guard_off failed at
crossing 546 on a short ToT, with a HOT block for the background region
of that pixel. noisy_stuck, noisy_stuck_budget and the three clear_hold
cases pass on both trees.

On the RTL whose first strobe after a periphery reset or a write of
GUARD_WINDOW from 0 ended a window, the four guard_restart cases failed at
their first error block, a STUCK block for the region of the held pixel
where the model expects none, on both FT_BITS builds.

The checks that each bad-input case adds are given below.

====================  ==================================================================
Case                  Checked
====================  ==================================================================
storm                 Storm crossings by the guard's rule on accepted plus dropped hits,
                      the storm flag and a drain (no hits, stored hits as dropped) on
                      every event with a storm crossing, hits_lost on every event with a
                      crossing that certainly drops, one STORM block with the hits of
                      the first storm crossing, HOT_REGIONS and BUDGET_USED 0 with
                      RATE_THR at 32 (which the storm would pass if counted), and exact
                      events for windows starting after the recovery bound. Events whose
                      crossings may find a full region are compared in conservation
                      mode, and HITS_ACCEPTED plus DROP_FULL equals the model's hits.
sweep_lag             Hits 512 crossings apart in one region, both triggered while
                      sweeps lag by about 1,000 crossings, each read by its own tag
                      only. DROP_ALIAS 0.
timeout               TIMEOUTS equals the events flagged timeout, DROP_PURGE equals
                      the hits they miss, and every event without the flag holds all
                      its hits, including those it shares with a timed-out tag. The
                      run must see both kinds of event.
truncation,           Forwarded hits, dropped counts and the trunc and col_ovf flags of
col_limit             every event, and TRUNCATED.
noisy_stuck           The hot pixel masked at the decision that takes its region to
                      RATE_THR, in the 65,535-crossing window opened by a write of
                      GUARD_WINDOW from 0, and the stuck pixel after two strobes of a
                      64-crossing window written after a write of 0, each with
                      its HOT or STUCK block (DC, region row, flag kind), auto-mask
                      bits in PIXCFG_RDATA, HOT_REGIONS, STUCK_REGIONS and
                      BUDGET_USED, the hits of their neighbours, and status blocks
                      with the final counts in the quiet tail.
lanes_reset_bx        Every event leaves once and in order. An event in flight at the
                      reset may lose hits only with hist_lost.
cmd_errors            The triggers that act, every command error counter, the lock
                      lost and regained within two sync intervals (127 crossings),
                      a write with a bad CRC that has no effect, a BCID block at
                      every sync between the lost and the repeated nibble, and a held
                      CMD_SLIP block for every interval with an invalid symbol and a
                      command that ends in a kept lock (nine at seed 1).
bcr_burst             Every BCID from the latest BCR at or before its crossing.
evq_overflow          Every trigger that may find the event queue full is an optional
                      event, and an absent one must be counted in the evq_lost of the
                      next event seen, with its evq_ovf flag. TRIG_EVQ_OVF equals the
                      evq_lost sum and is at least the model's bound from the earliest
                      possible sweeps. TRIG_ACCEPTED + TRIG_REJ_SPACE + TRIG_EVQ_OVF and
                      EVENTS + TRIG_EVQ_OVF equal the triggers sent. At least one
                      EVQ_OVF block is seen, their counts do not exceed TRIG_EVQ_OVF,
                      and ERRQ_OVF equals the sum of the ERRQ_OVF blocks.
errq_overflow         Status blocks with the final counts, at least one ERRQ_OVF block,
                      ERRQ_OVF equal to the sum of the ERRQ_OVF blocks and between the
                      blocks that cannot fit the lanes and the status blocks sent.
noisy_stuck_budget    The checks of noisy_stuck, and one BUDGET block with budget 2
                      after the STUCK block.
clear_hold            One HOT block for each region in order, HOT_REGIONS and
                      BUDGET_USED 2, and both auto-mask bits read back. Both hot pixels
                      count in the 65,535-crossing window opened by a write of
                      GUARD_WINDOW from 0.
guard_off             LATENCY 40, RATE_THR 5, GUARD_WINDOW 0 and AUTOMASK_BUDGET at its
                      reset value of 32. All 20 hits of a pixel high for one crossing
                      in every 15 are in their events, and so are the hit of a pixel
                      held high for 1,000 crossings and its next hit. Clusters at
                      3 GHz/cm2 take most other regions past RATE_THR in total. No HOT
                      or STUCK block comes, HOT_REGIONS, STUCK_REGIONS and BUDGET_USED
                      read 0, and PIXCFG_RDATA of both regions shows no flag and no
                      auto-mask bit. GUARD_WINDOW is then written 128. A second pixel
                      of the first region has exactly five hits from the first decision
                      that certainly counts in the window the write opens, so the
                      region reaches RATE_THR only if the window starts at the write
                      and no count of the time off reaches it. One HOT block comes,
                      the pixel's three later hits, more than a window apart, are
                      masked, its auto-mask bit is read back, and HOT_REGIONS,
                      STUCK_REGIONS and BUDGET_USED read 1, 0 and 1.
cmd_slip              The CMD_SLIP block with span 129, the move flag clear and the
                      trigger kind set, the cmd_slip flag on both events of the
                      misaligned trigger (certain, because the move is declared
                      before either event can be built), none on the trigger after
                      the move, and CMD_LOCK_LOSS 1. The move shifts the sync phase,
                      so a BCID block comes at every sync until a BCR after the
                      move records the new phase, and BCID_ERR counts them. In cmd_errors the flag is
                      required where it is certain in the same way and free on other
                      events of an interval that ends in a move or loss.
cmd_slip_back         The lock holds, so CMD_LOCK_LOSS reads 0 and no BCID block comes.
                      The misaligned trigger acts, and CMD_INVALID counts the invalid
                      windows between the two slips. One CMD_SLIP block with the held
                      bit set, the move and loss bit clear, span 129 and the trigger
                      kind comes at the closing sync. The cmd_slip flag is required on
                      both events of the trigger symbol two slots before that sync
                      (certain, because they cannot be built before the report). It is
                      free on the other events of the interval, whose departure the
                      model cannot time, and absent on the triggers of the intervals
                      before and after. In cmd_errors the flag follows the same rule
                      for every held report.
reset_per             The events of window-1 triggers for crossings from 60 before the
                      reset to 8 after its last low edge e, sent after the relock.
                      Every crossing before edge e + 5 gives an event with hist_lost
                      and no hits, and every later one an exact event with no flag.
                      A pulse held through the reset and one that starts in it give
                      no hit. Until the first BCR after the reset every BCID is the
                      crossing count modulo 4096, and a crossing before the reset is
                      counted back from edge e + 3. HITS_ACCEPTED counts the hits
                      from edge e - 3 on, with clusters at e - 4 and e - 3.
reset_per_windows     Poisson events of window W (8, then 4) leave before each reset.
                      Two window-W tags accepted just before it, whose last window
                      crossing is decided after it starts, give no event, and the
                      earlier of them has its first crossings decided before it. After
                      the relock WINDOW is written again, which flushes every waiting
                      hit, and window-W triggers for crossings from W + 1 before the
                      reset to 8 after its last low edge e, among them windows that
                      hold the reset's first edge and edge e + 5, give events with
                      hist_lost and W empty frames. The crossing 512 after e + 4 gives
                      an exact event. After each reset the counters are read.
                      TRIG_RECEIVED, TRIG_ACCEPTED and EVENTS count the triggers sent
                      after the relock, HITS_ACCEPTED the hits from edge e - 3 on,
                      DROP_FULL, DROP_ALIAS and DROP_PURGE read 0, and DROP_FLUSH counts
                      every hit from edge e - 4 to the history-lost point of the WINDOW
                      write, with clusters at e - 5 and e - 4.
reset_per_flush       The checks of reset_per_windows at window 1, seed 3, where no
                      write follows the reset. DROP_FLUSH must count exactly the hits
                      sampled from edge e - 4 to e + 4, and the event of crossing
                      e + 516 must be empty with no flag, so the hits of edge e + 4
                      must be freed and not sent again.
reset_per_counts      The checks of reset_per_flush without the trigger for crossing
                      e + 516, so that the run reaches the counter reads. DROP_FLUSH
                      must read the 32 hits sampled from edge e - 4 to e + 4.
reset_per_short       The checks of reset_per_windows for one reset of each length from
                      1 to 7 edges, at half the rated hit flow. A trigger symbol in the
                      first slot after each reset must not act. The first register
                      access after it (the WINDOW write, or the LATENCY read at window
                      1) starts in the slot after the second sync whose nibbles are
                      all sampled from edge e + 3 on, the first slot in which the
                      command document lets a relocked decoder act. Every reset is
                      held to the seventh edge after its first low edge, so e is that
                      edge, and the directed triggers, clusters and the reset's end
                      on a slot boundary are placed from it. reset_per_short_groups
                      passes as well.
flush_wrap            WINDOW 4, LATENCY 300 and WINDOW 1 are written in turn. Around
                      each write every crossing from 16 before the frame's last nibble
                      to 31 after it holds a hit, none of them triggered, and every
                      crossing 512 later is triggered. Each of those events must hold
                      only the hits of its own crossings and no flag, which needs the
                      hit of the crossing two after the frame's last nibble to be
                      freed by the second crossing of the flush.
reset_bx_wrap         Matrix resets alone of 2 and 4 edges, each with a one-pixel hit
                      in every crossing from 3 before the reset's last low edge b to
                      b + 40, none of them triggered, and a window-1 trigger for every
                      crossing 512 later, which must hold only its own hits. The
                      hits of edge b + 5, allocated at the edge where the flush
                      first acts, must be freed and not appear in the event of
                      crossing b + 517.
reset_bx_leaf         A matrix reset alone with its pin low at edges n to b (64 edges),
                      predicted without margin at the release after edge b + 4. The
                      flush at the release frees the hits of edge b + 5 and puts the
                      history-lost point at b + 6, so the window-2 events of crossings
                      b + 1 to b + 5 carry hist_lost and those of b + 6 and b + 7 do
                      not. One-edge pulses on b + 2, b + 3 and b + 4 and the cluster
                      on b + 5 appear in no event, and the clusters on b + 6 and
                      b + 7 appear in every event that covers them. A PIXCFG write
                      that masks one pixel is sent while the pin is low, the column
                      registers must take it at edge b + 5 and the region apply it at
                      b + 6, so a pulse of that pixel from b + 7 gives no hit while
                      its neighbour does, and PIXCFG_RDATA shows the mask after a
                      read request. A read of PIXCFG whose frame starts at edge b + 5
                      returns the written word.
reset_bx_idle         Four matrix resets alone of 10, 3, 10 and 64 edges at LATENCY 60
                      and window 1, each once every event has left. After the first,
                      second and fourth, the first triggered crossing (b + 20, b + 6 and
                      b + 12) holds hits in one, two and eight DCs and the next one hits
                      of other regions, and each of their events must hold exactly those
                      hits with no flag. After the third, window-1 triggers cover
                      crossings from 36 before the reset to b + 7. Every event up to
                      b + 5 carries hist_lost with no hits, among them hits stored
                      before the reset and the cluster on b + 5, and the events of b + 6
                      and b + 7 are exact. ft_en is set, and reset_bx_idle_ft0 runs the
                      same stimulus on a build with FT_BITS = 0, where CTRL reads 0. On
                      a copy of erc_matrix whose DC foot takes sw_seq as done_seq in
                      every reset cycle, both cases fail at the first sweep after the
                      first reset, on a_word_in_sweep of erc_eoc_trig, or with
                      assertions off on the event of b + 20, which is seen without its
                      hit. Run alone on that copy, the first, second and fourth rounds
                      each fail, and the third passes, because its first sweep reads a
                      crossing that the reset has wiped.
reset_both            Both resets in five rounds at LATENCY 60 and window 1, each once
                      every event has left and exactly one sweep has run since the last
                      periphery reset, the power-up reset in the first round and a
                      20-edge and an 8-edge periphery reset alone in the third and
                      fifth. Relative to the periphery's end e the matrix pin is last
                      low at b = e, e + 13, e + 52, e - 18 and e - 1. After the relock
                      LATENCY must read 500, and the first one or two triggered
                      crossings, whose hits are placed in every DC or in two core
                      columns, must give exact events with no flag, at the reset
                      registers and with BCIDs of the count that the interface gives
                      for that overlap. Then a window-8 tag at EVB_TIMEOUT 1 is decided
                      eight crossings into a 200-edge matrix reset alone, so that its
                      sweeps are aborted while every column is in reset. Its event has
                      eight empty frames, at least one event carries timeout, TIMEOUTS
                      equals the events flagged, and the next triggered crossing gives
                      an exact event. The counters are read before each reset and at
                      the end. On a copy of erc_matrix whose foot in reset no longer
                      takes sw_seq with flush_all alone, the first sweep after the
                      resets fails on a_word_in_sweep of erc_eoc_trig, or with
                      assertions off gives an event without its hits. Run one at a
                      time on that copy, the rounds with b = e, e + 13 and e + 52
                      fail, and those with b = e - 18 and e - 1 pass, because the
                      matrix leaves reset before the last flush_all reaches the feet.
                      With the abort round alone, a copy whose foot in reset also
                      ignores sw_abort alone never finishes the aborted tag, and
                      EVENTS reads 1 where 3 are expected.
====================  ==================================================================

The checks of the fine-time cases are given below.

====================  ==================================================================
Case                  Checked
====================  ==================================================================
ft_switch             ft_en is written 1 after 30 % and 0 after 65 % of 6,000
                      crossings of nominal traffic. An event whose span from trigger
                      arrival to DRAIN (100) crossings after its last decision meets
                      the settle interval of a write may come in either mode, and one
                      seen in the new mode ends the old mode for the rest of that
                      run. Every other event must be in the mode in effect, and every
                      event is decoded as wholly one mode from its option field.
ft_unmask             A pulse with bin 7 starts while its pixel is masked and stays
                      high until 15 crossings after the latest landing of the
                      unmask. Every crossing of the unmask's settle interval is
                      triggered, and exactly one of those events holds the pixel
                      with ToT 15 and bin 0. A hit of the pixel after the pulse and
                      one of its neighbour after the unmask carry their own bins.
ft_reset_high         Pixels high from b + 2 or b + 4 through b + 7 give no hit in
                      the events of b + 4 to b + 8. A pulse rising at b + 5 is freed,
                      and pulses rising at b + 6 and b + 7 carry their bins.
ft_spill              Hits of one region on 12 crossings 2 crossings apart, all
                      triggered. The last four groups find the region's 8 entries
                      busy and wait in the pool. DROP_FULL reads 0, HITS_ACCEPTED
                      every hit, and the events hold every hit with its bin.
====================  ==================================================================

Every case runs its command stream to the end of the run in SYNC and IDLE
symbols (:doc:`testbench`), so a CMD_SLIP block is expected only where the
case moves or loses the lock itself, or corrupts an interval in which a
command acts.

STREAM cases
============

The STREAM cases run ``erc_stream_top`` through its ports against the
STREAM reference model. Where the outcome depends on readout timing, every
stimulus hit must appear once in the frame of its own crossing with its
BCID, or be counted once in a drop counter read back at the end. The make
targets are ``stream-<case>``, ``stream-lanes`` for the frame decoder
self-test, ``stream-load`` for the full-chip link load, and ``stream`` for
all of them. Every case but reset_per_groups runs with the default EOC_GROUP
of 8. reset_per_groups selects a build with EOC_GROUP = 3 by the line
``build: {eoc_group: 3}``, as the TRIG cases do, so the reset tree of
erc_stream_top serves three groups, the last one of two FIFOs. In STREAM the
groups carry only the reset, and every root flop of the tree holds the same
value in every cycle, so the mapping of FIFOs to groups is not seen at the
ports. A copy of erc_rst_tree whose group count was rounded down, so that
DCs 6 and 7 had no root flop of their own, passed reset_per_groups, because
Verilator read the missing root bit as one of the others. When
erc_stream_top is read with EOC_GROUP = 3, slang reports that copy (index
out of range), so ``make lint`` reads both tops with slang at EOC_GROUP = 3
as well as at the default of 8. The cases are listed below with their
state.

=======================  ==========================================================  ===========
Case                     Contents                                                    State
=======================  ==========================================================  ===========
cluster_regions          clusters across region and core borders, every pixel with   passes
                         its own ToT, each hit in its own crossing's frame
bcr_period               BCR every 3,564 crossings with clusters whose ToT runs      passes
                         across each BCR, status blocks every 500 crossings
rate                     80 MHz/cm2 in Poisson bursts of clusters, none dropped,     passes
                         link load in the log and in results.txt
output_lag               two and a half whole-matrix crossings that put the output   passes
                         about 70 crossings behind, every frame with its own BCID
overload                 twice the full chip's rated hit flow per crossing, every    passes
                         hit sent or counted once
storm                    20-crossing checkerboard storm over the whole matrix, no    passes
                         storm hit sent, STORM block, no auto-mask
late64                   every region of a core column full at once, entries read    passes
                         more than 64 crossings late in late frames
reset_bx                 matrix reset alone in mid-traffic, a hit and a read in the  passes
                         first cycle after it
reset_bx_1 to            reset_bx with matrix resets of 1, 2, 3, 5, 6 and 7          passes
reset_bx_7               crossings
reset_bx_leaf            64-edge matrix reset alone in traffic, a mask write held    passes
                         through it and applied at b + 6, a read of PIXCFG in the
                         first cycle after it, one-edge pulses on b + 2 to b + 4
                         (ignored), frames of b + 5 to b + 7 without hist_lost,
                         frames before it with the flag
reset_per                periphery reset alone in mid-traffic, a hit and a read in   passes
                         the first cycle after it, relock and the new count, hits
                         on edge e + 2 (lost) and e + 3 (sent with hist_lost),
                         BCIDs from count 0 until the first BCR
reset_per_groups         reset_per with seed 2 on three end-of-column groups         passes
                         (EOC_GROUP 3)
reset_per_short          periphery resets of 1 to 7 edges in traffic at the rated    passes
                         flow, two one-pixel hits in every crossing from 40 before
                         each reset to e + 4, a pulse of ToT 8 to 20 in every
                         crossing from 20 before it to e + 2, a pulse held through
                         it, clusters on e - 5 to e - 3 and on
                         e + 2 to e + 4, a read in the first cycle after each reset
                         that must not act and one in the slot after the
                         confirming sync that must, HITS_ACCEPTED (hits from
                         e - 3), DROP_FLUSH (hits from e - 4 to e + 2) and
                         SORT_FRAMES (frames from e + 3) after each relock, every
                         hit certain to be sent or lost, and the same with seed 2
                         on three end-of-column groups as reset_per_short_groups,
                         with e the seventh edge after each first low edge
cnt_clear                traffic at the rated flow, then HITS_ACCEPTED,              passes
                         SORT_FRAMES, the four drop counters, SORT_DROP_AGE,
                         EOC_OVF, SORT_LATE and SORT_STALLS read, a CNT_CLEAR
                         write, the same reads (all 0), and a second burst whose
                         hits and frames alone are counted at the final reads,
                         the guard counters among them
wrap                     70,000 crossings, so the 16-bit crossing count wraps        passes
noisy_stuck              a noisy and a stuck pixel auto-masked, HOT and STUCK        passes
                         blocks, the auto-mask bits read back and cleared
guard_off                rate guard off at GUARD_WINDOW 0 with RATE_THR 5, a pixel   passes
                         hit in every 15 crossings, a pixel held high for 1,000
                         crossings and clusters at 3 GHz/cm2 elsewhere, every hit
                         sent, no error block, the guard counters 0 and no flag or
                         auto-mask bit read back
guard_restart_reset      a pixel high for 44 crossings from e1 + 4090, across the    passes
                         guard strobe that ends the first window after a periphery
                         reset ending at e1 and across the restart after a
                         one-edge periphery reset at e1 + 4103, then STUCK_REGIONS
                         and BUDGET_USED read as 0, no auto-mask bit, no error
                         block and three later hits of the pixel sent, checked by
                         conservation because the reset loses the pixel's first hit
guard_restart_reset_ft0  guard_restart_reset on the build with FT_BITS = 0           passes
guard_restart_write      a pixel high for 120 crossings from e1 + 4090, across the   passes
                         same guard strobe and across the restart given by
                         GUARD_WINDOW written to 0 (acting at e1 + 4140) and back
                         to 4096 (acting at e1 + 4176), then the reads and later
                         hits of guard_restart_reset
guard_restart_write_ft0  guard_restart_write on the build with FT_BITS = 0           passes
guard_restart_rearm      a pixel high for 400 crossings from e1 + 4160, after        passes
                         GUARD_WINDOW is written 0 (acting at e1 + 4140) and
                         across the restart given by the write of 256 (acting at
                         e1 + 4176), one STUCK block for its region at the next
                         strobe, STUCK_REGIONS and BUDGET_USED read as 1, the
                         auto-mask bit read back and three later hits of the
                         pixel lost
tot_drop                 CTRL.tot_drop set, cleared and set from the next full       passes
                         header, LATENCY and WINDOW stored with no effect
cnt_clear_drops          a periphery reset with one hit on every edge from e - 4 to   passes
                         e + 2 (DROP_FLUSH), an invalid symbol, a stray DATA
                         symbol and a bad CRC, the cmd_slip lock move with its
                         CMD_SLIP and BCID blocks (CMD_LOCK_LOSS, BCID_ERR), a
                         storm crossing of half the matrix (DROP_PURGE, STORMS,
                         STORM block), a fifth group in every region one crossing
                         after four others (DROP_FULL), the late64 pattern
                         (SORT_LATE), then every counter of the register map read
                         against the model, exactly or within its bounds, with
                         the hits not sent balanced against the drop counters of
                         those reads, a CNT_CLEAR write, every counter read as 0,
                         and a second burst counted from the clear alone
cmd_slip                 a lost command nibble before a trigger symbol, which acts   passes
                         misaligned, the lock move at the next sync with its
                         CMD_SLIP block (count of the last good sync, span, kinds),
                         a BCID block at every later sync until a BCR, and the
                         command counters and BCID_ERR read back
cmd_slip_back            a nibble lost and one repeated 12 slots later in one sync   passes
                         interval, a trigger symbol read misaligned and a BCR
                         before the loss, the held CMD_SLIP block at the closing
                         sync, no lock loss and the command counters read back
ft_rate                  80 MHz/cm2 in bursts with ft_en set, every hit sent with    passes
                         its bin in its own crossing's frame
ft_switch                ft_en written 1 and then 0 in running traffic, frames near  passes
                         each write in either mode, every other frame in the mode
                         in effect, exactly two changes of mode decoded
ft_tot_drop              tot_drop set, cleared and set again with ft_en set, the     passes
                         bin alone as the hit field while tot_drop is set
ft_high                  pixels high through a matrix reset and rising at b + 5      passes
                         (bin 0 at b + 5), pulses rising at b + 6 with their bins,
                         a pixel unmasked while high (ToT 15, bin 0, in the frame
                         of any crossing of the unmask's settle interval)
ft_storm                 storm with ft_en set, then traffic whose hits carry their   passes
                         bins
ft_off                   FT_BITS = 0 build, ft_en written 1 reads back 0, VERSION    passes
                         0x0102, every frame in the release 1.0 format
=======================  ==========================================================  ===========

On commit 2cdd3e5, a fine-time tree before the two repairs, ``make stream``
passed with every fine-time case, every other STREAM case, the lane
self-test and the full-chip load, in 8 min 21 s with the simulators built
and 0.74 GB at most. A copy of the stimulus of
ft_rate and of ft_storm with every bin moved up by one failed at the first
hit, in the line comparison and in the bin check of the hits file. STREAM
has no spill pool, so the spill-pool case of fine time exists in TRIG alone
(ft_spill). Every fine-time case but ft_switch and ft_off requires a
bin with every hit sent (``BINS_ALL``), and every frame must carry fine time
exactly as the model's mode for its crossing gives it.

Every STREAM case runs in ``make test``, whose result on the present RTL
is given in :doc:`release` (section CI targets). On the RTL before the
matrix reset tree, reset_bx, reset_bx_1 to reset_bx_7 and reset_bx_leaf
failed with the model of the later release, each at a frame of edge b + 3,
which that RTL recorded. The model, the decoder and the checker also run on
the model's own lane words for every case (``stream-lanes``).
For cluster_regions, reset_bx, ft_rate and ft_storm four planted faults (a
wrong BCID, a hit moved to the next crossing, two frames swapped and a
frame left out) must each fail that run, and for ft_rate and ft_storm so
must a fifth, one bin changed. Both lane self-tests also decode the flag
vectors of the model, in which bcid_err is set, and a copy of each with one
bcid_err bit cleared must fail. No top-level case sets bcid_err, so the flag
is exercised end to end only in the decoders. The flag is set by the double
flips of ``make unit-trig`` (seeds 56 and 57) and ``make unit-sort`` (seeds
24 and 25), which also count BCID_DERR pulses, and ``make unit-evb`` and
``make unit-enc`` set it at random on the events and frames they send. The failures and the open
points of the specification are kept in ``dv/tests/stream_failures.md``.

erc_sort drops a frame that would load TABLE (512) or more crossings after
its crossing (:doc:`sort`, Frame flags). No STREAM case reaches that age,
so the drop is tested by ``make unit-sort`` and the sorter proofs alone. To
measure how close the cases come, a copy of the tree before the drop was
given a monitor of the age at every frame load in erc_sort_frame and ran
``make stream-overload`` and ``make stream-output_lag``. The results are
listed below.

==============  ======  ==================
Case            Loads   Largest load age
==============  ======  ==================
overload        3,281   368 crossings
output_lag      15      114 crossings
==============  ======  ==================

The cases run 2 x 4 cores, where a crossing holds at most 128 region
entries, so a frame ahead of a waiting late frame drains in about 25
crossings. The STREAM slice at twice the rated flow reached a lag of 492
crossings to the last bit of a frame on release 1.0 (STREAM slice below). A
top-level case that passes 512 needs a long frame ahead of a late entry that
reached erc_sort more than 460 crossings old, or a calendar backlog of the
same length. No such case has been written.

STREAM slice
------------

``make stream-slice`` runs ``erc_stream_top`` with N_CCOL = 6 and N_CROW =
48 (48 x 384 pixels, 24 DCs) at the hit flow of the whole chip, so that
erc_sort, erc_enc and the link carry the full chip's load. The settings are
listed below.

=======================  ====================================================
Setting                  Value
=======================  ====================================================
Crossings of traffic     seeds side by side (``make stream-slice``), by
                         default seeds 1 to 4 of each case with 5,000
                         measured crossings after 1,500 of warm-up, or one
                         run of 3,000 (``make stream-slice-short``)
Hit flow, case rated     7.68 pixel hits per crossing, the full chip at
                         80 MHz/cm2, which is 667 MHz/cm2 on the slice
Hit flow, case double    15.36 pixel hits per crossing
Clusters                 Poisson, mean size 4 pixels, shapes and ToT of the
                         reference model
Registers                STORM_THR 0xFFFF, hot-pixel masking off, BCR every
                         3,564 crossings
Seeds                    ``STREAM_SLICE_SEEDS``, and for
                         ``make stream-slice-short`` 1 (rated) and 2 (double)
=======================  ====================================================

The rated case is exact. Every hit must be sent in the frame of its own
crossing with its BCID and no flag, frames must leave in crossing-count
order and match the model's frames line by line, and every drop counter,
SORT_LATE and SORT_STALLS must read 0.

``STREAM_SLICE_FT_EN=1`` sets ft_en with the registers of both cases, and
``STREAM_SLICE_RATE=<MHz/cm2>`` sets the full chip's hit rate that the rated
case carries (the double case carries twice that rate). The rated case at
a given rate is the measure of whether the link carries it with fine time.
The link fits when that case passes, that is when every hit is sent with
its bin in its own crossing's frame, no frame is late, and every drop
counter, SORT_LATE, SORT_STALLS and EOC_OVF read 0. The slice is run at
and around the highest rates at which the full chip with fine time stays
within the 85 % budget and within the link on the reference model
(``make stream-ft-rates``, :doc:`reference_model`). The run at 79 MHz/cm2,
the higher of the two (``make stream-slice STREAM_SLICE_FT_EN=1
STREAM_SLICE_RATE=79``, seeds 1 to 4), is given in :doc:`release` (section
Measured results). The 66 and 75 MHz/cm2 points have not been run with fine
time.

The double case runs in conservation mode. Every hit must be sent once or
counted once by the balance of the drop counters, frames not flagged late
must keep crossing order, SORT_LATE and SORT_FRAMES must equal the late and
all frames decoded, and the run must finish before the cycle watchdog. The
link load and the pixel hits sent per 32-bit link word are printed for both
cases beside the model's full-chip load of ``make stream-load``.

The testbench checks every hit of a seed, warm-up included. ``targets.py
stream`` then adds the seeds of a case. It counts the stimulus hits, the
hits sent and the frames of the measured crossings from ``hits.txt`` and the
decoded frames, and requires the decoded frames to agree with the
testbench's own totals. The link load, the hits per link word, the lag and
the counters are whole-run figures, because the testbench measures the load
from the first frame to the last and the counters are cumulative. The step
fails when a seed did not pass, when the measured crossings of a case add to
less than 20,000 or when a seed's warm-up is shorter than 1,500 crossings.
``make stream-slice-figures`` repeats that step on seeds already run, and
``make targets-figures`` does the same for the TRIG seeds.

The slice is built like the TRIG slice (see Slice run), with the core
library verilated for STREAM and linked through the stand-in. The runs of
the present RTL are given in :doc:`release` (section Measured results).
Both cases passed ``make stream-slice`` on the STREAM RTL and slice
testbench of release 1.0 (commit c51f0f2), with seeds 1 to 4 of each case
side by side, each with 5,000 measured crossings after 1,500 of warm-up.
That target took 19 min 55 s with the slice build and 1.8 GB at most. Its
figures are listed below, the counts of the measured crossings among them.

======================================  ===================  ===================
Item                                    rated                double
======================================  ===================  ===================
Measured crossings (warm-up)            20,000 (6,000)       20,000 (6,000)
Pixel hits of the measured crossings    152,529              305,567
Sent of them                            152,529              70,574
Frames of them (late)                   17,068 (0)           39,163 (39,163)
Pixel hits, whole runs                  198,072              396,868
Pixel hits sent, whole runs             198,072              105,690
Link load, whole runs, first frame to   80.10 % of 26,430    98.41 % of 28,080
last                                    crossings            crossings
Pixel hits per link word, whole runs    2.410                0.986
Largest lag to the last bit             82 crossings         492 crossings
DROP_FULL, DROP_ALIAS                   0, 0                 1,523, 266,208
SORT_DROP_AGE (entries)                 0                    13,104
SORT_LATE, SORT_STALLS                  0, 0                 48,801, 526
Simulation wall time of a seed          at most 4.4 min      at most 4.1 min
Peak memory of a seed                   0.04 GB              0.04 GB
======================================  ===================  ===================

On release 1.0 the rated case used 80.1 % of the link, below the full
chip's load on the reference model (``make stream-load``, :doc:`release`).
Every hit was sent in the frame of its own crossing, and no counter moved.
A link word is one of the two 32-bit words of a data block. On commit
b9050a6, a tree before release 1.0, a build that kept erc_core as a
hierarchical block of Verilator took 13.7 to 25.0 minutes a seed of the
rated case.

At twice the flow the link is full, and from the end of the warm-up on every
frame is late. Each late entry reaches erc_sort after its slot was released
and leaves as a late frame of about two hits, so on release 1.0 the slice
sent 23 % of the hits of the measured crossings, fewer than at the rated
flow, and the rest
age out in the regions (DROP_ALIAS) and in erc_sort (SORT_DROP_AGE), where
they are counted. Every hit was sent once or counted once, frames not
flagged late kept crossing order and no run hung, so the case passes.
Because every measured frame is late, that order check acts only on the
frames of the first crossings of each seed. The double case of
``make stream-slice-short`` gave 1.090 pixel hits per link word over its
3,000 crossings on release 1.0, as on the same stimulus before the late
buffer, so the late buffer shows no gain at this flow.

Guard decision unit test
========================

erc_guard_dec has no document of its own, so ``unit-guard_dec`` checks it
against a model of its behaviour in the STREAM section of
:doc:`microarchitecture`. Each xflags pulse must become exactly one
crossing of the broadcast with ``dec_valid``, its ``dec_ts`` and
``dec_storm``, in order, in the crossing that starts at the first edge
ending a ``bx_stb`` cycle after the pulse. The sweep fields must stay 0,
``flush_all`` must be set from the first edge in reset until the first
``bx_stb`` edge after it, and the broadcast must not change at any other
edge. Where the specification is silent, for a pulse in the ``bx_stb``
cycle itself, either that edge or the next is accepted, and a run must keep
to one of the two. Every run has four resets of random length, each
released with a pulse in its first cycle, and about 4,000 crossings with
random gaps and storm bits. The runs are listed below.

========  =========================================  ========
Seeds     Settings                                   Result
========  =========================================  ========
1 to 3    pulse 1 to 9 cycles after bx_stb, random   pass
4         pulse in the bx_stb cycle                  pass
5         pulse 9 cycles after bx_stb                pass
========  =========================================  ========

In seed 4 the pulse of a ``bx_stb`` cycle goes out at the edge that ends
that cycle.

Sorter proofs
=============

The erc_sort proofs run on one harness at a small sorter, described with
the properties in :doc:`sort`. Every proof task is a k-induction of length
one, so it holds for any number of cycles from reset, and the cover run is
bounded at 15 cycles. A task assumes the invariants of the tasks named in
its row, each proved without it. The tasks are listed below. Run time is
the wall time of the make target, and peak memory is the largest sum of the
resident sets of its processes (Yosys, smtbmc and the solver), sampled
every half second. Each is the larger of two runs on commit 4483584, before
the frame drop of :doc:`sort` (Frame flags), on the shared eight-core
machine at a load average of about 23. The harness of that tree had six
covers. The results of the present tree are those of ``make formal``
(:doc:`release`, section CI targets), and the run times after the frame
drop are in the formal table below.

====================  ===============  ==========================  ==============  ========  ===========
Make target           Engine           Assumes                     Result          Run time  Peak memory
====================  ===============  ==========================  ==============  ========  ===========
formal-sort_lists     smtbmc bitwuzla                              proved          40 s      397 MB
formal-sort_frames    smtbmc yices                                 proved          7 s       315 MB
formal-sort_release   smtbmc yices                                 proved          75 s      72 MB
formal-sort_count     smtbmc yices     lists, frames               proved          19 s      390 MB
formal-sort_sorter    smtbmc bitwuzla  frames, release             proved          141 s     91 MB
formal-sort_output    smtbmc bitwuzla  frames, release, sorter     proved          70 s      92 MB
formal-sort_order     smtbmc bitwuzla  frames, release, sorter,    proved          146 s     352 MB
                                       output
formal-sort_reach     smtbmc yices                                 6 of 6 reached  16 s      363 MB
====================  ===============  ==========================  ==============  ========  ===========

The harness reaches the frame drop with its table of eight crossings, and
sort_reach has two covers for it, a dropped late frame and the dropped
second group of a frame, eight in all. The harness reads the head pointer
of a slot past its bcid_err bit.

With yices the lists task did not decide in three minutes, the output step
in five and the order step in ten, and the sorter step took two and a half
minutes. Bitwuzla decides each in about two minutes, so these tasks use it.
One k-induction of the order over all its invariants at once did not decide
in five minutes with either solver, which is why the order is proved in four
steps.

To show that the checks can fail, the deliberate test bugs below were
applied to copies of the RTL, never to the design, and run by hand with sby
as a bounded check of 15 cycles on the harness. They are not make targets.

==============================================  ==================================
Test bug in the copy                            Caught by
==============================================  ==================================
erc_sort_frame loads a late frame as not late   order invariant, cycle 7
erc_sort_frame lets an entry join the late      entry count, cycle 4
buffer in the cycle the buffer is loaded
erc_sort_frame drops a frame only past an age   load age invariant of the frames
of TABLE (``>`` for ``>=``)                     group (sort_frames)
erc_sort_frame loads the second group of a      an invariant of the frames group
dropped frame                                   (sort_frames)
erc_sort_frame counts one entry fewer for a     entry count (sort_count)
dropped group
==============================================  ==================================

The first of the three new bugs passes the same bounded check when the load
age invariant is taken out of the harness, so that invariant is the one that
finds it. The same three bugs, and a late buffer that is never dropped,
were run with ``unit-sort`` seed 1 on copies of the RTL, with the results
below.

==========================  ==============================  ====================================
Test bug in the copy        RTL assertions compiled in      Compiled out (``+define+SYNTHESIS``)
==========================  ==============================  ====================================
``>`` for ``>=``            ``a_load_age``                  frame loaded at an age of TABLE or
                                                            more, entries sent after TABLE
second group loaded         ``a_frame_hit``                 hit item outside a frame
late buffer never dropped   ``a_load_age``                  frame loaded at an age of TABLE or
                                                            more, entries sent after TABLE
one entry fewer counted     ``a_entries_once``              ``drop_age`` below the model
==========================  ==============================  ====================================

Targets and coverage
====================

The specification's three targets are measured on the RTL of the 48-column
slice, and code and functional coverage are collected over the unit and
top-level tests.

Slice run
---------

``make targets`` simulates erc_top with N_CCOL = 6 and N_CROW = 48, which is
24 DCs and 4,608 regions, under the settings listed below. The core is
verilated once into a library (``--lib-create``), and the slice links one
stand-in module per core position (``dv/tb/slice/erc_core.sv``), because
the core takes its position as ports. The stand-in has the ports and the
STREAM parameter of erc_core and calls the library through DPI
(``dv/tb/slice/erc_core_lib.cpp``). The model runs on one thread with
assertions on, and the core library is verilated with the same flags as
the rest and compiled at -O2. A new core library alone is linked again into a built slice, which
takes a few minutes instead of a whole build.

The stand-in hands the grant to the library in a call of its own, because
no output of erc_core depends on i_gnt within a cycle. The requests and bus words come from the state of the
entries and from the broadcast, and the grant only reaches the next state,
which the library computes at the next clock edge. Verilator's own wrapper
passed every input in one call and read every output back, so the request of
each core, the bus slices and the grants of every core of its DC formed one
combinational loop (UNOPTFLAT on o_gnt of erc_core_bus). The simulator
settled that loop by iteration on every evaluation. The library evaluates
every change of the grant at once and stops the simulation if an output
moves with it, so a later change of the core that makes an output follow
the grant cannot pass unseen. The check was tried on a copy of erc_core
whose o_req was masked by i_gnt, and the run stopped at the first grant.
The stand-in also stops at time 0 if the library was built for the other
STREAM value or FT_BITS, or if a port's storage differs from the library's.
It passes each core's fine-time codes (i_ft) to the library with the other
inputs.

``make targets FT_EN=1`` writes ft_en with the settings, so every event
carries fine time and every hit's bin is compared, and ``SLICE_RATE=<s>``
scales the hit rate of 3 GHz/cm2 by s. Either gives the runs a folder of
their own (``build/slice/targets_ft``, ``targets_ft_rate<s>``), and both
also apply to ``make slice-short``. The bits-per-hit verdict keeps the
target of 14, which the release 1.0 format was measured against. At a
raised rate the link fits when no event is lost to the event queue
(TRIG_EVQ_OVF 0, no evq_ovf flag) and no event carries col_ovf. Region and
pool overflow (hits_lost, DROP_FULL) is the matrix's own limit and is
counted against the inefficiency target. ``make slice-rate-model`` gives
the model's estimate of that rate (:doc:`reference_model`).

On commit 5862bfa, a fine-time tree before the two repairs,
``make slice-short FT_EN=1`` (2,000 crossings, seed 1) sent every one of
49 events with fine time and every event, readback and counter as the
model, with 0 of 1,708 hits in measured windows lost, 15.38 bits per pixel
hit, which fails the target of 14, and 0.800 us at the 99.9th percentile. The
simulation took 2 min 8 s and 29 MB, and the whole target 20 min 37 s with
the slice build, at a peak of 2.26 GB during that build.

The build was laid out this way after the Verilator front end was measured
at several sizes, as listed below. A flattened core costs about 6 s and
100 MB of front end, so the 288 cores of the slice would need about 29 GB.
Verilator's own hierarchical mode elaborates every core in its first pass
(4.2 GB) and holds that memory while the blocks are built. With the cores as
stubs, the data-flow optimizer is the stage that grows faster than the
slice. The DC request and bus chains were one variable each, which the
optimizer had to cut into links and which the scheduler settled in a loop
with the optimizer off, so the chains are now split per link. The
optimizer's synthesis step still grew from 9 s at 16 core rows to 97 s at
48, so it is turned off for the slice build. The runs were made on commit
c1b4210, on a shared machine at a load of 25 to 30 on 8 cores, where a
process got 30 to 50 % of a core.

==========================================  ===================  ===========
Front end run (Verilator 5.052)             Wall time            Peak memory
==========================================  ===================  ===========
Matrix alone, flattened core, 1 x 1 cores   7 s                  0.12 GB
Matrix alone, flattened core, 1 x 2 cores   12 s                 0.22 GB
Matrix alone, flattened core, 1 x 4 cores   26 s                 0.42 GB
Testbench, flattened, 1 x 48 cores          killed at 14.7 min   4.4 GB
``--hierarchical``, 6 x 48, first pass      45 s                 4.2 GB
``--hierarchical``, 6 x 48, top with stubs  stopped at 14 min    4.2 GB
Testbench, core stubs, 6 x 16               35 s                 0.29 GB
Testbench, core stubs, 6 x 48               stopped at 7.6 min   0.50 GB
Same, chains split                          3.5 min              0.52 GB
Same, chains whole, optimizer off           2.6 min              0.55 GB
==========================================  ===================  ===========

=======================  ====================================================
Setting                  Value
=======================  ====================================================
Measured crossings       50,000, as seeds 1 to 4 of 12,500 each, run side
                         by side (``make targets``)
Warm-up                  1,500 crossings ahead of each seed, not measured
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

Each seed is a run of its own. Hits and triggers start with the warm-up, and
a trigger is measured when its window begins at or after the end of the
warm-up, which is the latency plus 1,000 crossings. Every figure is taken
over the measured triggers only, except the inefficiency from the matrix
drop counters. The counters are cumulative, so that figure covers the whole
run of each seed, warm-up included. ``targets.py combine`` adds the figures
of the seeds, takes the percentile over the union of their latency samples
and gives the verdicts. It fails when a seed has no figures, when the
measured crossings add to less than 50,000 or when a seed's warm-up is
shorter than 1,500 crossings.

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

The build and run of ``make targets`` with Verilator's own library wrapper
on two threads took the time and memory listed below, each row on the tree
of the commit in its last column, measured with ``/usr/bin/time -v`` on the
shared machine described above. The C++ of the slice is four compile units
of up to 36 MB, built at -Os with three jobs.

============================================  =========  ============  ============  =======
Step                                          Wall time  CPU time      Peak memory   Commit
============================================  =========  ============  ============  =======
Core library, Verilator                       15 s       7 s           0.12 GB       c1b4210
Core library, C++                             2.0 min    1.1 min       not recorded  c1b4210
Slice, Verilator                              8.5 min    3.8 min       0.66 GB       c1b4210
Slice, C++                                    38.5 min   18.9 min      1.39 GB       c1b4210
Run of ``make slice-short``, 5,116 crossings  21.2 min   not recorded  0.08 GB       c1b4210
Slice build, ``JOBS=3``                       23.7 min   26.9 min      1.16 GB       7de9f11
Run of ``make slice-short``,                  5.0 min    7.0 min       0.03 GB       7de9f11
5,378 crossings
Run of one seed of ``make targets``,          41.5 to    29.3 to       0.03 GB       0e8b93d
17,283 crossings, four side by side           43.3 min   30.6 min
============================================  =========  ============  ============  =======

With that wrapper most of the Verilator time of the slice (320 s of 507 s)
was spent in the scheduler on the loop of the grant. A seed of
``make targets`` simulates 17,283 crossings (preamble, 1,500 of warm-up,
12,500 measured, latency, drain, readback and the testbench's margin), and
on that build it ran at about 7 crossings per second, with the four seeds
side by side at a machine load of 30 to 40 on 8 cores, 48 minutes in all.

On commit 71f3599 the stand-in was measured against that wrapper on a
slice of 2 x 8 cores,
built by ``make build/slice/sim`` with ``SLICE_PARAMS="-GN_CCOL=2 -GN_CROW=8
-GTAG_BITS=6"`` and ``SLICE_THREADS`` as listed. Each build ran the stimulus
of ``targets.py generate --crossings 2000 --core-cols 2 --core-rows 8``
(5,360 crossings to the end of the run) with ``+record_events``, directly
and not through a make target. Every build wrote the same events, readbacks,
blocks and event times as the first, byte for byte. The machine ran at a
load of 15 to 38 on 8 cores during these runs, so the CPU time of the run
is given beside its wall time, and the rate is taken on the CPU time.

The table lists each build with its runs, in the order they were made.

=====================================  =======  ===========  ============  =============
Build of the 2 x 8 slice               Threads  Run wall     Run CPU       Crossings per
                                                time         time          CPU second
=====================================  =======  ===========  ============  =============
Verilator's wrapper (before)           2        54 s, 79 s   41 s, 76 s    129, 71
Stand-in, grant apart                  2        41 s, 309 s  41 s, 292 s   131, 18
Stand-in, grant apart                  1        10 s, 67 s   8.9 s, 9.8 s  600, 549
Same, no evaluation without a change   1        120 s        8.2 s         657
Same, grant checked                    1        180 s        7.0 s         769
=====================================  =======  ===========  ============  =============

On two threads the worker threads spent 64 % (wrapper) and 82 % (stand-in)
of the samples of ``perf record`` waiting for each other, because every
core is evaluated in a DPI call, which Verilator runs on one thread, and the
rest of an evaluation is too small to share. On the loaded machine a
waiting thread also waits for a processor, which is why the same binary
took 41 s and 309 s. The slice is therefore built for one thread, and
most of the gain in the table comes from that. Four threads were not tried
for the same reason. The core library was compiled at -Os in these builds. The builds of the 2 x 8 slice took
2.8 to 5.2 min of wall time and 0.43 to 0.49 GB at their peak. The wrapper
was not built for one thread, so its own share of the gain is not measured
apart.

On commit 76f2ed2 the 48-column slice with the stand-in was built by ``make
build/slice/sim`` (one thread) while the machine ran at a load of 15 to 38,
with the build processes at a lower priority than the others. Its run was
timed on the stimulus of ``targets.py generate --crossings 300`` cut after
edge 600 and run with ``+watchdog=50``, so that it ends at crossing 651 with
a watchdog failure. The same stimulus on the build with Verilator's wrapper
(two threads) was stopped after 9 minutes and 78 s of CPU time before it
reached the end. The table gives both beside the build of Verilator's
wrapper made on the same day at a lower load.

=================================  ====================  ====================
Item                               Verilator's wrapper,  Stand-in, one thread
                                   two threads
=================================  ====================  ====================
Build, wall time                   23.7 min              73.0 min
Build, CPU time (all processes)    26.4 min              33.0 min
Build, peak memory                 1.16 GB               1.55 GB
Verilator front end, CPU time      218 s                 107 s
Run to crossing 651, CPU time      over 78 s (stopped)   30.4 s
Run to crossing 651, wall time     over 9 min (stopped)  44 s
Crossings per CPU second           below 8.3             21.4
=================================  ====================  ====================

At 21.4 crossings per CPU second the 53,116 crossings of ``make targets``
take about 41 minutes of CPU time, against the 3.7 hours measured before
with the wrapper on an idler machine.

On commit 4985ae8 the same cut run was made on variants of the 48-column
stand-in, which
differ only in the core library and were linked to the same slice objects.
All wrote the same events, readbacks, blocks and event times.

=============================================  ============  ==============
Core library of the 48-column slice            Run CPU time  Crossings per
                                                             CPU second
=============================================  ============  ==============
Every call evaluated, no grant check, -Os      46.6 s        14.0
No evaluation without a change, grant checked  30.4 s, 28.8  21.4, 22.6
Same, -O2                                      26.2 s, 26.8  24.8, 24.3
=============================================  ============  ==============

The slice is built with the library at -O2 (``SLICE_CORE_OPT``). The
compile of the library at -O2 took 1.6 min of CPU time and 0.35 GB.

On commit b99c61f ``make slice-short`` passed on the stand-in built for one
thread, with the library at -Os and at -O2, and gave the figures of the
build with Verilator's wrapper at both levels. The simulation of its 5,360
crossings took 324 s of wall time and 239 s of CPU time at -Os, and 330 s
and 223 s at -O2, which is 16 to 17 crossings per second. The run listed
above on the wrapper took 21.2 min for 5,116 crossings.

Results
-------

The results of ``make targets`` on the present RTL are given in
:doc:`release` (section Measured results). On release 1.0 (commit c51f0f2)
the target ran with its defaults (seeds 1 to 4, 12,500 measured crossings
each after 1,500 of warm-up) and the slice build, in 26 min 21 s in all and
1.3 GB at most, of which 10.1 to 10.3 min a seed at 0.03 GB. Every seed's
events, readbacks and counters matched the model, and the BITS and LATENCY
lines of every run were reproduced from the decoded events and their times.
Combined, the four seeds gave the figures that the release document gives
for the present RTL, but for the latency, 0.950 us at the 99.9th percentile
and 1.000 us at most. The seeds gave the figures below.

====  ======  ===========  ====  ===============  ============  =========
Seed  Events  Hits in      Lost  Bits per pixel   Latency       Wall time
              windows            hit              p99.9
====  ======  ===========  ====  ===============  ============  =========
1     279     9,718        0     12.14            1.000 us      10.3 min
2     303     10,238       0     12.19            0.900 us      10.1 min
3     266     8,811        0     12.29            0.950 us      10.2 min
4     298     10,098       0     12.15            0.925 us      10.1 min
====  ======  ===========  ====  ===============  ============  =========

On commit 7de9f11, a tree before the two-crossing flush and the periphery
reset stretch, the same seeds gave the same events and counts on the build
with Verilator's library wrapper and on the stand-in, with 0.975 us at the
99.9th percentile. On release 1.0 no hit of a measured window was lost, so
the drop breakdown by cause (overflow, column limit, truncation, timeout,
dead time) was zero, and none of the hits that the matrix counters
recorded as DROP_FULL fell in a triggered window.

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
  blocks in all blocks is given beside it. ``targets.py`` encodes each
  decoded event again with the reference model's encoder, and the sum over
  all events of a run must equal the testbench's BITS total.
* Latency runs from the edge of the last nibble of a trigger symbol to the
  crossing of the lane word that holds the last bit of the event, at 25 ns
  per crossing. The 99.9th percentile is taken by nearest rank.
  ``targets.py`` takes each event's crossing from the testbench's event times
  (``got_times.txt``) and the trigger's edge from the stimulus, and over all
  events of a run the percentile and the maximum must equal the testbench's
  LATENCY line.
* The command decoder figure is the worst relock of the three seeds of
  ``unit-cmd``, each 100,000 symbols at a bit-error rate of 1e-4 with bursts
  and slips, against two sync intervals (256 crossings).

``make slice-short`` runs the same generator, testbench and checks over
2,000 crossings and ends with a ``PASS slice-short`` or ``FAIL slice-short``
line. It is not part of ``make test``, because its build takes about
30 minutes of processor time and its run 5.4 minutes (tables above), well
over the 15 minutes it may take on two cores in CI.

Coverage
--------

``make coverage`` builds every unit testbench, the TRIG top-level testbench
and one STREAM top-level testbench for each geometry and group size of the
STREAM cases
with ``--coverage-line --coverage-user``, runs every seed and case, merges
the data with ``verilator_coverage`` and reports lines and branches for each
file of ``rtl``, merged over instances and builds. A line counts as covered
when a block that holds it was entered, and a branch is one arm of an ``if``
or ``case``. Exclusions are listed with their reasons in
``scripts/coverage_report.py`` and in the report. The goal is 90 % of the
lines and 90 % of the branches of the design as a whole, and every cover
point bin hit.

The report ends with one verdict line for each check and a ``PASS coverage``
or ``FAIL coverage`` line. The target fails when any of the following holds:

* a build or a run fails, other than a case listed in ``KNOWN_FAIL`` of the
  Makefile, which is reported as XFAIL,
* the line of an exclusion no longer holds its text,
* a file of ``rtl/erc_trig.f`` or ``rtl/erc_stream.f`` has no figure, other
  than a package with no code and the five files without points named
  below,
* the data holds no line, branch or cover point figure,
* the lines or the branches of all files together are below 90 %,
* a covergroup of the table below has no bin in the data,
* a cover point bin is missed.

Each file is also reported against 90 %, and a file below it is named in
the report without failing the target. ``make coverage`` is part of
``make ci``.

The cover points are covergroups of ``tb_targets_cover``, which watches only
the ports, the played command stream and the decoded events. They are listed
below.

=================  ==========================  ==========================================
Covergroup         Bins                        Hit when
=================  ==========================  ==========================================
cg_flags           one per event flag          a decoded event carries the flag
cg_errors          hot, stuck, budget, bcid,   an error block of that kind is received
                   evq_ovf, storm, errq_ovf,
                   cmd_slip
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
                   guard_restart_high          a pixel is high, with the matrix out of
                                               reset, through the 12 edges in which the
                                               restart strobe after a periphery reset
                                               or a write of GUARD_WINDOW from 0 lands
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

The results of ``make targets``, ``make slice-short``, ``make unit-cmd``
(command relock) and ``make coverage`` on the present tree are given in
:doc:`release` (section Measured results), the model's bits per pixel hit
among them. On commit c1b4210 the 2,000-crossing
run of ``make slice-short`` had all 49 events and 21 readbacks as the
model, 3 of them in conservation mode and none short.

On commit 9a51d4d, before release 1.0, ``make coverage`` ran inside
``make ci`` on a clean clone, over every seed of the 15 unit testbenches
and every TRIG and STREAM top-level case, each of which passed, on 8 cores
shared with the other targets of ``make ci`` and with other jobs. Its
figures are listed below. Every file was at or above the goal.

================================  ========================
Figure                            Result
================================  ========================
Lines                             1,288 of 1,294 (99.5 %)
Branches                          1,081 of 1,099 (98.4 %)
Cover point bins                  37 of 37
Unit part                         743 s
TRIG top-level part               407 s
STREAM top-level part             400 s
Whole ``bash .ci/run``            1,772 s
================================  ========================

The files that a run before commit 9a51d4d found below the goal are listed
below with the lines and branches it missed, and what was done about each.
The line numbers are those of trees before release 1.0 and no longer match
the present files, and ``scripts/coverage_report.py`` finds each exclusion
by the text of its line.

==================  ===================  ====================================================
File                Missed               Outcome
==================  ===================  ====================================================
erc_cmd_align       lines 122 to 127     Reached. The shift step of ``unit-cmd`` brings the
                                         syncs forward by 1 to 16 whole symbols, so the lock
                                         misses one sync and moves when the hunter of its
                                         own alignment confirms the next. Every seed takes
                                         the move once, and the ``unit-cmd`` coverage build
                                         counts the lines three times over the three seeds.
erc_core            branch 300           Excluded. The arm sets ``key_clash``, which fails
                                         ``a_trig_key_unique`` and stops the run.
                                         ``formal-region_keys`` proves that no two triggered
                                         entries of a region and its pool share a key.
erc_pool            branches 287, 299,   Excluded. Each arm returns 0 from the checker
                    312                  function of ``a_ridx_in_range``,
                                         ``a_trig_key_unique``, or ``a_one_request``,
                                         ``a_one_decided`` and ``a_alloc_one_each``, which
                                         then fails and stops the run. The key rule is also
                                         proved by ``formal-region_keys``.
erc_stream_top      lines 199 and 200,   Branch 201 excluded. Its arm counts a word lost to
                    branch 201           a full end-of-column FIFO, and
                                         ``formal-eoc_fifo_credit`` proves by k-induction
                                         that the foot credit never lets a word meet a full
                                         FIFO. Lines 199 and 200 clear the same count on a
                                         CNT_CLEAR write, which ``stream-cnt_clear``
                                         makes, and are reached.
erc_trig_bcid       lines 121 and 124    Reached. The restart reloads the table walk when it
                    to 126               lies more than one crossing past its target. The
                                         count never moves back, so only an upset of the
                                         write position or the target takes it. The
                                         ``+upset`` runs of ``unit-trig`` (seeds 51 and 52)
                                         flip a bit of the write position three times each,
                                         and ``a_target_ahead`` holds outside the cycle of
                                         each upset. Over the 18 runs the ``unit-trig``
                                         coverage build reaches 13 of 13 lines and 24 of 24
                                         branches of the file, and without the two upset runs
                                         it misses these four lines. Both upset runs fail on
                                         a copy without the restart and on a copy whose
                                         restart keeps the table, the latter also with the
                                         restart check of the testbench taken out, on an
                                         event's BCID.
==================  ===================  ====================================================

The overflow arm of erc_stream_top is excluded on its proof, and every
other excluded arm is taken only when its assertion fails. The assertions are
off in reset, but from the first clock edge of a reset every entry is free
and no excluded arm is taken, and the random state before that edge is no
stimulus. Each exclusion in ``scripts/coverage_report.py`` names the line of
its ``if`` and the text of that line, leaves out the arm taken when the
condition holds and keeps the other, and the report fails when the line no
longer holds the text. The report lists every exclusion with its reason.

The bins evq_full, evq_ovf, budget, errq_ovf, cmd_bit_flips and cmd_slip
are hit by evq_overflow, errq_overflow, noisy_stuck_budget, cmd_errors and
cmd_slip, and the cmd_slip flag and error bins by cmd_slip and cmd_errors.
Five files (erc_top, erc_periph, erc_eoc, erc_evb_tree and
erc_rst_tree) hold no point that Verilator counts and are listed in the
report as such.

Formal proofs
=============

Every proof is one SymbiYosys task file in ``dv/formal`` and runs as
``make formal-<name>``. ``scripts/formal_report.py`` runs the task, takes the
mode and depth from the task file and the verdict from the SymbiYosys log,
and prints one line per task. A task in prove mode that passes is reported
as PROVED, a cover task as PROVED only when every cover statement is
reached, and a task in bmc mode as BOUNDED with its depth. A failed
assertion, an UNKNOWN or TIMEOUT status, a solver error, a log without its
closing status line and a run longer than ``FORMAL_TIMEOUT`` (3,600 s) are
failures. ``make formal`` runs every task, prints a table of task, result,
depth, engine, wall time and peak memory, and exits non-zero if any task
failed. A task of ``FORMAL_KNOWN_FAIL`` in the Makefile is printed as XFAIL
and not run by ``make formal``, and the list is empty. ``core_hits``, the
whole-core hit proof that no engine has decided, is listed in
``FORMAL_OUTSIDE`` instead, because ``core_split`` and ``region_contract``
prove its property by parts. ``make formal`` leaves it out, and
``make formal-core_hits`` runs it.

The tasks are listed below. The result of ``make formal`` on the present
tree is given in :doc:`release` (section CI targets). The wall time and
peak memory of each row come from one run on the tree of the commit in its
last column, on the shared eight-core machine beside other jobs. The rows
of commit 00152ed come from a ``make -j8 ci`` run of 24 tasks, and the
others from ``make formal-<task>`` run alone at a load average of 15 to 35.
Peak memory is that of the largest process of the task.

======================  ======================  =================  ==========  ===========  =======
Task                    Result                  Engine             Wall time   Peak memory  Commit
======================  ======================  =================  ==========  ===========  =======
cmd_sym                 proved                  smtbmc bitwuzla    10 s        38 MB        00152ed
core_split              proved                  smtbmc bitwuzla    99 s        223 MB       705f85c
core_split_reach        proved, 10 of 10        smtbmc yices       94 s        225 MB       705f85c
dcol_bus                proved                  abc pdr            16 s        50 MB        00152ed
dcol_bus_stream         proved                  abc pdr            2 s         40 MB        00152ed
dcol_eoc                bounded at 28           smtbmc boolector   13 s        45 MB        00152ed
dcol_eoc_credit         bounded at 28           smtbmc boolector   13 s        48 MB        00152ed
dcol_eoc_order          proved                  smtbmc yices       23 s        41 MB        00152ed
dcol_eoc_order_credit   proved                  smtbmc yices       3 s         40 MB        00152ed
eoc_fifo_credit         proved                  smtbmc yices       1 s         39 MB        0f63135
eoc_fifo_reach          proved, 1 of 1 covers   smtbmc yices       929 s       39 MB        70ee1cc
evb_node                proved                  abc pdr            96 s        179 MB       00152ed
evb_order               proved                  abc pdr            417 s       430 MB       00152ed
guard_errq              proved                  smtbmc yices       4 s         39 MB        00152ed
guard_window            proved                  smtbmc yices       2 s         43 MB        ebf41ea
guard_window_reach      proved, 3 of 3 covers   smtbmc yices       2 s         43 MB        ebf41ea
link_gearbox            proved                  abc pdr            2 s         47 MB        00152ed
region_contract         proved                  smtbmc bitwuzla    13 s        47 MB        705f85c
region_keys             proved                  smtbmc bitwuzla    31 s        63 MB        00152ed
region_reads            proved                  abc pdr            21 s        67 MB        00152ed
rst_stretch             proved                  smtbmc yices       1 s         38 MB        eff7d3a
sort_count              proved                  smtbmc yices       9 s         50 MB        3efb32a
sort_frames             proved                  smtbmc yices       5 s         48 MB        3efb32a
sort_lists              proved                  smtbmc bitwuzla    33 s        49 MB        3efb32a
sort_order              proved                  smtbmc bitwuzla    259 s       48 MB        3efb32a
sort_output             proved                  smtbmc bitwuzla    34 s        48 MB        3efb32a
sort_reach              proved, 8 of 8 covers   smtbmc yices       13 s        47 MB        3efb32a
sort_release            proved                  smtbmc yices       29 s        47 MB        3efb32a
sort_sorter             proved                  smtbmc bitwuzla    63 s        48 MB        3efb32a
trig_accept             proved                  smtbmc bitwuzla    3 s         49 MB        00152ed
trig_dec                proved                  smtbmc bitwuzla    117 s       55 MB        00152ed
trig_evq                proved                  abc pdr            4 s         60 MB        00152ed
core_hits               outside, not run        smtbmc yices       -           -            -
======================  ======================  =================  ==========  ===========  =======

Each proved task is unbounded (abc pdr or k-induction). sort_reach,
core_split_reach, eoc_fifo_reach and guard_window_reach are cover runs whose
cover statements are all reached, the first three within 15, 12 and 185
cycles. ``scripts/formal_report.py`` counts the reached covers from the
engine's own lines, because the SymbiYosys summary lists five traces at
most. The bounds of dcol_eoc and dcol_eoc_credit do not suffice for a
complete proof, as shown below. The erc_sort tasks are described in the
sorter proofs above, and core_split, core_split_reach, region_contract and
core_hits in the core hit proof below.

Periphery reset stretch
-----------------------

The harness ``dv/formal/rst_stretch.sv`` drives erc_rst_stretch at EDGES = 8
with a free pin and proves by k-induction at depth 12 that the rules below
hold from every power-up state of its flops, which carry no initial value.
Only the harness counters of the pin history start known, so a fall is
counted only at an edge whose previous edge the harness saw high. The pin
changes only at clock edges in the proof, the worst timing for the gap
flops, and the harness assumes the interface rule of two high samples
between resets.

#. The output is low while the pin is low, and at the seven edges after the
   first low sample of a fall.
#. The hold flop is clear once the pin has been sampled low at eight edges in
   a row.
#. The output is high while the pin is high, once it has been sampled high at
   eight edges in a row.
#. From the ninth edge on, the output is low exactly while the pin is low or
   within seven edges of a fall.

The proof cannot see a metastable flop. The module of release 1.0,
whose hold logic sampled the pin directly, proves all four rules under this
harness. The script of the task therefore first checks the flattened
netlist: inside the stretch the pin must reach the data input of the first
flop of ``u_pin_sync`` and of no other flop. The clear of the gap flops is
not a data input.

Copies of the module with one planted fault were run with the same harness.
The failing rules below are those of the first failing step of the base
case. All but one copy fail.

==========================================================  ===========================
Fault in the copy                                           Result
==========================================================  ===========================
module of release 1.0, no synchronizer                      netlist check
hold fed from the raw pin (``fall`` from ``i_rst_n``)       netlist check, and rule 1
                                                            without the check
hold fed from the raw pin with the count of release 1.0     netlist check, and rules 1
(samples and fall from the pin, count from 1)               and 4 without the check
hold ends one edge late (count starts at 2)                 4
hold ends one edge early (count starts at 4)                1, 4
hold never ends (``hold_r <= 1'b1``)                        3, 4
output taken from the hold flop alone                       1
no gap flops (output from the pin and the hold flop)        1
gap flops cleared by the pin alone                          4
two gap flops instead of three                              proves
harness without the rule of two high samples                1
==========================================================  ===========================

With two gap flops and a pin that rises right after its only low sample,
the last gap flop rises at the edge at which the hold flop is set. The proof
sees both change at that edge and no gap between them, so the third flop,
which keeps the output low across that edge, is a timing margin that the
proof cannot show. The copy without the rule of two high samples fails on a
pin sampled high at one edge only, then low at one edge, where the gap flops
are not cleared (:doc:`microarchitecture`, Resets). The same harness with
EDGES = 16 proves at depth 20. The module refuses at elaboration an EDGES
that is not a power of two, because a count that powers up at EDGES or above
would wrap through zero before it ends the hold, or one below 8, because the
gap flops release up to five edges after the first low sample.

``unit-rst_stretch`` plays runs of low and high edges against its own model
of the rule, with the pin changing between clock edges in four seeds and
just after them in two (``+early=1``), which keep two or more high edges
between resets.

The proof and ``unit-rst_stretch`` model two-valued flops, so neither sees
the clear after five low samples of the synchronized pin, which is there to
give the flops a known value when they power up as X. A copy with that clear
removed still proves, and it passes ``unit-rst_stretch``.
``make unit-rst_stretch-x``, part of ``make test``, therefore runs the module
in Icarus, where the flops keep X. It forces every flop to X, the
synchronizer and gap flops among them, holds the pin low for 8, 9, 16 and
200 edges and checks that the output is low while the pin is low and high
from the first edge after the pin rises. The copy without the clear fails it
at every length, with the output unknown after the pin rises. The assertion
section is left out of that build by ``SYNTHESIS``, because Icarus does not
parse its repetition.

End-of-column buffer
--------------------

The harness ``dv/formal/dcol_eoc.sv`` drives erc_eoc_trig at four cycles
per crossing with a sweep sequencer and a foot that grants from the credit
count, and watches one sweep. Two tasks prove by k-induction at depth 8,
with a buffer of 4 (``formal-dcol_eoc_order``) and of 2
(``formal-dcol_eoc_order_credit``), that the watched sweep's marker leaves
once and after every word of its sweep, and that no word finds the buffer
full. The induction holds with the following harness invariants, written as
immediate assertions over the buffer state and the harness's own registers:

- The occupancy equals the RAM count plus the read in flight plus the output
  slots, and the write pointer equals the read pointer plus the RAM count.
- The foot sample and count stages and the end-of-sweep detection are in
  step with the crossing, and the free count equals the credit taken at the
  last edge until the next strobe.
- The buffer's sweep, done sequence and open flags agree with the
  sequencer, and the done sequence is one behind while a sweep is open or
  its marker waits.
- Every held item carries the current sweep less the markers from it to the
  newest item, and the newest item is a marker once the sweep has closed.
- The items held and the words on their way never exceed the buffer depth,
  and while the foot grants, they plus the credit taken at the last edge
  never exceed the depth plus the words sent since.
- Once the watched marker has left, no item, word or waiting marker of the
  watched sweep remains.

Two deliberate test faults, applied to copies of the harness and of
erc_eoc_trig, make these tasks fail: a credit that forgets the word sent at
the edge before leaves the induction step open, and a free count one too
high fails the base case.

The hit and word counts of the marker (hits stored plus the marker's dropped
count equal to the hits sent, and equal word counts when nothing is
dropped) are checked only by ``formal-dcol_eoc`` and
``formal-dcol_eoc_credit``, bounded at 28 cycles. Count invariants were
written for them (the hits of each pixel stored, sent on and held, the words
in and out, and the dropped count of the watched sweep held in exactly one
place at a time). They held in bounded runs to 24 cycles, but the induction
step with them did not finish within 150 s for a single transition with
yices, bitwuzla or boolector, nor within 600 s with the sums taken in queue
order, and abc pdr did not decide on the harness within 5 minutes, so they
are not in the tree. Note that the harness allows sweeps of any length, and
the 14-bit dropped count of a marker wraps after 16,383 dropped hits, so an
unbounded proof of the counts must hold the watched sweep below that many
hits.

The bound of 28 cycles does not reach the completeness threshold of the
harness, so the two bounded tasks are not complete proofs. The threshold is
at least the longest shortest path from reset to a reachable state. The foot
places at most one word of at most four hits per crossing of four cycles, so
a state in which the watched sweep has counted N hits is first reached after
at least N cycles, and the 10-bit hit count of the harness reaches 1,023.
The 8-bit sweep sequence returns to a value only after 256 sweeps of at
least 13 cycles each (start, a strobe and an edge to arm the foot, the done
edge, the sample and count stages and the marker write), which is 3,328
cycles. Within 28 cycles (seven crossings) a sweep sends only a few words
and, as noted in :doc:`readout`, a buffer of 4 does not fill. The bound
therefore covers the first sweeps after reset only, which is enough to catch
a credit that forgets the word sent at the edge before.

STREAM end-of-column FIFO
-------------------------

The harness ``dv/formal/eoc_fifo_credit.sv`` drives erc_eoc_fifo at the
product depth of 16 and the product crossing of ten clk_per cycles, with the
strobe in the third cycle after the shared edge as erc_tbase gives it. The
foot of erc_matrix is modelled by ``dv/formal/foot_credit.sv``, which the
M169 proof shares. It takes the free count at every clk_bx edge and grants
while the count exceeds the word on the foot and the word before it. Requests, the
reader's ready, the periphery reset, the matrix reset and the crossing at
which strobes resume after a periphery reset are free inputs, so every grant
pattern the matrix can make, every stall of erc_sort and every reset of
either domain is included. ``formal-eoc_fifo_credit`` proves by k-induction
at depth 4 that no sampled word meets a full FIFO and that ``o_ovf`` never
rises. The induction holds with the following invariants:

- The occupancy equals the RAM count plus the read in flight plus the output
  slots, none of them exceeds the depth, and the write pointer equals the
  read pointer plus the RAM count.
- A sample is in the cycle after its strobe, with its word still on the
  foot, and a FIFO without a strobe since its reset is empty and offers 0.
- The words held, being written, or on the foot before the strobe never
  exceed the depth, and with the count the foot took at the last edge they
  never exceed the depth plus the words sent at that edge and the one
  before.
- After the strobe, the words held and being written plus the new free
  count never exceed the depth plus the word on the foot.

The argument does not depend on the depth, because each invariant states
the depth as a bound on sums and the credit subtracts exactly the two words
that the free count cannot yet hold. Two deliberate test faults, applied to
copies, make the proof fail. A foot credit that forgets the word sent at the
edge before leaves the induction step open, and a bounded run of that copy
to 200 cycles breaks the bound on words held and on their way at cycle 191.
A free count one too high in a copy of erc_eoc_fifo leaves the induction
step open.
``formal-eoc_fifo_reach`` covers a full FIFO behind a stalled reader, so the
proof is not vacuous.

Core hit proof
==============

The hit property of the specification is proved on one TRIG core by two
tasks that split the core at the ports of its regions.
``formal-region_contract`` proves a set of port rules on one region whose
pool ports and grant are free, and ``formal-core_split`` proves the hit
checks on a core in which one region is concrete and the other 15 are free
apart from those rules. Both are unbounded proofs by 1-induction. The
whole-core harness ``core_hits`` is described first, because both tasks take
its inputs, tracker and checks. No engine has decided it, and it runs outside
``make formal``. Both harnesses instantiate one core harness
(``dv/formal/core_harness.sv``), which holds erc_core, its bus slices, the
broadcast rules and the reset in the first cycle, and they share the tracker
(``dv/formal/hit_tracker.sv``).

Whole-core harness
------------------

``formal-core_hits`` states the hit property on one TRIG core in a single
harness, and it has not been decided (see the runs below). Its harness contains
erc_core with 16 regions and the 4-entry pool, and the erc_core_bus slices of
the core's four DCs, connected as erc_matrix connects core row 0, so every
grant comes from the round robin of a slice and not from the harness. The inputs and the rules
they follow are listed below. Each rule is one of the interface rules of
:doc:`region` or :doc:`trigger`, and the read count bound sets the proof
size of four tags.

===================  ==============================================================
Input                Rule
===================  ==============================================================
discriminators       free on all 64 pixels
pixel configuration  free
broadcast            a crossing that is not flushed is decided at the latency L in
                     force (``dec_ts = i_ts - L``), and L is at least 1 and changes
                     only in a flush cycle. ``dec_nm1`` is at most 3, and ``purge``
                     comes with ``sw_abort``. Keys, keep, sweeps, flushes and the
                     guard fields are free
bus enable           free per DC
lower core rows      their request line is free per DC
matrix reset         asserted in the first cycle, free after it
tracked hit          a leading edge of one pixel, in a free cycle. The pixel is free
                     and fixed for the whole trace
===================  ==============================================================

The harness follows the picked hit through the entry state table of
:doc:`region`, from the broadcast and the ports. It takes three values from
nets inside erc_core, because no port of the core shows them: the leading
edges of the region (``lead``), whether the region is full and the pool takes
the group (``full``, ``pool_ok``), and the alias check of the decided entry
(``region_alias``, ``pool_alias``). The checks are listed below. Each is an
immediate assertion in the proof and a concurrent assertion in simulation.

===========  =====================================================================
Check        Property
===========  =====================================================================
count        the group of the hit is in the ``o_st`` field of its outcome, in the
             cycle that :doc:`region` gives for it: ``accepted`` or ``drop_full``
             for the leading edge, ``drop_alias`` for a keep that aliases,
             ``drop_purge`` for a purge read and ``drop_flush`` for a flush. The
             field holds at least the hits of the group
req          in a crossing whose ``sw_key`` is the kept key, ``o_req`` of the region
             is set exactly when the entry still owes a read and is not served in
             the current sweep
word         while it requests, ``o_word`` of the region holds the pixel in its
             hit map
bus          a grant of that request puts a valid word with the row of the region
             and the pixel in its hit map on the DC bus of the slice
gone         after the last of n reads the region never requests under the key,
             until a new crossing is kept with it
owed         a kept entry owes 1 to 4 reads
outcome      while the tracked entry waits or is triggered, it raises exactly the
             flush, alias or purge flag and takes exactly the grant that the
             tracker expects from the broadcast
freed        in the cycle after the tracker leaves the entry (flush, alias, no
             keep or last read), the entry is free
===========  =====================================================================

A kept hit therefore requests in every sweep of its key until it has been
read n times, by the bus or by a purge, and in no sweep after that, unless a
flush counts it first. A hit that is not kept leaves uncounted, which is the
rule for a crossing outside every window. The count check is a lower bound,
because other hits of the slice can add to the same field. The outcome and
freed checks show that the entry raises one count flag for each count and is
freed after a flush or an alias, so it is never read after it. That the count
fields add each flag exactly once is shown by the tally check of the proof by
parts.

The induction needs the lemmas below, which read the entry state, key, hit
map, read count and served bit of every region and pool entry and the
allocation index of every region by hierarchical names inside erc_core,
erc_region, erc_pool and erc_entry. A change of these names breaks the
harness, not the design.

===========  =====================================================================
Lemma        Property
===========  =====================================================================
states       no entry is in the unused state, every waiting entry is 1 to L
             crossings old, and the expected counts are of a known kind
keys         no two waiting and no two triggered entries of a region and the pool
             entries it owns share a key
entry        the entry of the tracked hit is in the tracked state, owned by its
             region, with its key, its pixel, the group size, the reads owed and
             the served bit of the tracker
done         after the last read, no triggered entry of the region or its pool
             entries has the key
sums         the counts of one edge stay within the maxima of :doc:`region`, so
             the sums of ``o_st`` never overflow
counted      an expected count is in the registered slice sum of the regions
             or in the count register of the pool slice, one edge before it
             reaches ``o_st``
===========  =====================================================================

The proof keeps the picked pixel for the whole trace, so the lemmas cover the
four regions of its DC slice and the pool entries they own. The pixel is
free, so a decided proof would hold for every pixel of the core. In
simulation the pick moves from pixel to pixel, and the lemmas are checked on
all 16 regions.

The runs made are listed below. The last three use the committed harness,
and the row with yices 1-induction is ``make formal-core_hits``. The first
five used earlier versions of it, without lemmas or with the lemmas on all
16 regions and the pixel free at every pick. Every run shared the machine with
other jobs, with at most two solvers at a time, each under a 4.5 GB address
limit.

=====================================  =====================  ==============================  ===========  ======
Harness                                Engine                 Result                          Wall time    Memory
=====================================  =====================  ==============================  ===========  ======
no lemmas, 16 regions with hits        abc pdr                undecided, stopped              35 min 31 s  0.42 GB
no lemmas, hits in region 0 only       abc pdr                undecided, stopped              19 min 7 s   0.42 GB
lemmas on all 16 regions               smtbmc yices,          base case passes, induction     9 min 42 s   0.24 GB
                                       1-induction            step undecided, stopped
lemmas on all 16 regions               abc pdr                undecided, stopped              8 min 45 s   0.69 GB
lemmas on all 16 regions               abc bmc3               no failure in steps 0 to 5,     14 min 3 s   0.69 GB
                                                              stopped in step 6
pixel kept, lemmas on its slice        smtbmc yices,          base case passes, induction     41 min 1 s   0.26 GB
                                       1-induction            step undecided, stopped
pixel kept, lemmas on its slice        smtbmc bitwuzla,       base case passes, induction     11 min 38 s  0.25 GB
                                       1-induction            step undecided, stopped
pixel kept, lemmas on its slice        smtbmc yices, bmc      no failure in steps 0 to 6,     17 min 54 s  0.25 GB
                                                              stopped in step 7
=====================================  =====================  ==============================  ===========  ======

No run decided the proof, and no run found a counterexample to the design.
Runs were stopped to free a solver for the next version of the harness, or
at the end of the time available, never at a result. Three earlier
versions of the harness failed the induction on faults of the harness
itself (checks clocked one edge late, and lemmas missing for the group size
and the kind of an expected count), and those lemmas are now in place. The
smallest size, with hits in one region, is no easier for abc pdr, because
the logic of all 16 regions and the pool stays in the model. The proof by
parts below decides the property instead.

Proof by parts
--------------

``formal-region_contract`` (``dv/formal/region_contract.sv``) holds one
erc_region. Its discriminators, pixel configuration, pool ports
(``i_pool_ok``, ``i_pool_idx``, ``i_pool_alias`` and ``i_pool_dec_map``) and
grant are free, and the broadcast is free apart from the broadcast rules of
the whole-core harness (``dv/formal/bcast_rules.sv``). The grant reaches the
region ANDed with its own request,
as erc_core passes it. The port rules below are written once, in
``dv/formal/region_rules.sv``, and hold in every cycle out of reset.

===========  =====================================================================
Rule         Property
===========  =====================================================================
request      ``o_req`` is set only with ``sw_en`` and without ``sw_abort`` and
             ``flush_all``
word         while the region requests, the hit map of ``o_word`` is not empty,
             and otherwise the word is 0. The timestamp field is 0, and so is
             every ToT field outside the hit map
counts       ``o_cnt_accepted`` plus ``o_cnt_full`` equals the leading edges of
             the cycle, and one of the two is 0. ``o_cnt_full`` is set only when
             the region is full and the pool refuses. ``o_cnt_alias`` and
             ``o_cnt_purge`` are at most 4 and come only with a kept decision
             and with a purge. ``o_cnt_flush`` is at most 32 and comes only
             with a flush
===========  =====================================================================

The task also proves that at most one entry requests, so the word offered is
that of one entry. Its lemmas state that every live entry holds a hit map,
that waiting entries are 1 to L crossings old, and that no two waiting and no
two triggered entries share a key.

``formal-core_split`` (``dv/formal/core_split.sv``) holds the same core
harness as the whole-core harness, so erc_core, the four bus slices, the
inputs and their rules are those above. The task file cuts every output net
of the regions inside erc_core with the Yosys ``cutpoint`` command, so that
every region output reaches the pool, the bus slices and the count sums as a
free value, and the logic of the 16 instances drops out of the model (the
model keeps 211 flop cells, none of them in those instances). core_split
holds an erc_region of its own. Its index c and the tracked pixel are taken
from free inputs in the first cycle and stay fixed. The harness region gets
the discriminators, configuration strobes, pool ports and grant that erc_core
gives region c, and its outputs are assumed equal to the cut nets of
region c. The outputs of the other 15 regions are assumed to follow the port
rules in every cycle out of reset. In a reset cycle the region outputs reach
only flops that reset at the same edge and the key, hit map and ToT banks of
free pool entries, which no check reads. The pool, the bus slices and the
count sums are the RTL.

The parts fit together as follows. Every region of erc_core gets the
broadcast, which follows the same rules in both tasks, pool ports that
region_contract leaves free, and a grant that erc_core ANDs with the region's
own request, which is the only grant rule region_contract assumes. Every
region of a core therefore follows the port rules in every cycle out of
reset, which is
what core_split assumes of its 15 free regions. region_contract assumes
nothing of the pool or of other regions, so the two assumptions do not rest
on each other. The harness region is the same module as instance c with the
same inputs, so tying its outputs to the cut nets of c puts instance c back.
Because c and the pixel are free, the proof holds for every pixel of the
core, and no symmetry argument is needed. The free regions can do more than
real ones, for example request in every open sweep or take pool entries in
any pattern, which only widens the proof. The assumptions of each part are
listed below.

================  =================================================================
Part              Assumes
================  =================================================================
region_contract   reset in the first cycle, the broadcast rules of the whole-core
                  harness (decisions at the latency in force, at most four reads
                  and purges only with ``sw_abort``), and a grant only while the
                  region requests
core_split        the input rules of the whole-core harness, outputs of region c
                  equal to those of the harness region, and the port rules for the
                  other 15 regions, proved by region_contract
================  =================================================================

core_split states the eight checks of the whole-core harness for the
tracked hit of region c, and the tally check below, which makes the count
exact.

===========  =====================================================================
Check        Property
===========  =====================================================================
tally        every count field of the tracked slice equals a sum rebuilt from
             the entry flags, with no wrap: the counts of region c in the cycle,
             the pool's counts of the slice one edge later, the registered slice
             sum from the counts of its four regions, and ``o_st`` from that sum
             and the pool counts
===========  =====================================================================

A kept hit therefore requests in every sweep of its key until it has been
read n times, each grant puts it on the DC bus once, and in a sweep that is
aborted with a purge its group is counted once in ``drop_purge`` instead. A flush or an alias counts the
group once in its one field and frees the entry, so it is never read again,
and a group that finds region and pool full is counted once in
``drop_full``. A hit whose crossing is not kept leaves uncounted, which is
the rule for a crossing outside every window.

The lemmas are those of the whole-core harness, held for region c and the
whole pool. Keys are unique per owner among the pool entries and among region
c and its pool entries. The sums lemma holds for the tracked slice only. There
the other three regions add at most 4 alias or purge hits each, region c or
its pool entries at most 4 (never both, by the key lemma) and the pool
entries of the other three regions at most 4 each, which is 28 and below the
wrap at 32. In the other slices four free regions and the pool may reach 32
and wrap, which real regions cannot, and no tracked hit is counted there.

``formal-core_split_reach`` runs the same harness in cover mode to depth 16
and shows that the assumptions leave every path of the tracker open. Its ten
cover statements are reached within 12 cycles: a pick into the region, into
the pool and into a full drop, a grant of a region entry and of a pool entry,
the last read, and each of ``drop_full``, ``drop_alias``, ``drop_purge`` and
``drop_flush`` reaching ``o_st``.

region_contract and core_split are proved by 1-induction, and
core_split_reach reaches its ten covers at depth 16. Both proofs are
unbounded, so no completeness argument is needed. Their run times are in
the formal table (Formal proofs), from runs on commit 705f85c under a 4 GB
address limit.

To show that the checks can fail, the deliberate test bugs below were
planted by hand in copies of the RTL, and each copy was run in bmc mode to
depth 12. They never enter the design. Each run failed with a counterexample
from reset. A first run of the region_contract copy to depth 6 passed,
because a region needs eight allocations before it is full. The table gives
the runs on the committed harnesses. Each fault was also caught, by the same
check, with the harnesses before the tracker and the broadcast rules moved
into modules of their own.

=========================================================  ================  ====================
Fault in the copy                                          Task              First failing check
=========================================================  ================  ====================
erc_entry takes two reads at a time (``nm1 - 2``)          core_split        entry
erc_region counts no purged hits                           core_split        tally
erc_entry sets no served bit at a grant                    core_split        req and entry
erc_pool counts a purged entry as flushed as well          core_split        tally
erc_entry keeps an aliased entry triggered                 core_split        keys
erc_region counts a full drop when the pool takes it       region_contract   counts
erc_region counts a full drop when the pool takes it       core_split        tally
=========================================================  ================  ====================

The outcome and freed checks also run in simulation with the whole-core
harness (below). The tally check and the port rules run only in the proofs,
because the cut of the regions exists only in the Yosys script of core_split.

Outside the core
----------------

The proof by parts rests on other proofs for what lies outside one
core. Cores share
nothing but the bus of each DC. The harness leaves the request line of the
lower core rows free, which covers every pattern of grants they can take, and
in TRIG no core row above takes the bus while this one requests. That every
request of a sweep is granted within a bound is proved for the slice chain by
``formal-dcol_bus``, so a hit that requests in every sweep of its key is read
in each of them. The way from the foot into the end-of-column buffer, with
the hits of a sweep and its marker, is checked by ``formal-dcol_eoc``, bounded
at depth 28. That n is the number of windows that contain the crossing is
proved for the decision logic by ``formal-trig_dec``. That erc_trig decides
every crossing at the latency in force, or flushes, is the interface rule the
harness assumes, and it is not proved by any proof. ``formal-region_reads``
and ``formal-region_keys`` prove the same entry rules on one region with the
pool.

Simulation
----------

``make unit-core_hits`` runs the whole-core harness in Verilator with every check
and lemma as a concurrent assertion. The testbench drives random
discriminators and pixel configuration, a trigger table with serial keys, n
from 1 to 4, sweeps that end when the core stops requesting, aborts with
purge, flushes with a new latency and matrix resets, and in half of the
crossings it points the pick at a pixel with a leading edge.
Each run lasts 40,000 crossings and must see picked, kept and read hits, last
reads and counts of each kind that its settings allow. The six runs are
listed in ``dv/unit/core_hits/seeds``, and they pass. On commit 705f85c
``make unit-core_hits`` took 605 s and 0.35 GB on the shared machine at a
load average of about 35, nearly all of it the Verilator build, which
takes about 150 s at a lower load.

To show that the checks can fail, three deliberate test bugs were planted by
hand in copies of the RTL and run with seeds 1 and 3. They are listed below
and never enter the design. Each was caught in both runs.

=================================================  ==============================
Fault in the copy                                  First failing check
=================================================  ==============================
erc_entry takes two reads at a time (``nm1 - 2``)  word (seed 1), count (seed 3)
erc_region counts no purged hits                   count
erc_entry sets no served bit at a grant            req
=================================================  ==============================

After the outcome and freed checks were added, a copy in which erc_entry
keeps an aliased entry triggered was run with seeds 3 and 6, and freed caught
it in both runs. That run used the harness before its tracker moved into
``dv/formal/hit_tracker.sv``.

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
the end of the run. ``make mutants``, and so ``make ci``, runs every row of
the table. The rows start with the longest tests (top-level cases, then
``unit-region`` and ``unit-dcol``), so that no long build is left alone at the
end, and each copy's C++ compile goes through ccache, which holds the
Verilator runtime and the unchanged files of a test after its first build.
``make mutants MUTANT_SET=ci`` runs only the rows M01 to M51, the rows drawn
before the fill draw, as a quicker check while working.

A survivor is proved equivalent, waived or listed open. The proofs are
listed in ``dv/mutants/equivalent.tsv`` and run by ``make mutant-equiv``.
A reset-value mutant is proved by a SymbiYosys k-induction against the
unchanged module, in which both copies power up alike. At most two rows are
waived, each with its reason in ``dv/mutants/waivers.tsv``. An open row names
the test or proof that will settle it in ``dv/mutants/open.tsv``.

A mutant whose change no reader in its build can see is shown by
``scripts/mutants_netlist.sh``, an equivalence check of the design and the
mutant with the Yosys equiv passes. Both copies of every build that holds the
file are read at the size of ``make elab`` and flattened, and RAMs are mapped
to flops. A row whose test is a top-level case with ``ft_bits`` in its
geometry is read at that fine-time width, because its line may be built only
there (``top-ft_none`` and ``stream-ft_off`` at ``FT_BITS`` = 0). Each register keeps the name of its RTL variable, and every other
internal name is dropped. Every register bit is then cut into an input, its
present value, and outputs for its next value, its clock and its
asynchronous reset. ``equiv_make`` pairs the two netlists by port name, so
every register bit and every output of the build is a proof point.
``opt_merge`` joins the logic that both copies hold alike, which settles
every point the mutant leaves unchanged, and ``equiv_simple -undef`` proves
each remaining point from the present register values and the inputs, which
both copies share. An X of the design may match any value, and a point where
the mutant gives an X and the design a value fails, so a mutant that reads
past the end of a vector is never shown equivalent. A mutant that only gives
a value where the design has an X counts as equivalent. A register that only
one copy holds, a point left unproved or a build that does not elaborate
fails the check.

The points left after ``opt_merge`` are tried one at a time, from a Tcl
script that Yosys runs, and the check stops at the first point that is not
proved and names it. A killed row can leave thousands of points, and proving
the rest would only delay the verdict. The two builds of a row are checked
side by side, each in its own Yosys process of up to 2.5 GB. The netlists of
the design are kept per state of ``rtl/`` and shared by the rows.

Because every register is matched, the check shows that equal present states
give equal next states, clocks and outputs, so the copies stay equal from a
common power-up state under every order of clock edges. It cannot show a
mutant equivalent whose registers hold different values that nothing reads,
such as a changed reset value, and such a row needs a k-induction proof.

M79 ties the STREAM pool alias, which the STREAM region does not read. The
check proves it equivalent on both builds: 59,150 points of erc_top and
88,484 of erc_stream_top, each settled by ``opt_merge``. The run took
21 min 54 s and 2.5 GB with the erc_top netlist of the design already
prepared, on a machine where the check often had about 6 % of a core.

M81 drives o_ahead_below of a TRIG bus slice, which the TRIG slices never
read, and M95 drives o_done_seq of the STREAM end-of-column block, which
erc_stream_top does not use for its sweeps. M81 survived ``unit-dcol`` and
M95 ``unit-eoc`` (``MUTANT_RECORD=1 scripts/mutants_run.sh``). The check proves
both equivalent on both builds, 59,150 points of erc_top and 88,484 of
erc_stream_top, each settled by ``opt_merge``. M81 took 912 s and 2.5 GB,
with the netlists of the design made in the same run, and M95 676 s and
2.5 GB with those netlists already made. Both ran at a load of about 20 on
eight cores.

M02, a killed row in the same file, was run to show that the check fails.
After ``opt_merge`` 2,168 points of erc_top and 884 of erc_stream_top were
left to ``equiv_simple``. The first point tried failed in each build
(``u_matrix.g_dc[3].foot_r[150].d`` in erc_top and the entry state bit
``u_matrix.g_ccol[0].g_crow[0].u_core.g_region[3].u_region.g_entry[1].u_entry.state_r[1].d``
in erc_stream_top), and the check printed ``FAIL M02`` for both builds and
exited with an error after 760 s, at 2.5 GB, with the netlists of the design
already made.

M154 sets the second-stage valid bit of the erc_sort BCID table out of reset.
The mutant then writes one table entry in the cycles that follow a reset edge,
at the crossing written last before the reset and with the base that the
reset cleared. Only crossings from before the end of a periphery reset read
that entry before it is written again, and they have no defined BCID
(:doc:`interface`), so the unit testbench cannot tell the mutant apart.
``dv/mutants/M154_equiv.sby`` proves by k-induction, with a table of 8
entries, that both copies return the same BCID from every entry written since
the end of the latest reset. The same proof fails when every read is
compared, and it fails for M153 and M155.

``MUTANT_RECORD=1 scripts/mutants_run.sh`` writes the status of each row it
ran into the result column of the table. Runs of single rows side by side
write the column under a lock on its folder.

The state of every row on the present tree is given in :doc:`release`
(section CI targets). The rows up to M206 are listed below by the test that
must kill them, with the state of each on an older tree. Rows M01 to M190
are counted as ``make mutants`` gave them in the ``bash .ci/run`` of
release 1.0 (commit f2cfb2d), 184 rows run in 1,238 s, 161 killed, 21
proved equivalent, 2 waived, none open and none failing. Rows M191 to M206
are counted as ``MUTANT_RECORD=1 scripts/mutants_run.sh`` gave them on two
lanes on the tree before fine time (commit 77cf370), with their proofs run
as ``make mutant-equiv`` runs them.

====================  =====  =======  ===========  =======  =====  =========
Test                  Rows   Killed   Equivalent   Waived   Open   No result
====================  =====  =======  ===========  =======  =====  =========
``unit-enc``          12     11       1            0        0      0
``unit-region``       16     13       3            0        0      0
``unit-trig``         35     33       2            0        0      0
``unit-guard``        13     12       0            1        0      0
``unit-cfg``          8      7        1            0        0      0
``unit-eoc``          14     13       1            0        0      0
``unit-dcol``         9      7        2            0        0      0
``unit-evb``          10     10       0            0        0      0
``unit-sort``         32     27       5            0        0      0
``unit-link``         12     10       2            0        0      0
``unit-cmd``          14     11       2            1        0      0
``stream-reset_per``  3      2        1            0        0      0
``top-nominal``       9      8        1            0        0      0
``top-reset_bx``      1      1        0            0        0      0
``unit-dcol_stream``  1      1        0            0        0      0
``stream-storm``      1      1        0            0        0      0
``stream-overload``   4      2        2            0        0      0
``unit-rst_stretch``  4      4        0            0        0      0
``top-regs``          1      1        0            0        0      0
Total                 199    174      23           2        0      0
====================  =====  =======  ===========  =======  =====  =========

M114 survived ``unit-evb`` until its testbench compared the truncated and
timed-out event counters with the model. M67 survived ``top-nominal`` and
``top-reset_per`` and is killed by ``stream-reset_per``, the case with hits
through a periphery reset and just after it. M123 and M124 survived
``unit-cmd`` and are proved equivalent by ``dv/mutants/M123_M124_equiv.sby``,
because the lock clears the miss flag and restarts the slot counter before
either is read.

M53 survived ``stream-reset_per``. It clears flush_wait in
the reset value of the decision broadcast, but every reader of flush_wait
also reads flush_all, which stays set in that value.
``dv/mutants/M53_equiv.sby`` proves it equivalent by k-induction on a region
of each build and the TRIG spill pool, whose entries read flush_wait as well,
behind the broadcast register and the matrix edge register.
The STREAM register is erc_guard_dec, and its copy takes the reset value from
the mutated copy of erc_pkg. The TRIG register is written in the proof as
erc_trig writes it, with a free next value. The broadcast and region resets
are free inputs and the copies see one clock, so the proof covers every
order of the two resets. When the same text change clears flush_all
instead, the proof fails at step 1 on the broadcast invariant, and a bounded
run without that invariant finds the STREAM region outputs apart at step 3.

M169 survived ``stream-overload``. It holds the STREAM end-of-column
overflow count at 0 outside reset, which is also the design's count as long
as the foot credit rules every overflow out. ``dv/mutants/M169_equiv.sby``
proves both by k-induction at depth 12. It runs erc_eoc_fifo with 4 places
behind the foot credit registers of erc_matrix, written in the proof as the
matrix writes them, and checks that the FIFO never samples a word while
full. The induction rests on the credit invariant: the words held or sampled
by the FIFO, the foot word not yet sampled and the credit (free count less
the two words in flight) never exceed the depth. The sum is signed, because
a FIFO reset under a granted word can leave the credit negative for a
crossing. The count block is cut from erc_stream_top and from its M169 copy,
and both copies must hold the same flag and count from the cycle after the
first periphery reset ends. In that first cycle the mutant count still shows its
power-up value, which the proof leaves out. The matrix, FIFO and periphery
resets are free inputs, the matrix reset taking effect at clk_bx edges only.

The size generalizes for these reasons:

* The credit compares the free count with at most two words in flight, so a
  FIFO of 4 places reaches every outcome of that comparison, and the free
  count is the depth less the words held in every size.
* A crossing of 4 clk_per cycles keeps the order of the real crossing of 10
  (edge, strobe with sample and free count, write, next edge), and the extra
  cycles of a longer crossing can only pop words.
* Every DC has its own foot and FIFO, so one column stands for all of them.

A bounded run of the same harness finds the FIFO overflowing at step 20 when
the bus is enabled with one place less subtracted (``>=`` for ``>`` in the
credit compare).

M164 survived ``unit-sort``. It runs the shift loop of the erc_sort_frame
output buffer one place past the end, so the last entry takes an X where the
design keeps its value. Each shift also takes one hit off the count, so the
entries that differ always lie at or above the count, where no item reads
them. ``dv/mutants/M164_equiv.sby`` proves this by k-induction on a buffer of
4 entries, with the X as a free value and the group count at most the group
size, as erc_sort_group asserts. When the loop instead stops one place early,
a bounded run of the same harness finds a hit that differs.

M165 survived ``unit-sort``. It sets the erc_sort stall flag out of reset,
but the flag is read only where the arrival stage holds an entry, and the
load of the first entry clears it. ``dv/mutants/M165_equiv.sby`` runs the
mutant copy of erc_sort with the flag of the design written beside it and
proves by k-induction that the mutant counts a stall in exactly the cycles
where the design would. When the clear at a load is mutated instead, the
induction fails.

The table has changed since its draws in the ways listed here, and
``dv/mutants/removed.tsv`` and ``dv/mutants/moved.tsv`` give each row's
reason. When eight rows first left it, M08, M14, M19, M26 and M30 because
their lines had moved to other files, M22 and M25 because their lines were
gone and M27 because it does not build, eight replacement rows (M44 to M51)
were drawn with seed 1720. The five moved rows later came back on their moved
lines, and the replacement rows stayed. The rows of ``moved.tsv`` are
rewritten on the text of their new line, with the row's own operator. M39 is
kept as drawn, although it changes a localparam. M22 and M25 have no
successor line, because the pending BCR queue of erc_trig_bcid replaced the
age register and the history loop they mutated, and no result of theirs was
recorded before they left. M27 stays out because it does not build.

A second fill draw, with seed 3122, gave rows M176 to M190 to the files that
had been added or rewritten since the first and had fewer rows than the fill
rule gives. It found no line it could draw in erc_cg_reg, erc_evb_tree,
erc_periph and erc_sort_pkg, and three of four in erc_top. M179 left the table
because it does not build. Its fault makes the replication count of the
reset inputs of erc_rst_tree less than one, and its line is the only one of that
file that the draw takes, with a single operator that applies, so no new draw
can replace it.

M176 changes the rule that gives each data bit of a BCID table line its
check code. The writer and the reader of a line share that code, so no run
without flipped bits can tell the copies apart, and it survived
``top-nominal``. Its row names ``unit-trig``, which kills it in its line
buffer flip run (seed 54), where an event queue head carries a wrong BCID.
The RAM flip run before it (seed 53) passes. M189 ties the sorter statistics
input of the TRIG periphery to all ones and survived ``top-nominal``, which
reads neither SEU_CORR nor any sorter counter. The case regs now reads
SORT_FRAMES to SORT_STALLS, which read 0 in the TRIG build, and SEU_CORR,
which is 0 in a run without upsets, and its row names ``top-regs``.
M177 is killed in the first run of ``unit-rst_stretch`` by the module's own
hold assertion. A copy of the mutant without that assertion fails the same
run on the testbench's own model, and ``formal-rst_stretch`` fails on it as
well.

M109 and M34 left the table with their lines (``dv/mutants/removed.tsv``),
but the logic they mutated is still in the design, so each came back as a new
row with the same fault on the line that now does the job. M109 changed
``target_r <= '0;`` to ``'1`` at the reset of erc_trig_bcid. The BCID table
walk is now held in the triplicated register wrapper, whose RESET parameter
gives the reset value of the whole walk, so M174 adds
``.RESET(bcid_walk_t'{target: '1, default: '0})`` to the ``.WIDTH`` line of
that instance. M34 changed ``late_valid_r <= 1'b0;`` to ``1'b1`` at the reset
of erc_sort_frame. The late buffer replaced that register, and its count
clears the late state at reset, so M175 changes ``late_cnt_r <= '0;`` to
``'1`` on line 62. The row is found by its line number, because the same text
clears the count at a flush four lines below.

M175 is killed by ``unit-sort`` in its first seed, where a_late_bound fails
(37 s with ``MUTANT_RECORD=1 scripts/mutants_run.sh``). M174 survives
``unit-trig`` (53 s), as M109 did, because the target is read only once the
first crossing strobe has started the walk, and that strobe loads it in both
copies. ``dv/mutants/M174_equiv.sby`` runs the mutant copy of erc_trig_bcid
with the target of the design beside it, held in three copies behind a vote
as the wrapper holds it, and proves by k-induction at depth 2 that both give
the same write step and restart and the same target once the walk has
started. The proof takes about 1 s. It fails when the reset value also sets
the started bit, and when the targets are compared before the start. When
the mutant copy loads its target one crossing off, the induction is
undecided and a bounded run of 6 steps fails. The proof injects no upset, so
it does not cover an upset of two copies of the started bit before the first
strobe, the one case in which the reset value of the target is read.

M07 and M18 follow the vote of erc_cfg into ``rtl/erc_tmr_reg.sv``, and
M107 and M108 follow the walk's reset and BCR compare
(``dv/mutants/moved.tsv``).

M104 loads the replace flag of erc_trig_sweep in every state but the issue
state, so in the first arm cycle of a new tag it still holds the abort flag
of the tag before, where the design holds 0. The sweep changes only when the
crossing strobe falls in that cycle. It survived every ``unit-trig`` run
while the testbench columns reported a sweep done at the crossing strobe,
which should put the next arm cycle at one fixed phase of the crossing (read
from the RTL and the testbench, not traced). With
``+done_skew`` the reports of a crossing are delayed by 0 to 9 cycles, as an
end-of-column block can finish at any clk_per cycle, and the run fails
unless a first sweep after an aborted tag has started at each of the 10
phases. Seeds 61 (64 tags) and 62 (4 tags) saw 106 and 69 such sweeps and
pass on the design. The mutant fails seed 61 on the form of a sweep start
(``sw_abort`` where ``sw_en`` is expected), so M104 is killed by
``unit-trig`` (``MUTANT_RECORD=1 scripts/mutants_run.sh``, 188 s).

M105 survived ``unit-trig``. It runs the column compare loop of
erc_trig_sweep one index past N_DC. The extra write is out of range and
dropped, and the extra read feeds only that write. The netlist check proves
it equivalent on the TRIG build, which alone holds the file (59,150 points,
each settled by ``opt_merge``, 5 min 9 s and 1.9 GB).

M69 seeds the matrix timestamp, which is loaded while the matrix is in
reset, with the count less one where the design uses the count plus one.
After a matrix reset alone the matrix timestamp then runs two crossings
behind the count. It survived ``top-nominal``, which resets the matrix only
before the periphery counts, where both seeds are 0. Its row now names
``top-reset_bx``, the case with a matrix reset alone in mid-traffic, which
kills it: the testbench sees an error block that the model does not send.

M172 survived ``stream-overload``. It ties the sweep input of the STREAM
end-of-column buffers to all ones, and erc_eoc reads that input only in its
TRIG branch. The netlist check proves it equivalent on the STREAM build,
which alone holds the file (88,484 points, each settled by ``opt_merge``,
4 min 28 s and 2.5 GB).

M84 survived ``unit-dcol``. It resets the matrix configuration register to
all ones, a valid request with the NOP code, where the design resets it to an
invalid request. erc_core decodes the request only into writes, reads and
auto-mask clears, and the NOP sets none of them. The netlist check cannot
show it, because the register itself differs during reset.
``dv/mutants/M84_equiv.sby`` runs two erc_core copies on the same inputs,
one behind the register of the design and one behind that of the mutant,
both written as erc_matrix writes pcfg_r, and its script checks that the
mutant copy of erc_matrix holds the reset value of the proof. It proves by
k-induction at depth 2 that the registers differ at most as all zeros
against all ones, that every register of the two cores stays equal and that
every core output is equal. The task ``trig`` runs TRIG cores with the spill
pool and ``stream`` STREAM cores. The core position is a free input, so the
proof holds for every core of the matrix, and erc_matrix passes pcfg_r to
its cores only. Both tasks passed, side by side, in 20 min 49 s (7 min 25 s and
2 min 37 s of CPU time). When a copy of the harness resets the mutant's
register to a write of all ones to every region instead, and its register
rule is widened to match, a bounded run on TRIG cores finds the region
registers and the core outputs apart at step 2.

Rows M191 to M206 were drawn for the files that the column distribution, the
reset stretch and the BCID line code changed. M194 left the table because it
does not build. It is M179 drawn again, because the draw passes over only the
lines of rows still in the table, so a later fill draw will give the same row
once more. Ten rows were killed by the tests they were drawn with. On
commit 77cf370 the run of the 15 rows took 357 s on two lanes, with 13
killed and 2 proved equivalent, and each of the two new proofs takes less
than 3 s.

M196 widens the cast of the wrap bit in the erc_tbase crossing count from
BX_W - TS_W to BX_W + TS_W bits. The cast sits in a concatenation, where it
widens only the sum of the upper count bits and the wrap, and the bits above
the 16-bit count are cut off when the concatenation is assigned. It survived
``top-nominal``. ``dv/mutants/M196_equiv.sby`` proves by k-induction at depth
2 that both copies keep the same registers and the same next count from any
common state, with the two clocks as free inputs (``multiclock on``). When
the mutant adds the inverted wrap instead, the proof fails.

M201 resets the erc_cfg request register to all ones, which in the first
cycle after a reset is a write to address FFFF. No register decodes that
address, so the write changes nothing, and the read word it leaves is never
pushed, because the request was no read. It survived ``unit-cfg``.
``dv/mutants/M201_equiv.sby`` proves by k-induction at depth 2 that the
requests differ only in that way, that every other register and every output
of the two copies is equal, and that the read words differ only while no read
is pending. A copy that resets the request to a write of 100 to LATENCY fails
at step 1. The assertions of erc_tbase and erc_cfg use ``|=>`` and ``$past``,
which read_slang does not take, so both proofs read copies of the two modules
cut before their assertion section.

M203 runs the check-bit loop of ``line_slot_check`` one bit past the 12-bit
BCID. The read is out of range, so it is X in the language, as in M55 and
M133. Verilator gives that X one random bit per start seed, and the default
seed gives 0, so the mutant survived ``top-nominal`` and ``unit-trig``. From
start seeds 3 and 4 it fails seed 1 of ``unit-trig``, and from 1, 2, 5 and 6
it passes. The last line of the ``unit-trig`` seeds plays seed 1 again from
start seed 3 (``+verilator+seed+3``). The design passes it, and the mutant
fails at cycle 5,036 on an event flagged with bcid_err. Its row names
``unit-trig``.

M204 adds all ones to the syndrome of a BCID table line for each data bit
that is 0, so a line with an odd number of zero data bits reads as damaged.
It survived ``top-nominal``. ``unit-trig``, which checks every correction
that a read reports, kills it in its first run, where 1,568 corrections are
reported without an upset, and its row names that test.

M206 writes an arriving BCR two places past its place in the erc_sort_bcid
queue when the head leaves in the same cycle, and the head then takes a
stale entry. It survived ``unit-sort``, whose testbench gave every BCR at
phase 5 of the crossing and at least five crossings after the one before.
The head leaves in the cycle after the strobe, about four crossings after its
BCR arrived, so no BCR ever arrived as another left. ``+bcr_phase=P`` now
gives the BCRs at phase P, and ``+bcr_spacing=N`` lets the next BCR act N
crossings after the one before was given, instead of 4. Seeds 31 and 32 give
them at phase 1 with a spacing of 1 and fail unless a BCR arrived in a cycle
where the head left. Both pass on the design, and the mutant fails seed 31 on frame BCIDs.

Rows M235 to M237 were drawn with seed 3150 over the lines that the guard
restart changed (``MUTANT_SINCE=f55a6f7``), two from erc_guard and one from
erc_region, and M232 follows the restart term of its rewritten line onto
``win_restart``. M238 to M240 were written by hand, because no operator of
the draw reaches them. M238 drops ``win_restart`` from the broadcast
register, M239 brings back the stuck rule that ignored it, and M240 keeps
the restart from re-arming the stuck check. Each was killed by its test in
its first run, M235, M236 and M238 by ``unit-guard``, M237 and M239 by
``unit-region``, and M240 by ``top-guard_restart_rearm``, whose pixel rises
between a strobe and the restart after it.

The overall parity bit of the BCID table code and the bcid_err flag
changed no row's line, and the table points at the lines' new numbers. On
the tree with them (commit 64866a4) the 48 rows on the files that change
touched (erc_pkg, erc_enc_pkg, erc_enc, erc_evb, erc_cfg, erc_trig,
erc_trig_evq, erc_trig_bcid, erc_sort, erc_sort_cal, erc_sort_frame and
erc_sort_bcid) gave 42 killed with ``scripts/mutants_run.sh`` on one lane,
and M23, M53, M154, M164, M165 and M174 survived. Their proofs and those of
M19_M26, M40_M42, M84, M143, M151 and M169, each run with sby as
``make mutant-equiv`` runs it, passed. The M154 proof also compares
``o_bcid_err``.

On commit e0459c7, a tree before release 1.0 and the Hamming code of the
BCID tables, the whole table of rows M01 to M173 ran as one call of
``scripts/mutants_run.sh`` on six lanes, without the order by test and
without ccache. It ran 168 rows in 2,030 s with a peak of 1.2 GB, while
four other jobs shared the machine, and the rows took 3.3 lane-hours in
all. It printed 146 killed, 20 proved equivalent, 2 waived, none open and
none failing, and every row was found on its own line. The wall times of
its rows are listed below by test.

====================  =====  ===============  =========
Test                  Rows   Wall time a row  All rows
====================  =====  ===============  =========
``unit-region``       16     133 to 203 s     2,586 s
``unit-sort``         28     35 to 93 s       1,525 s
``unit-dcol``         7      158 to 181 s     1,190 s
``unit-trig``         24     28 to 51 s       916 s
``unit-enc``          12     61 to 81 s       858 s
``stream-overload``   4      205 to 222 s     856 s
``unit-cmd``          14     37 to 101 s      833 s
``top-nominal``       4      154 to 187 s     683 s
``unit-guard``        13     30 to 48 s       535 s
``unit-evb``          10     36 to 46 s       415 s
``unit-link``         12     27 to 46 s       406 s
``stream-reset_per``  3      107 to 115 s     335 s
``unit-eoc``          14     15 to 18 s       225 s
``stream-storm``      1      219 s            219 s
``top-reset_bx``      1      166 s            166 s
``unit-cfg``          4      28 to 30 s       116 s
``unit-dcol_stream``  1      79 s             79 s
====================  =====  ===============  =========

Netlist and layout
==================

The synthesized netlists of erc_trig and erc_core are simulated, and each
block is laid out alone. These runs take hours on a shared machine and are
not part of ``make ci``.

Gate-level runs
---------------

``make gate-trig`` and ``make gate-core`` synthesize the block with the
flow's own synthesis and ``syn/pnr.mk``, at the size of its unit testbench,
and simulate the netlist with the platform's ASAP7 cell models (the RVT files
and ``empty.v``) and the register-file model of
``rtl/erc_ram_fakeregfile_128x64.sv``. In every Verilator build the
platform's flip-flops are replaced by the models of ``dv/gate/cells_dff.v``,
which write with a nonblocking assignment (see below). The build makes a copy
of the platform's sequential file without those cells, and its latches and
ICG cells are used as they are. The Icarus builds read the platform's files
as they are. The unit testbench runs the netlist in
Verilator from a random initial state, with every line of its seeds file
but the ``+upset`` runs of ``unit-trig``. Those write the BCID table walk by
its RTL name, which the netlist does not keep, so the gate build defines
``ERC_GATE_TRIG`` and a run given ``+upset`` there fails at once. erc_core is run under the double-column test, because the region test reads
signals inside the core that a flat netlist does not keep. Up to
``GATE_PAR`` runs (three by default) go at once, and ``GATE_ONLY`` picks
lines of the seeds file by pattern (for example ``GATE_ONLY='seed=9 '``).
Each run is reported with its result, wall time and peak memory, and the
target ends with the count of runs and failures. A run passes when the
simulator exits with status zero and prints its PASS line. A netlist run that
fails where the RTL run of the same line passes is a fault to be found in the
RTL, the testbench or the flow. A netlist run that passes with another count
of checks than the RTL run has seen other stimulus and is treated the same
way.

``make gate-top`` plays the top-level case ``nominal`` on the netlist of
erc_top at the geometry of the top-level test (``TOP_PARAMS``: N_CCOL 2,
N_CROW 2, TAG_BITS 6, and EOC_GROUP at its default of 8). Two netlists are
simulated together. erc_top is synthesized by the same recipe with
``PNR_BLOCK=erc_top`` and ``ERC_UNITS=erc_core``, flat except for its four
erc_core instances, which stay black boxes. The core netlist of
``make gate-core`` (STREAM 0) is read with it and takes each of the four
places, so the core is compiled once. The register files of erc_trig are the
three ``fakeregfile_128x64`` macros with their model. tb_top plays the files
that the reference model writes for the case, as ``make top-nominal`` does on
the RTL, and the target runs ``make top-nominal`` first. It passes only when
the netlist run exits with status zero, prints the same PASS line as the RTL
run, with the same counts of events and readbacks, and receives the same
events, readbacks and blocks at the same crossings (``got_events.txt``,
``got_ctrl.txt``, ``got_blocks.txt`` and ``got_times.txt`` equal to those of
the RTL run). The testbench files
are read ahead of the netlists and cell models with ``--timescale 1ps/1ps``,
as in the core build.

``dv/gate/tb_reset_x.sv`` starts the netlist from X in Icarus. Reset is held
for four crossings with every input at zero, and every control output is then
checked for X or Z bits on each of 2,000 cycles. The data output (``o_evq`` of
erc_trig, ``o_word`` of erc_core) is defined only with its valid signal and is
not checked. With reset never asserted, the check fails on every control
output of erc_trig. For erc_top (``ERC_GATE_TOP``) the clocks come from
``tb_pll.sv`` of the top-level test at a 2 ns clk_per, clk_bx at a tenth of
it with rising edges aligned. Both resets are held low together for 20
crossings, and the check then covers
``o_inj``, ``o_cal`` and ``o_lane`` on each of 2,000 clk_per cycles. The lane
words are sent on every crossing and are checked with the control outputs.
The erc_trig check ties ``i_cmd_anchor`` and ``i_cmd_slip`` to zero with the
other inputs. On trees before commit ffcc1e4 it left them unconnected, so
they floated at Z.

The gate-level runs of the present RTL are given in :doc:`release`
(section Gate-level runs). The runs listed below were made on older trees,
and they set the choices of this section: the flip-flop models, the order
of the files and the eight-edge power-up reset. Wall times are from a
machine shared with other jobs (load 12 to 27 on eight cores), where a run
often had a fifth of a core. Every passing netlist run made as many checks
as the RTL run of the same line, except the two ``+done_skew`` lines on the
platform's flip-flops (see below). The rows marked "earlier tree" were made
on trees from before erc_trig sent each flush in two crossings (commit
2175659), those marked "prior RTL" on the tree of commit ffcc1e4,
before the BCID table walk was triplicated and erc_cmd sent the held-lock
report. The ``make gate-trig`` runs of the earlier tree and of the prior RTL
on the platform's flip-flops took the lines picked by ``GATE_ONLY``. The RTL
check counts come from ``build/unit/trig/sim`` run on each line outside the
target. On commit 3de1fc4, a tree before release 1.0, ``make gate-trig``
passed every one of the 11 lines of 64 tags and the 7 lines of 4 tags with
the check count of the RTL run of the same line (26,663 to 138,891 checks),
on netlists of 45,018 and 9,985 cells, and the reset from X, in 5 min 17 s
for the target with its synthesis and builds, 0.83 GB at most.

=====================  ==========================  ==========================  ======================
Run                    Netlist                     Result                      Wall time, memory
=====================  ==========================  ==========================  ======================
unit-trig, 64 tags,    erc_trig, N_DC 6,           all 11 lines pass, each     13 s to 70 s a line,
``cells_dff.v``        TAG_BITS 6, 42,702 cells,   with the RTL run's count    6 to 7 MB, two at
                       prior RTL                   (26,660 to 138,888          once, 281 s for all
                                                   checks)
unit-trig, 4 tags,     erc_trig, N_DC 3,           all 7 lines pass, each      7 s to 14 s a line,
``cells_dff.v``        TAG_BITS 2, 8,169 cells,    with the RTL run's count    5 MB
                       prior RTL                   (99,118 to 108,940
                                                   checks)
Reset from X           erc_trig, N_DC 6,           passes, with every input    part of the 6 min 32 s
                       TAG_BITS 6, prior RTL       tied                        of ``make gate-trig``
unit-trig, 64 tags,    erc_trig, N_DC 6,           seeds 31, 43, 61 and the    1 min 52 s to 18 min
platform flip-flops    TAG_BITS 6, prior RTL       1,000-crossing line pass.   19 s a line, 11 to
                                                   31 and 43 make the RTL      12 MB, two at once
                                                   counts. Seed 61
                                                   (``+done_skew``) makes
                                                   133,293 checks, the RTL
                                                   run 138,083
unit-trig, 4 tags,     erc_trig, N_DC 3,           all 7 lines pass. Seed 62   1 min 18 s to 1 min
platform flip-flops    TAG_BITS 2, prior RTL       (``+done_skew``) makes      54 s a line, 5 to
                                                   97,007 checks, the RTL      6 MB
                                                   run 107,787, and the
                                                   others the RTL counts
Reset from X           erc_top, 153,047 cells,     passes                      see the builds below
                       and four erc_core of
                       41,437 cells, prior RTL
``gate-top``, case     erc_top and erc_core as     fails. The PASS line is     4 min 49 s, 23 MB
nominal                above                       the RTL run's (430 events,
                                                   7 readbacks), but every
                                                   event leaves at another
                                                   crossing (see below)
``gate-top``, case     erc_top and erc_core as     passes. PASS line, events,  6 min 43 s, 24 MB
nominal,               above                       readbacks, blocks, times
``cells_dff.v`` with                               and lane words equal to
``DFFASRHQNx1``                                    those of the RTL run
``gate-top``, case     erc_top and erc_core,       fails. PASS line, events,   95.7 min with
nominal, four-edge     commit 83d5e3a, with the    readbacks and blocks equal  synthesis, 4.67 GB
power-up reset         reset stretch               to the RTL run, the times
                                                   of 415 of 430 events not
``gate-top``, case     as above                    passes. PASS line, events,  275 s, 24 MB
nominal, eight-edge                                readbacks, blocks, times
power-up reset                                     and lane words equal to
                                                   the RTL run of the same
                                                   files
unit-trig, 64 tags,    erc_trig, N_DC 6,           seeds 1, 2, 3, 7 (dense     14 min to 39 min 35 s
earlier tree           TAG_BITS 6, 42,696 cells    100, queue full), 9, 12     a seed, 12 to 13 MB
                                                   and 32 (BCR bursts) pass,
                                                   and seeds 31 (26 min) and
                                                   43 (25 min) pass on a
                                                   later netlist
unit-trig, 64 tags,    erc_trig, N_DC 6,           passes                      5 min 2 s, 11 MB
1,000 crossings,       TAG_BITS 6
earlier tree
unit-trig, 4 tags,     erc_trig, N_DC 3,           all six seeds pass          1 min 43 s to 2 min
earlier tree           TAG_BITS 2, 8,163 cells                                 24 s a seed, 6 MB
Reset from X,          erc_trig, N_DC 6,           passes                      1 min 7 s, 0.15 GB
earlier tree           TAG_BITS 6, 42,693 cells
Reset from X,          erc_trig, N_DC 200, the     passes                      not timed
earlier tree           netlist of ``make pnr``
Reset from X,          erc_core, 45,861 cells      passes                      1 min 5 s, 0.18 GB
earlier tree
Reset from X           erc_core, 41,437 cells,     passes                      2 min 25 s, 0.17 GB
                       prior RTL
unit-dcol              erc_core, 41,437 cells,     seeds 1 to 5 fail at        7 s to 12 s a seed,
                       prior RTL, platform         cycle 11 with the clocks    41 to 42 MB
                       flip-flops                  right, each with fewer
                                                   accepted hits in the
                                                   status of crossing 5 than
                                                   the RTL run
unit-dcol              erc_core, 41,437 cells,     seeds 1 to 5 pass, each     4 min 5 s to 10 min
                       prior RTL, flip-flops of    with the RTL run's counts   41 s a seed, 18 MB,
                       ``cells_dff.v``             (32,032 to 33,475 checks)   two at once
ICG bank,              ``make gate-cg``, three     passes in Icarus and in     25 s for both builds
earlier tree           8-bit banks, RTL with the   Verilator (5,978 and 5,979  and runs
                       ICG cell model              checks)
Flip-flop chains,      ``make gate-dff``, three    passes on ``cells_dff.v``   35 s for the three
commit f55f043         of each of the nine cells   in Verilator and on the     builds and runs,
                       of ``cells_dff.v``          platform's models in        0.31 GB
                                                   Icarus (19,950 checks
                                                   each). The platform's
                                                   models in Verilator fail
                                                   107 checks, on the reset
                                                   chain, and are reported
                                                   without a verdict
=====================  ==========================  ==========================  ======================

The testbench files are read with ``--timescale 1ps/1ps`` and ahead of the
netlist and the cell models. ``tb_bx_clocks.sv`` and ``tb_dcol.sv`` carry
no timescale, and Verilator carries the 1 ns unit of the cell models from
one file to the next. With that unit the 1250 ps half period of clk_per is
rounded to 1 ns and the 12,500 ps half period of clk_bx to 12 ns, so clk_bx
runs at 12 clk_per cycles instead of 10 and the crossing strobe drifts
against it. The runs below were made on the tree of commit 3276f11, with
the flat erc_core netlist that the flow's synthesis made for the layout of
that tree with ``syn/pnr.mk`` and ``STREAM 0``, the parameters of the core
build, copied in as ``netlist.v``.

Built after the cell models without the option, the double-column run on
the core netlist failed in its first status check after reset. The status
of double column 0 for cycle 5 counted one accepted hit where the testbench
expected none. The failure times fit the rounded clocks (26,500 and 223,300
in units of 10 ps are rising edges of the 24 ns clk_bx), and a probe of
``tb_bx_clocks`` built after the cell models gave exactly these periods.
The RTL double-column run with ``ERC_ASAP7_CG`` and the cell models had the
same fault, and built with ``--timescale 1ps/1ps`` it passes seeds 1 to 5
(32,032 to 33,475 checks, 5 min 3 s and 0.83 GB to build, 25 s to 32 s a
seed). That build has no make target.

With the option but the testbench files after the cell models,
``make gate-core`` failed all five seeds at cycle 11 in the same status
check (seed 1 with one accepted hit too many, seeds 2 to 5 with one or two
too few), at 265,000 ps, which is a rising edge of a 24 ns clk_bx. The
testbench files took the timescale of 1 ns from the cell models before
them. A probe of ``tb_bx_clocks`` behind the sequential cell models gave
the eleventh clk_bx edge at 265,000 ps, and read before them at
276,250 ps, as in the RTL run.

With the testbench files first, the netlist on the platform's flip-flops
fails all five seeds at cycle 11 at 276,250 ps, the eleventh edge of a
25 ns clk_bx, so the clocks are right. Each failure is the first status
check after reset. The ``accepted`` count of one double column for
crossing 5 is lower in the netlist than the testbench expects, where the
RTL passes the same seeds. The failures are listed below.

====  ===========  ========  ============
Seed  DC           Expected  Netlist
====  ===========  ========  ============
1     1            2         0
2     3            1         0
3     1            2         0
4     0            2         1
5     1            1         0
====  ===========  ========  ============

The cause lies in the simulation of the netlist, not in the netlist or the
RTL. The ports of the four cores were written on every falling edge of
clk_bx for the first 400 crossings of RTL runs of seeds 1 to 5, built from
a copy of ``tb_dcol.sv`` with the record added. These runs pass with the
32,032 to 33,475 checks of ``make unit-dcol``. A replay testbench
drove the recorded inputs of each crossing into four instances of the core
netlist in Icarus, started from X, with the platform's own cell models, and
compared every output with the record. For each of seeds 1 to 5 every one
of the 1,596 recorded port lines matched (399 crossings of four cores, every
output compared from the second crossing after reset, and seed 5, the one
timed, in 62 s and 0.65 GB), and the same replay on the RTL core in
Verilator matched the record of seeds 1 and 3. The netlist therefore gives
the RTL's outputs for these inputs, including the accepted counts of
crossing 5 that the Verilator runs got wrong.

The failures fit a netlist that takes the testbench's inputs of a clk_bx
edge at that same edge, one crossing early and the end of reset with them.
Its first counted crossing would then see only the pixels that rose at the
second edge after reset, and the pixels that were high when reset ended
would fall into the uncounted crossing before. Computed from the recorded
inputs this way, the first double column that differs and its two counts
are exactly those of the failed run for each of the five seeds in the table
above. The testbench drives the pixels and the reset with nonblocking
assignments, so the early take is a fault of the simulation. In the C++
that Verilator 5.052 writes for a few platform cells, each UDP flip-flop is
a process on the clock edge that writes its output at once, and the order
of these processes against the testbench's write of the same edge is left
to Verilator's scheduling. In a small test of a few cells the order came out
right, so the early take was not watched inside the full build, and the
cause rests on the replay and the computed counts.

The core build therefore reads the platform's sequential file without its
flip-flops and ``dv/gate/cells_dff.v`` in their place. Each of its
flip-flops (rising and falling edge, with Q or QN, and the flip-flop with
asynchronous set and reset of the erc_top runs below) writes with a
nonblocking assignment, as a flop of the RTL does, and the ICG cells and
latches keep the platform's models, as in the RTL runs with
``ERC_ASAP7_CG``. ``make gate-dff`` checks every model. The trigger table
build uses the same models (see below).

With these models ``make gate-core GATE_PAR=2`` passed on the netlist of
the prior RTL (commit 3efb32a) in 21 min 44 s with its reset check. Seeds 1
to 5 pass, and the PASS line of each run, with its counts of checks, words,
markers, sweeps, status checks, stalled and full crossings, is the same as
that of the RTL run of the seed. The reset check from X passes on the same
netlist.

In a small Verilator test the platform cells changed the values that
``$urandom`` gave the testbench after the same seed. A gate-level run can
therefore see other random stimulus than the RTL run of the same line. The
expected counts in the failed runs were those of the RTL runs' inputs, so
their first crossings had the same stimulus. The passing runs made the RTL
runs' counts of checks, words, markers, sweeps and status checks, but their
stimulus was not compared.

On the platform's flip-flops the two ``+done_skew`` lines of erc_trig
passed with fewer checks than their RTL runs on the prior RTL, so their
stimulus had left that of the RTL run. Seed 62 at four tags was traced on
both flip-flop models with a copy of ``tb_trig_env.sv`` that writes every
input and output of erc_trig on each falling edge. The two traces agree on
every input up to cycle 233. The last column report of a sweep arrives at
cycle 220, a strobe cycle, and ``o_sweep`` ends the sweep at cycle 224 and
starts the next at 225 on the platform's flip-flops, but at 225 and 226
with ``cells_dff.v``. From cycle 234 the testbench draws other stimulus.
With ``cells_dff.v`` the trace run and ``make gate-trig`` give 107,787
checks, the RTL count. The early edge fits the fault of the core runs
above, a platform flip-flop that takes a value written at the same clock
edge, by another flop of the netlist or by the testbench. The trace shows
values at the falling edge and cannot tell the two apart, and the flop that
took the value early was not identified. The trig build reads
``cells_dff.v`` as the core build does, and with it every line of
``unit-trig`` but the ``+upset`` runs makes the RTL count.

The erc_top runs below were made on the netlists of the prior RTL, and the
reference is the RTL run of that tree. Their simulation was built with the
recipe's two commands outside the target, the front end with three jobs,
and the case was played with the recipe's command line and the stimulus
and expected files of the RTL run.

With the platform's model of ``DFFASRHQNx1``, the netlist run of the case
nominal made the RTL run's PASS line, and its events, readbacks and blocks
as received (``got_events.txt``, ``got_ctrl.txt``, ``got_blocks.txt``)
were the same files byte for byte. The crossing at which each event's last
bit left (``got_times.txt``) differed for every one of the 430 events. The
netlist was one crossing late for 198 events, two for 14 and three for one,
and one crossing early for 217, and the latency maximum rose from 0.700 us
to 0.725 us. An RTL run with another seed of the initial state
(``+verilator+seed+7``) gave the RTL times exactly.

The cause is the platform's model of ``DFFASRHQNx1``, the flip-flop with
asynchronous set and reset. The netlist of erc_top holds 31 of them, in the
three reset synchronizers of erc_periph (``u_rst_bx``, ``u_rst_per`` and
``u_rst_per_bx``) and in the rows of the clk_per reset tree, and the core
netlist holds none. In Verilator 5.052 a chain of these cells leaves reset
at one edge. At the first clock edge after RESETN rises, every stage takes
the value of the stage before it, where Icarus on the same models and the
RTL take one edge a stage. ``make gate-dff`` shows this on a chain of
three cells, which on the platform's models in Verilator reads 111 where 001
is expected (107 of 19,950 checks fail, all of them on that chain), and
passes in Icarus. A copy of ``cells_dff.v`` with the model of that cell
written as a blocking assignment fails in the same way. A copy with every
other flip-flop written as a blocking assignment passes, so the chain test
does not guard against the early take of the core runs above.

In the case nominal the periphery reset pin rises at 90,000 ps, at a clk_per
edge. On the RTL the clk_per units leave reset at 97,500 ps, and the matrix
reset (``u_rst_bx``) and the clk_bx copy of the periphery reset
(``u_rst_per_bx``), which resets the lane registers and the strobe toggle,
release at the clk_bx edge of 135,000 ps. With every chain released at one
edge, the clk_per units leave reset at 90,000 ps and both clk_bx resets at
110,000 ps, one crossing early. The lanes then start one crossing early. The
first lane word that differs is that of crossing 7, where the first
alignment markers are sent instead of zero words, and up to crossing 1,159
the lane words are those of the RTL run one crossing early. Crossing 1,160
holds the first event data, which enter the lanes at the crossing of their
trigger, so every event falls at another place in the lane framing and
leaves one crossing earlier or up to three crossings later. The faulty cells are
``u_periph.u_rst_per_bx.sync_r[1]`` and ``u_periph.u_rst_bx.sync_r[1]``
(``DFFASRHQNx1``, ``$_DFF_PN0_`` in the netlist), which rise at 110,000 ps
instead of 135,000 ps, and the chain from ``u_periph.u_rst_per.sync_r[1]``
through the two rows of the clk_per tree, which releases at 90,000 ps
instead of 97,500 ps.

The first lane difference was found on a copy of the RTL of the netlist's
tree, not on the netlist itself. In that copy the first stage of each
synchronizer stays a flop and every later stage and every row of the reset
tree follows it at once, as the chain of cells does. The copy gives
``got_times.txt`` equal byte for byte to that of the faulty netlist run,
with the same maximum of 0.725 us, and the unchanged RTL of the same tree
gives that of the RTL run. The lane words of both were written with
``+lane_log``, and the release times above are from both runs with a probe
bound to ``erc_rst_sync`` and ``erc_rst_pipe``. The copies are not kept in
the repository.

With ``DFFASRHQNx1`` modelled in ``cells_dff.v``, the netlist run of the
case nominal passes. Its PASS line, ``got_events.txt``, ``got_ctrl.txt``,
``got_blocks.txt`` and ``got_times.txt`` are equal to those of the RTL run,
and the lane words of all 19,834 crossings are equal to those of the RTL of
the same tree. The player drives the reset pins 5 ns after a clk_bx edge,
at the same time as a clk_per edge, so the order of the two in the
simulator sets the edge at which the first synchronizer stage is released.
In a copy of the player that drives the resets 1.25 ns later, the clk_per
units leave reset one edge later (100,000 ps), and the lane words and
``got_times.txt`` of the RTL run are unchanged. A copy that drove every
output of the player 1.25 ns later failed the case, because the command CDR
samples its nibble 6 ns after the edge and took each nibble one crossing
late.

On the tree of commit 83d5e3a, with the periphery reset stretch and the
line code of the TRIG BCID table, ``make gate-top`` with the new model gave
times that differed from the RTL run for 415 of the 430 events (215 one
crossing late, 180 one early and 20 two early). The cause is a power-up
reset of four edges in the testbench, where the interface asks for eight.
The reset stretch then ends at an edge set by its own start state, and the
RTL alone shows it: a run from a zero start state and one from a random
start state (``+verilator+rand+reset+2``) differ in the times of 428 of the
430 events, with the same events, readbacks and blocks. With the stimulus
of the case given an eight-edge power-up reset, RTL runs from a zero start
state and from two random ones give the same times, and the netlist run
equals the RTL run in every event, readback, block and time and in the lane
words of all 19,834 crossings (``+lane_log``). The model gives the same
events and readbacks for both reset lengths, and it writes the eight-edge
power-up reset for every top-level case and slice run.

``make gate-top`` generates the case nominal with ``gen.py --reset-edges 8``
twice, plays one copy on the RTL simulator of ``make top-nominal`` and the
other on the netlist, and compares the two. On the netlists of commit
83d5e3a it passed (netlist run 275 s, 24 MB), but from X in Icarus the top
netlist failed: o_cal and o_lane stayed unknown in every one of the 2,000
cycles after a reset of 200 clk_per cycles (3,938 failures). The flops of
``erc_rst_stretch`` have no reset, and with the pin low from power up the
first low sample found the previous sample X, so the hold flop and its
count stayed X and held the reset tree at X. The stretch clears its hold
once the pin has been sampled low at eight edges in a row (section on the
reset stretch proof). On release 1.0 (commit 6e3679b) ``make gate-top``
passed both parts: the netlist played nominal as the RTL does (netlist run
190 s, 24 MB), and from X every control output was known in all 2,000
cycles after reset. That target took 45 min 13 s with its synthesis and
builds, at 4.65 GB.

``make gate-cg`` checks the ICG cell model (``ICGx1_ASAP7_75t_R``) in
``erc_cg_reg`` against an enable flop in both simulators. The cell is a
latch that is open while the clock is low, followed by an AND with the
clock, so an enable that settles before the rising edge is held while the
clock is high and cannot glitch the gated clock. The instances in erc_entry,
erc_guard, erc_pool and erc_region were read, and each takes its enable from
logic on the block's flops and inputs, which in the testbenches change only
after a rising edge. Their sources were not traced to the flops in full.
``dv/gate/tb_cg_reg.sv`` drives three banks from random flops with the
clocks of ``tb_bx_clocks``: clk_per fed from clk_per, clk_bx from clk_bx,
and clk_bx from clk_per. Each bank is compared with an enable flop on every
falling edge of clk_per for 2,000 cycles, from its first load. A copy of
``erc_cg_reg`` with the scan enable of the cell tied high fails the check in
both simulators (2,917 and 2,954 mismatches), and so does a copy with the
cell replaced by an AND of clock and enable without the latch (2,564 and
2,576), where an enable that rises while the clock is high gives an extra
edge. No fault was found in the wrapper, and no RTL was changed.

``make gate-dff`` checks the flip-flop models of the Verilator builds.
``dv/gate/tb_dff_chain.sv`` joins three cells of each of the nine kinds of
``cells_dff.v`` in a chain, the QN cells through the platform's inverter,
and compares every chain with a shift register of the testbench on each
opposite clock edge for 2,000 cycles. The data come from testbench flops of
the chain's own edge. The asynchronous reset cell is run once on data and
once as a synchronizer with D tied high and its reset pulsed for two cycles
in every 37. The target passes when the models of ``cells_dff.v`` pass in
Verilator and the platform's models pass in Icarus. It also runs the
platform's models in Verilator and prints their result without a verdict.

The builds are listed below, each with the commit of its tree. Verilator
and the C++ compile run as two steps with every C++ file compiled alone,
because the Verilator front end held 3.1 GB on the core netlist and the two
combined files of the core took 2 to 3 GB each at -O0.

=========================  =========================================  ==============================  =======
Build                      Step                                       Wall time, memory               Commit
=========================  =========================================  ==============================  =======
erc_trig, 64 tags          synthesis                                  9 min 6 s, 0.24 GB              2bb5579
erc_trig, 64 tags          Verilator in one step, combined C++ files  7 min 13 s, 0.97 GB             2bb5579
erc_trig, 4 tags           synthesis                                  1 min 44 s, 0.18 GB             2bb5579
erc_trig, 4 tags           Verilator and compile in two steps,        7 min 32 s, 0.30 GB             2bb5579
                           each file alone, one job
erc_core                   synthesis                                  16 min 1 s, 0.42 GB             2bb5579
erc_core                   Verilator front end                        about 18 min, 3.1 GB            2bb5579
erc_core                   C++ compile, each file alone, two jobs     41 min 15 s, 1.8 GB             2bb5579
erc_core                   Icarus build of the reset check            1 min 10 s, 0.53 GB             2bb5579
erc_core                   Verilator front end                        about 7 min, not measured       ad535e8
erc_core                   C++ compile, each file alone, two jobs     59 min 57 s, 1.8 GB, at a load  ad535e8
                                                                      of about 30
erc_core, testbench read   Verilator front end and C++ compile,       about 24 min and 28 min,        3276f11
first                      each file alone, two jobs                  2.9 GB in the front end
erc_core                   synthesis, the same netlist byte for       27 min 30 s, 0.38 GB            3efb32a
                           byte as the one copied from the layout
erc_core                   Icarus build of the reset check            1 min 19 s, 0.49 GB             3efb32a
erc_trig, 64 tags          synthesis and Icarus build of the reset    11 min 48 s, 0.43 GB            3efb32a
                           check
erc_core, flip-flop        Verilator front end and C++ compile,       20 min 26 s in all, of which    3efb32a
models                     each file alone, two jobs                  8 min 25 s in the front end,
                                                                      2.2 GB
erc_trig, 64 tags          synthesis, 42,702 cells                    2 min 7 s, 0.25 GB              ffcc1e4
erc_trig, 64 tags          Verilator and compile, one job, platform   12 min 31 s, from file times    ffcc1e4
                           flip-flops
erc_trig, 64 tags          Verilator and compile, one job,            6 min 8 s, 0.79 GB              ffcc1e4
                           ``cells_dff.v``
erc_trig, 4 tags           synthesis, 8,169 cells                     1 min 31 s, 0.18 GB             ffcc1e4
erc_trig, 4 tags           Verilator and compile, one job,            2 min 20 s, 0.30 GB             ffcc1e4
                           ``cells_dff.v``
erc_core                   synthesis, 41,437 cells                    11 min 54 s, 0.38 GB            ffcc1e4
erc_top                    synthesis with erc_core a black box,       27 min 43 s, 0.66 GB            ffcc1e4
                           153,047 cells
erc_top                    Icarus build of the reset check with four  54 s to 3 min 53 s in three     ffcc1e4
                           core netlists                              builds, 3.2 GB
erc_top                    reset check in Icarus, 2,200 clk_per       2 min 38 s, 1.20 GB             ffcc1e4
                           cycles
erc_top                    Verilator front end of ``gate-top``, one   45 min 24 s, 4.57 GB, 198 C++   ffcc1e4
                           job                                        files of 151 MB
erc_top                    C++ compile of ``gate-top``, each file     2 min 59 s, 1.02 GB             ffcc1e4
                           alone, two jobs
erc_top RTL                ``make top-nominal``, build and run, one   17 min 9 s, 1.12 GB, PASS with  ffcc1e4
                           job                                        430 events and 7 readbacks
erc_top, ``DFFASRHQNx1``   Verilator front end of ``gate-top``,       27 min 39 s, 4.57 GB            f55f043
in ``cells_dff.v``         three jobs
erc_top, ``DFFASRHQNx1``   C++ compile of ``gate-top``, each file     1 min 55 s, 1.02 GB             f55f043
in ``cells_dff.v``         alone, three jobs
erc_top RTL of the         ``tb_top`` build, one job, five copies     2 min 51 s to 4 min 8 s, 1.12   f55f043
netlist's tree             (as it is, reset chains released at one    GB each, 6 s to 7 s a run
                           edge, both with the probe, resets driven
                           later)
=========================  =========================================  ==============================  =======

The erc_top builds and runs of commit ffcc1e4 were made with the recipe's
two commands outside the target, the front end with one job and the
compile with two, each under ``/usr/bin/time``, and the reset check with
the recipe's commands apart from the target. The erc_core front end of
commit 2bb5579 was timed from the process list, not with
``/usr/bin/time``, and its C++ compile was run on the generated files apart
from the combined build. On commit ad535e8 the front end ran from a dry run
of make, which still runs a recipe line that calls make, and the compile
with the recipe's own command.

STREAM top at gate level
------------------------

``make gate-stream`` plays the STREAM case late64 on the netlist of
erc_stream_top at the geometry of that case (N_CCOL 2, N_CROW 4, EOC_GROUP
8). The top is synthesized by the recipe of ``make gate-top`` with
``PNR_BLOCK=erc_stream_top`` and ``ERC_UNITS=erc_core``, flat except for its
eight erc_core instances, which stay black boxes. The STREAM build of
erc_core (``STREAM 1``) is synthesized alone and its netlist takes each of
the eight places. The seven register-file macros behind ``erc_ram_1r1w`` in
erc_sort (the BCID table of erc_sort_bcid and the tables of erc_sort_cal
and erc_sort_free) are simulated with their model. The flip-flop models,
the order of the files and the two build steps are those of
``make gate-top``, and the testbench is tb_stream_top.

late64 gives every region of the first core column one saturated hit in
each of four crossings, so that some of their frames leave the sorter late,
behind frames of the other core column. The model writes the case once with
an eight-edge power-up reset (``gen_stream.py --reset-edges 8``), and the
same files are played on the RTL simulator of ``make stream-late64`` and on
the netlists, each from a random start state. The target passes only when
the netlist run exits with status zero and prints the PASS line of the RTL
run, and when each file that the two runs write is equal byte for byte to
that of the other. These files are listed below. A missing or empty file of
the RTL run fails the target. The reset from X is then checked in Icarus
with ``ERC_GATE_STREAM``, as for erc_top.

================  ==========================================================
File              Contents
================  ==========================================================
got_frames.txt    every frame as decoded, with its crossing, BCID, flags and hits
got_ctrl.txt      every readback, counters of the sorter included
results.txt       frame, late-frame and hit counts, link load and lag
lanes.txt         the four lane words of every crossing (``+lane_log``)
================  ==========================================================

The runs of the present RTL are given in :doc:`release` (section Gate-level
runs), and the runs below were made on commit cffff0b, a tree before release
1.0. With the eight-edge reset the RTL outputs did not depend on the start
state. Of RTL runs of the same files with ``+verilator+seed`` 1 to 11, the
seven that passed gave the four files equal to those of the RTL run of the
target. The runs with seeds 4, 5, 7 and 10 stopped at 10,000 ps, the first
clock edge of the run, on an assertion (``a_occ_bound`` and ``a_occ_sum`` of
erc_eoc_buf, ``a_one_report_per_crossing`` of erc_guard_dec). Seeds 4, 5 and
10 stop in the same way on the files with the four-edge reset, and the
default seed of ``make stream-late64`` does not. No reset can have passed
its synchronizers at that edge, so these assertions judged the random start
state. The top testbenches switch assertions on at the second clk_bx edge,
and ``make start-states`` plays late64 from start seeds 1 to 8 (section 1).

The eight-edge reset is needed for the lane words. On the files with the
four-edge reset of ``make stream-late64``, RTL runs with seeds 1, 2, 3 and
6 and with the default seed gave the same four files, but the run with seed
8 sent its first alignment markers at crossing 8 instead of 12, and every
later lane word differed, with the same frames, readbacks and results. The
netlist played the files of the eight-edge reset from seeds 5 and 7 as well,
and gave the four files of the RTL run each time.

Two faults were planted in copies of the top netlist, each run by the whole
target with ``GATE_DIR`` pointing at the copy. The flop of
``u_sort.u_frame.buf_late_r`` was given a constant 0 at its D input in the
first copy, and the second stage of the clk_bx periphery reset synchronizer
(``u_periph.u_rst_per_bx.sync_r[1]``) the D input of the first stage in the
second. Both runs failed, and the target named all four files as different
from the RTL run. The first failed at crossing 605 on a frame of crossing
504 that followed the frame of edge 514 without the late flag. The second
failed at crossing 489 on a frame whose crossing lay outside its reset
epoch. The testbench stopped both runs by itself, so neither fault shows a
difference that only the comparison of files would find.

The runs and builds of commit cffff0b are listed below, each timed with
``/usr/bin/time`` on a machine shared with a layout and other jobs. The
netlists and the two simulators of the first run were made by the target's
own rules, each invoked alone.

==========================  ================================  ========================
Step                        Result                            Wall time, memory
==========================  ================================  ========================
erc_core, STREAM 1          synthesis, 19,986 cells           2 min 48 s, 0.25 GB
erc_stream_top, 2 x 4       synthesis with erc_core a black   7 min 35 s, 0.92 GB
                            box, 161,519 cells
``tb_stream_top`` RTL,      Verilator build, one job          2 min 16 s, 1.21 GB
2 x 4
Netlist simulation          Verilator front end and C++       12 min 5 s, 4.51 GB
                            compile, one job each
Reset check                 Icarus build                      38 s, 3.23 GB
late64 on the netlist       passes, with 2 late frames.       43 s, 24 MB
                            PASS line and the four files
                            equal to those of the RTL run
Reset from X                passes, 2,000 clk_per cycles      part of the target's
                            checked                           2 min 14 s, 1.23 GB
``make gate-stream`` with   passes as above                   2 min 23 s, 1.23 GB,
the builds made                                               netlist run 40 s
Planted faults, each on     fail as described above           10 min 14 s and 9 min
its copy of the netlist                                       28 s with the builds,
                                                              4.51 GB
==========================  ================================  ========================

Layout
------

``make pnr`` lays out one block (``PNR_BLOCK``, erc_trig by default) with
the stock OpenROAD flow, ``syn/pnr.mk`` and ``syn/pnr.sdc``, and
``syn/pnr_report.tcl`` reads the result into a table. Each block is laid out
flat unless it is named below. erc_core, erc_region and erc_pool are laid out
on clk_bx at 25,000 ps, erc_region and erc_core in the TRIG build
(``STREAM`` 0). erc_trig is laid out
on clk_per at 2,500 ps with its three register files, at the reduced size
of 32 tags on 40 DCs by default (``PNR_SIZE=reduced``) or at the full
chip's 64 tags on 200 DCs (``PNR_SIZE=full``), from the same config and SDC. Every
input, reset included, has a maximum delay of 40 % and a minimum delay of 5 %
of the period, and every output the same, as in the synthesis constraints.
No path is excepted.

erc_core is past 40,000 cells, and its flat detailed routing needs more
memory than the layout machine has, so it is also laid out by unit
(``make pnr PNR_BLOCK=erc_core PNR_HIER=1``). The units are laid out first,
each in its own folder, from the same config and SDC as the core, and a
unit that is already up to date is reused. Each unit must pass the report
before ``syn/pnr_abstract.tcl`` writes its LEF and one Liberty timing model
per corner (WC and BC) from its extracted parasitics, as the flow's
``generate_abstract`` step does. The LEF keeps the unit's merged shapes on
each layer. The flow's own abstract covers every used layer with one
obstruction over the whole unit, and because the units route a few nets
on M6 and M7, that obstruction kept the core's power grid from their M5
pins. The core
is then synthesized with both units as black boxes, and its 16 regions and
its pool are placed as hard macros by ``syn/pnr_core_macros.tcl`` before
the glue is placed and routed. The regions stand in four columns of four,
one column for each double-column slice and in the order of their rows, and
the pool stands to their right. The channels between the macros are equal
and at least 8 um wide, twice the macro halo. A core laid out from older
abstracts starts again from synthesis. The folder of the core ends in
``_hier``.

The table below gives the parts of the hierarchical core.

==========  ================================  ======================================
Part        Layout                            View in the core
==========  ================================  ======================================
erc_region  alone, power grid up to M5        hard macro, 16 instances
erc_pool    alone, power grid up to M5        hard macro, one instance
glue        in the core, M6 stripes over the  standard cells
            macros
==========  ================================  ======================================

Timing across a macro boundary comes from the Liberty models of the
abstracts, which give each unit's interface paths from its routed layout,
the insertion delay of its own clock tree included. The paths inside a
unit are timed only by that unit's own run. The report of the core must
count exactly 17 macros. Its power covers the glue only, because the
timing models carry no power, and the power of the units is that of their
own runs.

The runs of both units and of the hierarchical core are given in
:doc:`release` (section Layout). On commit 8b9bbd5 the detailed router of
the hierarchical core grew with every part of its first iteration that it
finished, to 3.8 GB at 10 % and 7.2 GB at 20 % on two threads, so the
figures of the core come from global routing (``make pnr-report
PNR_BLOCK=erc_core PNR_HIER=1 PNR_STAGE=5_1_grt``).

The sizes of erc_trig are given below. ``make pnr-synth`` runs the flow's
synthesis alone and counts the cells, the three register files included.
The runs were made on commit 3efb32a, a tree before release 1.0, and shared
the machine with a layout and several simulations.

============  =====================  ======  ==============================
PNR_SIZE      Parameters             Cells   ``make pnr-synth``, wall time
                                             and peak memory
============  =====================  ======  ==============================
(not a size)  N_DC 40, TAG_BITS 6    43,236  5 min 8 s, 0.39 GB
full          N_DC 200, TAG_BITS 6   45,483  11 min 55 s, 0.40 GB
reduced       N_DC 40, TAG_BITS 5    25,341  3 min 43 s, 0.35 GB
============  =====================  ======  ==============================

Only the done reduction of the sweep sequencer grows with N_DC. It holds one
compare of the 8-bit sequence number and one flop for each DC, an AND over
each group of 16 DCs and an AND over the groups, about 14 cells a DC. At 40
DCs the reduction has three groups, and the last one is half full and padded
as the thirteenth group is at 200, so every level of the full reduction is
laid out, and each bit of the sequence register drives 40 compares, which
the flow must buffer as it must at 200. At 16 DCs, the slice width used for
the matrix, the reduction would be one group with no level above it. The
rest of the block is the table, flags and decision logic of the 64 tags,
which does not depend on N_DC, so 40 DCs alone leave the block above 40,000
cells (first row). The reduced size therefore also halves the tags. At 32
tags every tag-indexed structure keeps its form with one select level less,
so the tag select paths of the reduced layout are one mux level shorter than
at full size, where ``make synth-periph`` times them before placement. The
reduced size was counted by ``make pnr-synth`` with its parameters given on
the command line. Its layout is given in :doc:`release` (section Layout).

The run passes when every net is routed, detailed routing ends with no
violation, and setup and hold slack of every clock are at least zero at both
the slow (WC) and fast (BC) corners, with parasitics extracted from the
routed layout. The report reads the extracted SPEF once for each corner and
fails unless every driver is annotated at both. A net with two or more pins
and no wire in the database counts as unrouted. The router's violation count
is the last one that detailed routing logs, and it must equal the number of
violations in the router's DRC report. A figure that cannot be found or
read stops the script, and the target then prints FAIL. ``PNR_STAGE``
reports an earlier stage of a run that has not finished, with estimated
parasitics, and such a report always fails. The figures are in the
release document (section on layout).

The part of the report that reads a routed layout (the annotation check,
the unrouted nets and the router DRC count) gives the figures of every
layout that passed (:doc:`release`, section Layout). On commit 3efb32a a
layout of erc_trig at the size of the 4-tag gate-level runs, N_DC 3 and
TAG_BITS 2, ran with ``make pnr ERC_PARAMS="N_DC 3 TAG_BITS 2"
PNR_CORES=1`` and a ``PNR_DIR`` of its own, at low priority beside a layout
of erc_core that held 10 to 13 GB. It did not finish global routing for
lack of memory. Its completed steps are listed below, with the processor
time that each took.

=========================  =====  ============  ==============  ===========
Step                       Cells  Wall time     Processor time  Peak memory
=========================  =====  ============  ==============  ===========
synthesis                  8,163  31 min 38 s   42 s            0.31 GB
floorplan                         6 min 58 s    26 s            0.35 GB
macro placement                   6 min 23 s    64 s            0.34 GB
tap cells and power grid          1 min 44 s    18 s            0.31 GB
placement                         8 min 56 s    2 min 47 s      0.60 GB
clock tree                        59 s          58 s            0.38 GB
=========================  =====  ============  ==============  ===========

At its clock tree stage the report (``make pnr-report PNR_STAGE=4_cts``
with that run's ``ERC_PARAMS`` and ``PNR_DIR``, 36 s, 0.36 GB) gave setup
slack of +993.5 ps at WC and +1,106.0 ps at BC and hold slack of +0.1 ps
at BC and -10.0 ps at WC, on placement estimates with propagated clocks,
for 8,681 cells and three macros at 51.8 % of a 64.73 um square die. It
failed on the hold slack at WC and on routing not reached. The flow's hold
repair after the clock tree left the slow corner negative, which the
layouts of the full blocks may meet as well.

On commit 3efb32a the rest of the report ran at the synthesis stage of
erc_trig at N_DC 40 and TAG_BITS 5 (``make pnr-report PNR_STAGE=1_synth``
with that run's ``ERC_PARAMS`` and ``PNR_DIR``, 111 s, 0.40 GB). It gave the
slack of both corners, the cells, the three macros, the area and the power,
and it failed as it must, on the hold slack of -1.9 ps at BC with ideal
clocks, on the missing core area before the floorplan and on routing not
reached. On the same netlist the SPEF commands of the report were tried with
a SPEF of one net, and the annotation count of each corner was read.

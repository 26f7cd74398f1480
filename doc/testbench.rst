=============================
Electrum-ROC Top Testbench
=============================

.. sectnum::

The top-level testbench ``tb_top`` plays a stimulus file into ``erc_top``,
decodes the four lanes into the text form of the event format document and
compares the result line by line with the files of the reference model. It is
written in plain SystemVerilog with bus-functional models and classes, and it
reads nothing inside the design. The sources are in ``dv/tb`` and are listed
in ``dv/tb/tb_top.f`` after the TRIG file list.

Structure
=========

The models around the design are listed below.

==================  ==============  ===================================================
Model               Source          Function
==================  ==============  ===================================================
PLL                 tb_pll          clk_per of 2.5 ns and clk_bx of 25 ns, rising
                                    edges aligned, first clk_bx edge at 10 ns
Stimulus player     tb_stim_player  pixel pulses, command nibbles and resets from
                                    ``stim.txt``
Front ends          tb_front_end    discriminator outputs, stimulus ORed with
                                    calibration injection, and fine-time codes
Command CDR         tb_cmd_cdr      nibble stream with optional bit errors and a
                                    one-bit slip
Lane receiver       tb_link_pkg     gearbox, block lock, descrambler, marker checks,
                                    control blocks and data stream
Event decoder       tb_event_pkg    data stream to EVENT, FRAME, HIT and END lines
Comparer            tb_check_pkg    expected files against decoded lines, latency
Trigger finder      tb_cmd_pkg      trigger symbols in the played command stream
==================  ==============  ===================================================

Crossing n is the n-th rising clk_bx edge, counted from 0. Every input for
edge n is driven 5 ns after edge n - 1 (i_cmd 6 ns, behind the CDR), and
outputs are read 12.5 ns after edge n - 1 as the values that edge n samples. A reset whose record starts at
edge 0 falls 1 ps after time 0, so the asynchronous assertion sees an edge
from any initial state.

Front ends
----------

A pixel is high at an edge when a stimulus pulse covers it or when injection
does. When o_cal is high at edge n, every pixel whose o_inj is high at the
same edge is driven high at edges n + 1 to n + 4, which gives a ToT code of 4.

The testbench is built with the FT_BITS of the case (``-GFT_BITS``, default
3), and i_ft holds the Gray code (b XOR b >> 1) of FT_BITS bits for every
pixel. At the edge at which a pixel's i_disc goes high after a low edge,
the code is that of the bin of the stimulus pulse starting there, or of the
injection starting there, whose bin is (3 row + col) mod 2\ :sup:`FT_BITS`.
The stimulus bin is given when both start at the same edge. At every other
edge the code is pseudo-random, from a 32-bit xorshift generator of the
front end with a fixed seed, so a design that samples the code at another
edge sends a wrong bin. The generator is the front end's own, because
``$urandom`` shares its seed with the CDR's bit errors, and drawing from it
would change them.

Command CDR
-----------

The CDR serializes each nibble most significant bit first and cuts the bit
stream back into nibbles. ``+ber=<rate>`` inverts each bit with that
probability, drawn from ``$urandom`` seeded by ``+seed``. ``+slip=<n>``
repeats one bit at the nibble of edge n, so every later nibble arrives one bit
late, as after a slip of the recovered clock. Without these options the
nibbles pass unchanged, and the counts of flips and slips are printed at the
end of the run. The cmd_errors case does not use these options. Its bit
errors, lost and repeated nibbles are written into ``stim.txt`` by the
reference model, which therefore knows every corrupted symbol.

Lane receiver
-------------

Each lane starts at bit 31 of its first non-zero word after a periphery
reset, with its descrambler at all ones, and every block after that must
carry a valid sync header. The four lanes must start in the same crossing.
The receiver checks that index 0 and every later marker index carry an
alignment marker on all four lanes, with the lane number and a marker count
that rises by one from 0, and that idle and readback blocks have no stray
payload bits. Data blocks of one index are taken in lane order 0 to 3.
Readback blocks become ``RDBK`` lines, and status and error blocks are
compared with the reference model in arrival order. While ``i_rst_per_n`` is
low the receiver is held in reset, and lane words other than zero from the
second crossing of a reset fail the run.

File formats
============

The files consumed by the testbench are given below. Lines that begin with
``#`` and blank lines are skipped.

==============  ==============================================================
File            Lines
==============  ==============================================================
stim.txt        ``P <N_CCOL> <N_CROW> <TAG_BITS> [<FT_BITS>]`` first (FT_BITS 3
                when left out), then ``H <n> <col> <row> <len> [<bin>]``
                (pixel high at edges n to n + len - 1, fine-time bin of its
                leading edge, 0 when left out),
                ``C <n> <nibble>`` (i_cmd from edge n on), ``K <n>`` (SYNC
                from edge n and every 128 edges after it, IDLE between, to
                the end of the run), ``R <n> bx|per <len>`` (reset low at
                edges n to n + len - 1) and ``E <n>`` (last stimulus edge),
                sorted by n
events.txt      expected EVENT, FRAME, HIT and END lines of the event format,
                each event optionally preceded by ``LOSS``, ``DRAIN``,
                ``OPTIONAL``, ``EITHER`` and ``MAYHIT`` lines (section 4)
ctrl.txt        ``RDBK <addr> <data>`` per readback block, 4 and 8 hexadecimal
                digits in lower case, or ``*`` for data checked by a relation
blocks.txt      ``ERR <value> <care>`` or ``STAT <value> <care>`` per status or
                error block, 14 hexadecimal digits of payload each, ``+``
                after the kind for one or more blocks, ``*`` for any number
relations.txt   ``CHECK <EQ|GE> <constant> <term> ...`` per counter relation
lanes.txt       ``W <n> <lane0> <lane1> <lane2> <lane3>``, four 8-digit words
                per crossing, read only by ``tb_lanes``
==============  ==============================================================

The P record must match the testbench parameters, and records out of order,
after E or a C record after K fail the run, as does a bin outside 0 to
2\ :sup:`FT_BITS` - 1. A pulse that overlaps or adjoins an earlier pulse of
the same pixel extends it, and keeps the bin of the earlier one. The testbench reads ``blocks.txt`` and ``relations.txt``
from the folder of ``+exp_events``, and a missing file fails the run.

Options
=======

The plusargs of ``tb_top`` are listed below.

======================  ========  ==================================================
Plusarg                 Default   Meaning
======================  ========  ==================================================
+stim=<file>            required  stimulus
+exp_events=<file>      required  expected events
+exp_ctrl=<file>        required  expected readbacks
+out=<dir>              required  folder for got_events.txt and got_ctrl.txt
+case=<name>            folder    name printed in the result line
+margin=<n>             1000      crossings run after the last expected line
+watchdog=<n>           20000     crossings allowed after the last stimulus edge
+latency_limit_us=<x>   none      fail when the 99.9th percentile is not under x
+seed=<n>               1         seed of the CDR errors
+ber=<rate>             0         bit-error rate of the CDR
+slip=<n>               none      edge of a one-bit slip
+record_events          off       write decoded events without comparing them
+lane_log=<file>        none      write the lane words of every crossing in the form
                                  of lanes.txt
======================  ========  ==================================================

Checks
======

Every decoded event is written to ``got_events.txt``, with the crossing of its
last lane word in ``got_times.txt``, and compared at once with the next
expected event. Readbacks go to ``got_ctrl.txt`` and status and error blocks
to ``got_blocks.txt``, each compared with the next expected line. The first
difference ends the run with a line of the form below, followed by
``$fatal``.

.. code-block:: text

   FAIL top <case> events event index <i>: expected '<line>', seen '<line>'

Once the stimulus has ended and every expected event, readback and block has
been seen, the run continues for the margin, so that an extra one also
fails. A receiver error, a lane word in reset, a decoding error or the
watchdog fails the run in the same way. A run passes with the line below,
and expected files that hold no event and no readback fail.

.. code-block:: text

   PASS top <case> (<N> events, <M> readbacks compared)

The ``CHECKS`` line of the run log gives the events compared, how many of
them in conservation mode, how many short of the model and how many
optional events were absent, and the readbacks, blocks and relations
checked.

Events
------

An event without directives must match its expected lines exactly, where an
expected field of ``*`` matches any value. An event preceded by
``LOSS <crossing> <flag> ...`` is compared in conservation mode, because the
reference model cannot tell whether it loses hits to readout timing. Its
header, frame count, ``evq_lost`` and every flag not named must match. The
seen hits of each frame must be an ordered subset of the expected ones, and
if any hit is missing the event must carry one of the named flags. Missing
hits are charged to the first named flag it carries, counted once per event
and once per pixel hit (crossing, column and row). An event that is also
preceded by ``DRAIN <hits>`` is a drained storm event. It has no hits, and
its dropped count may fall short of ``<hits>`` by the hits lost, which are
charged as above. The named flags themselves are not compared, except that
a flag named with a trailing ``!`` must be set, which the model asks for
where a crossing of the window certainly dropped hits.

An event preceded by ``OPTIONAL`` belongs to a trigger that may have found
the event queue full. When the next decoded event does not have its EVENT
line, the optional event is taken as lost and skipped. The evq_lost count
of a skipped event, plus one for the event itself, is then added to the
evq_lost of the next event that is decoded, and that event must carry the
evq_ovf flag. Optional events left at the end of the run count as lost.

The event decoder reads the option field when ``00`` follows the header, and
fails the run on reserved bits other than 0 or a fine-time width outside 1
to 3. Each hit field is then the ToT, unless tot_drop is set, followed by the
binary bin. An event with options gives ``EVENT <label> <bcid> <trig_cnt>
<ft_bits>`` and ``HIT <col> <row> <tot> <ft>`` lines, and one without gives
the release 1.0 lines.

An event preceded by ``EITHER <mode>`` may come with or without fine time,
because a write of ft_en may take effect on either side of its start. Its
expected lines carry fine time, and when the seen event has none the fine
time is struck from the expected lines before the comparison. Mode is 1
when the write sets ft_en. Once an EITHER event of a run of such events has
been seen in that mode, a later one of the run seen in the other mode fails,
so the mode changes once.

An event preceded by ``MAYHIT <group> <col> <row> <tot> <ft>`` may hold one
hit more than its expected lines, whose crossing the model does not know.
That HIT line is taken out of the seen event, and its hit count out of the
END line, before the comparison. At the end of the run the hit of every
group must have been seen in exactly one event.

Blocks
------

Every status block (type 0x4B) and error block (type 0x55) is compared with
the next line of ``blocks.txt``. The type must match, and the 56-bit payload
must equal the expected value in every bit set in the care mask. A line
whose kind ends in ``+`` (``STAT+``) stands for one or more such blocks in a
row, for status blocks whose number depends on the phase of the period. A
run of lines whose kind ends in ``*`` stands for any number of blocks, each
of which matches one line of the run, in any order. The model uses it where
the error queue overflows, so that status, EVQ_OVF and ERRQ_OVF blocks
interleave by timing. The model leaves the crossing count of every block,
the matrix timestamp of a STORM block and the sync crossing count of a
CMD_SLIP block out of the mask, because the ports do not fix them. Blocks
seen after the last expected one fail the run.

The command stream of every case runs on in SYNC and IDLE symbols from its
K record to the end of the run, so the decoder keeps its lock. A CMD_SLIP
block is expected only where the case itself moves or loses the lock, or
corrupts an interval in which a command acts (a held lock report).

Relations
---------

Once the run has ended, each line of ``relations.txt`` is evaluated. Its
terms are summed and compared with the constant. A term is a sign followed by
one of the quantities below.

==========  ================================================================
Term        Value
==========  ================================================================
R<addr>     data of the last readback of register ``<addr>`` (hexadecimal)
S<flag>     hits missing from events and charged to the flag, per event
U<flag>     the same, each pixel hit counted once
F<flag>     events seen with the flag
N<flag>     events that could lose hits to the flag and were seen without it
L           evq_lost summed over the events seen
B<kind>     count field (bits 35:20) summed over the error blocks of that
            kind (hexadecimal)
K<kind>     error blocks seen of that kind
==========  ================================================================

A register named in a relation and never read back fails the run. For
example ``CHECK EQ 8234 +R0120 +R0121`` requires HITS_ACCEPTED plus
DROP_FULL to equal the model's 8,234 pixel hits, and
``CHECK GE 0 +R0121 -Uhits_lost`` requires every hit missing under hits_lost
to be counted in DROP_FULL.


The design's own assertions are compiled in and stop the run when they fail.

Latency
=======

The trigger finder follows the played command stream at the alignment of the
last exact SYNC symbol and records, for every set pattern bit of a trigger
symbol, the edge of the symbol's last nibble under the label ``{ID, bit}``.
When an event with that label is decoded, its latency runs from that edge to
the crossing of the lane word that holds its last bit. Events leave in
trigger order, so each event is matched with the oldest waiting trigger of its
label, and the triggers ahead of it are counted as skipped, since they gave no
event (for example while the command decoder was unlocked). The run prints the
99.9th percentile (nearest rank) and the maximum in microseconds, at 25 ns per
crossing.

Lane self-test
==============

``tb_lanes`` tests the receiver and the event decoder without the design. By
default it encodes random events with its own encoder and transmitter
(``tb_tx_pkg``), written from the event and lane format documents, and loops
them back through the receiver over 20,000 crossings, with fill, readback,
status and error blocks, a marker period of 64 and a periphery reset in the
middle. It also checks the worked example of the event format bit for bit,
and that a flipped sync header, a flipped scrambled bit and a missing marker
are reported. With ``+lanes=<file>`` it instead decodes lane words from a file
and compares them with ``+exp_events`` and ``+exp_ctrl``, which allows a
check against lane words from an independent encoder.

No top-level case can set bcid_err, because none flips a RAM bit. Before the
loopback, ``tb_lanes`` therefore decodes the lane words of the flag vector in
``dv/tests/cases/flags`` (``+flag_dir=<folder>`` moves it), which the model writes
with ``dv/model/flag_vectors.py``. It holds events with bcid_err alone, with
every other flag, with tot_drop and without frames, and one event with each
flag alone, and must match ``trig_events.txt`` and ``trig_ctrl.txt``. A copy
whose only difference is the bcid_err bit of one trailer must then fail on
the END line of that event.

STREAM testbench
================

``tb_stream_top`` plays the same stimulus files into ``erc_stream_top`` with
the same PLL, player, front ends and command CDR, and decodes the lanes with
the same lane receiver. Its frame decoder (``tb_frame_pkg``) is written from
the frame format and extends the event decoder's bit reader, Exp-Golomb and
quad-tree code. The sources are listed in ``dv/tb/tb_stream.f`` after the
STREAM file list, and one simulator is built for each geometry that a case
asks for. The player and the front ends drive ``i_ft`` as in the TRIG
testbench, and a case whose geometry holds ``ft_bits: B`` runs on a
simulator built with FT_BITS = B (named ``sim_<N_CCOL>x<N_CROW>_fB``).

Files
-----

The model writes the files below for every STREAM case, in addition to
``stim.txt``.

==============  ==============================================================
File            Lines
==============  ==============================================================
frames.txt      expected FRAME and HIT lines of the frame format, in order,
                written only when the case is exact
hits.txt        ``MODE exact|conservation``, ``FT_BITS <bits>`` of the build,
                ``EPOCH <edge> <offset>`` (the crossing count is edge +
                offset from that edge on), ``X <edge> <bcid|*> <may>
                <must> <mode>`` for every crossing with hits (flag words in
                hexadecimal, mode the fine-time width of its frames, 0 for
                none or ``*`` for either), ``HIT <edge> <col> <row> <tot|->
                <fate> <bin>`` for every stimulus hit, ``SPAN <edge> <col>
                <row> <first> <last>`` for a hit that may come in the frame
                of any crossing from first to last, the fine-time lines
                ``BINS_ALL`` and ``FT_SWITCHES <n>``, and the balance
                lines ``LATE_MIN``, ``ACCOUNT``, ``LATE_COUNT``,
                ``FRAME_COUNT`` and ``ACCEPT``
ctrl.txt        ``RDBK <addr> <data|*>`` per readback, in order
errors.txt      ``ERR <kind> <fields>`` per expected error block
==============  ==============================================================

The fate of a hit tells the checker what it may see. The fates are listed
below.

======  ======================================================================
Fate    Meaning
======  ======================================================================
sent    in the frame of its own crossing, exactly once
drop    sent once, or absent and counted in one drop counter
purge   never sent (storm crossing), counted in one drop counter
wipe    sent once, or absent and not counted (freed by a reset)
mask    sent once, or absent because its pixel was auto-masked
lost    never sent (sampled before a periphery reset ended)
======  ======================================================================

Checks
------

The decoder rejects an increment header before the first full header of a
periphery-reset epoch or after 31 increment headers in a row, and an
option field with a reserved bit set or a width of 0. A 1 followed by eight
0 bits starts a full header with options, and an increment header keeps the
fine-time width of the frame before it. Every decoded frame is checked when its last bit arrives. Its crossing is
turned into an edge with the EPOCH offsets, the nearest edge at or before
the arrival. The frame must belong to a crossing with stimulus hits, carry
the expected BCID and no flag outside the allowed word, and carry every
required flag. It must carry fine time of the width of its crossing's
mode, and for mode ``*`` either none or the build's FT_BITS. Each of its
hits must be a stimulus hit of that crossing, or of a SPAN that holds the
crossing, with the same ToT, not seen before and not of fate lost or purge,
and when the frame carries fine time, with the same bin. A frame without
the late flag must follow the previous such frame in crossing order, and a
late frame must hold the pixels of at most 16 regions. In exact cases the frame
lines are also compared one by one with frames.txt, with HIT lines sorted by
column and row.

Readbacks are compared in order with ctrl.txt, where ``*`` matches any
value. Error blocks are collected as text and compared with errors.txt as a
set at the end, because the guard takes flagged regions in an order that
depends on timing. In exact cases every status block is checked: its count
of accepted hits must lie between the stimulus hits up to 24 crossings
before the block's crossing and those up to it, with no full drops and no
auto-mask budget used.

Once the stimulus has ended, every hit of fate sent has been seen and every
readback has arrived, the run continues for the margin. It then checks that
every frame flagged hits_lost has an unsent hit in its crossing, that every
hit sent came with its bin when the hits file holds ``BINS_ALL``, that the
fine-time width changed from frame to frame exactly FT_SWITCHES times
(erc_enc starts frames in stream order, so each write of ft_en gives one
change),
that the late frames held at least LATE_MIN region entries, and the balance
lines with the values read back:

* ``ACCOUNT``: DROP_FULL, DROP_ALIAS, DROP_PURGE and DROP_FLUSH, plus one
  to four pixel hits for each region entry in SORT_DROP_AGE, cover every
  unsent hit of fates drop and purge, and at most those plus the unsent hits
  of fates wipe and lost, which a reset may leave counted as flushed.
  SORT_DROP_AGE must not exceed the region entries among the unsent hits of
  fates drop and purge.
* ``LATE_COUNT``: SORT_LATE equals the number of late frames since the last
  periphery reset.
* ``FRAME_COUNT``: SORT_FRAMES equals the number of frames since the last
  periphery reset.
* ``ACCEPT``: HITS_ACCEPTED plus DROP_FULL lies in the given range plus the
  seen hits of fate mask.

A run passes with ``PASS stream <case>`` and prints the link load (payload
bits of all frames over the crossings from the first frame's crossing to the
last frame's arrival, against 124.1 payload bits per crossing) and the
largest lag from a frame's crossing to its last bit. It also prints the
pixel hits sent per 32-bit link word, over the two words of every data
block, and the number of late frames. A line starting with ``FT`` gives the
frames with fine time, the bins compared and the changes of mode. All of
these also go to ``results.txt`` in the case folder.

Options
-------

The plusargs of ``tb_stream_top`` are listed below.

======================  ========  ==================================================
Plusarg                 Default   Meaning
======================  ========  ==================================================
+stim=<file>            required  stimulus
+exp_frames=<file>      required  expected frames (may hold none)
+exp_hits=<file>        required  stimulus hits, crossings and balance lines
+exp_ctrl=<file>        required  expected readbacks
+exp_errors=<file>      required  expected error blocks
+out=<dir>              required  folder for got_frames.txt, got_ctrl.txt, results.txt
+case=<name>            folder    name printed in the result line
+margin=<n>             1000      crossings run after everything expected was seen
+watchdog=<n>           4000      crossings allowed after the last stimulus edge
======================  ========  ==================================================

Frame decoder self-test
-----------------------

``tb_stream_lanes`` first decodes two frames written by hand from the frame
format (a full header, then an increment header, then fill), the same two
frames with fine time (a full header with options, then an increment header
that keeps them), and checks that an option field with a reserved bit set
and a 32nd increment header in a row are reported. It then decodes
lane words written by the model's own frame
encoder and link (``gen_stream.py --lanes``), in which every hit that is not
lost or purged is sent on time, and runs the same frame checks and
comparisons without the balance lines. ``make stream-lanes`` runs it for
every case, and for cluster_regions, reset_bx, ft_rate and ft_storm also on
copies with a planted fault (wrong BCID, a hit moved to the next crossing,
two frames swapped, a frame left out, and for the last two one bin changed),
each of which must fail. The bin fault is found by the line comparison in
ft_rate and by the bin check of the hits file in ft_storm.

After the worked example, ``tb_stream_lanes`` decodes the STREAM flag vector
of ``dv/tests/cases/flags``. Its frames carry bcid_err alone and with the other
flags, with and without tot_drop, an uncorrected BCID off its crossing and
runs of increment headers, and must match ``stream_frames.txt`` line by line.
A copy with the bcid_err bit of one full header cleared must fail on that
frame.

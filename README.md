# Electrum-ROC

Electrum-ROC is the digital readout of a 400 x 384 hybrid pixel chip with
50 x 50 um pixels, written in synthesizable SystemVerilog. It ships as two
builds that share the matrix, command, configuration, guard, encoder and link
units. The TRIG build holds every hit for a programmable trigger latency of
up to 511 crossings, matches triggers with up to 64 tags in flight and sends
compressed events on four 64b/66b lanes of one 32-bit word per crossing. The
STREAM build sends every hit, in one frame for each crossing with hits, in
the order of a 16-bit crossing count.

The TRIG data path is drawn below. Each top holds the matrix, the shared
periphery (erc_periph: reset synchronizers, time base, erc_cmd, erc_cfg,
erc_guard, erc_enc and erc_link) and the units of its own build. STREAM uses
the STREAM variant of the region (a 4-entry output buffer, no spill pool),
the continuous mode of the DC bus and an end-of-column FIFO, and replaces
erc_trig and erc_evb by erc_sort.

```
             clk_bx (40 MHz)                    clk_per (400 MHz)
 i_disc --> +----------------------+  words  +---------+  +---------+  +---------+  +----------+
            | erc_matrix           |-------->| erc_eoc |->| erc_evb |->| erc_enc |->| erc_link |--> o_lane[4]
 o_inj  <-- |  erc_core per core   |  status | per DC  |  | merge   |  | quad-   |  | blocks,  |    32 bit per
            |   erc_region x 16    |----+    +---------+  | tree    |  | tree    |  | scramble,|    crossing
            |   erc_pool           |    |                 +---------+  +---------+  | gearbox  |
            |  erc_core_bus per DC |    v                      ^                     +----------+
            +----------------------+  erc_guard ---------------|------ error blocks ----^    ^
                 ^  decisions, sweeps   |  storm and drop flags |                            |
                 |                      v                      |                            |
 i_cmd ----> erc_cmd ---------------> erc_trig ----------------+  event queue               |
                  \-----------------> erc_cfg ------------------- register readback --------+
```

## Release 1.0

Release 1.0 is the design whose VERSION register (0x00FE) reads 0x0100.
Both builds passed every top-level case, the targets of the requirements
were met on the RTL slice, the netlists of both tops played a top-level
case as their RTL did and left reset from X with every control output
known, and no known fault of the design corrupted data or hung.

This tree follows release 1.0 with the fixes of its review and fine time,
and its VERSION register reads 0x0102. Every core column has its own edge
registers and reset leaf, the periphery reset stretch synchronizes its pin,
and the BCID tables detect two flipped bits of a line, which adds the
bcid_err flag to the event trailer and the STREAM frame header. A DC foot
holds its done sequence through a matrix reset between sweeps, so the
first sweep after the reset reads its hits, and GUARD_WINDOW 0 turns the
rate guard off. After a periphery reset or a write of GUARD_WINDOW from 0
the first crossing restarts the guard windows without ending one, so it
flags no pixel stuck. Both builds pass every top-level case on this tree.

Three release conditions of the requirements are unmet:

- `make pnr` must pass for each block. It passes for the core's region
  and spill pool, the end-of-column buffer, erc_guard, erc_cmd, erc_link and
  erc_sort_bcid as the units of this tree, and for the trigger table at its
  reduced size (commit 542d897), the event builder at 8 DCs (release 1.0),
  erc_cfg and erc_sort_group (the tree before fine time) on RTL that
  differs from this tree's. No finished run routes the core's glue logic
  or the encoder, and two units of erc_sort miss setup on a path from port
  to port, each on an older tree that the results table names. Every
  layout was made by the whole flow, and the tree holds no ECO or
  metal-change script.
- Every mutant must be killed or proved equivalent. Of the 233 rows of the
  mutant table, 203 are killed, 27 proved equivalent and 2 waived, and M77
  is open.
- The full-size design must be synthesized and timed. `make synth-full`
  passes at one column of 48 core rows and at 50 columns of two rows before
  placement, but at 50 x 48 its synthesis has not run to the end.

`doc/release.rst` gives the state of every release condition, the full
results with their run times and peak memory, and the known issues.

## Features

- 2 x 2 pixel regions with 4-bit ToT and a shared 8-entry latency buffer,
  backed by a 4-entry spill pool per 8 x 8 core, both on one entry module,
  and per-column pixel configuration and readback.
- Trigger table with 64 tags, windows of 1 to 8 crossings that may overlap,
  minimum spacing and an empty flagged event for every rejected trigger.
  Sweeps by a serial key of kept crossings read a hit once in every event
  whose window holds its crossing, however far the readout lags.
- Every clk_per signal that the matrix reads is registered in clk_bx at the
  foot of each core column, from two clk_per repeater rows of equal depth,
  and the matrix reset reaches each core column through its own leaf of a
  registered clk_bx reset tree, so no distribution net spans the matrix.
  The matrix leaves reset when the leaves release, and pixel configuration
  waits until then. The DC feet grant from a credit count, and a DC reports
  a sweep done with the sequence number of the sweep it saw.
- Token readout of each double column into 16-entry end-of-column buffers
  with per-tag column limits and drain mode for storms, a pipelined merge
  tree, an event builder with hit limit and timeout, and a quad-tree core
  encoder.
- BCIDs from a 512-crossing table, right for any number of BCRs. The event
  queue, BCID table and decision history are ASAP7 register-file macros
  behind the RAM wrapper.
- STREAM: region entries freed and counted at an age of 384 crossings, the
  timestamp extended to 16 bits at the column foot, and erc_sort with a
  512-entry BCID table, an age drop at 480 crossings, a 128-slot calendar of
  linked lists in 1R1W RAM with its own free list, release 64 crossings
  after the crossing and a 16-entry insertion sorter. Late entries leave in
  flagged late frames, shared by the entries of one crossing that arrive
  together. A frame that cannot be loaded for sending within 512 crossings
  of its crossing is dropped and counted in SORT_DROP_AGE.
- Command decoder with its own distance-4 code, sync lock with hysteresis,
  CRC-protected register frames and a report of every slip of the lock. A
  held-lock report covers every sync interval in which a command acted
  beside an invalid symbol, so a slip and a slip back between two syncs are
  flagged as well.
- Global registers, the BCID table walk and the STREAM BCR state in three
  copies with a majority vote that synthesis keeps apart, and the BCID
  table RAM of each build under an extended Hamming code that corrects one
  flipped bit of a line and detects two. Corrections are counted, and a
  double error sets bcid_err on the event or frame that reads it and is
  counted in BCID_DERR.
- Fine time: a per-pixel Gray-coded TDC phase (FT_BITS, 3 in the product,
  0 builds none) stored with each hit, decoded at the end of column and sent
  after the ToT when CTRL.ft_en is set, in both builds.
- A periphery reset shorter than eight crossings is held to eight inside,
  behind a synchronizer on its pin.
- Four 64b/66b lanes with the x^58 + x^39 + 1 scrambler and a 66-to-32
  gearbox.
- Guard with hit sums, storm detection on accepted and dropped hits, hot
  and stuck pixel masking under a budget, a hits-lost flag for crossings
  with matrix drops, BCID check at sync and error blocks. In STREAM the
  storm decision of each crossing frees its entries in the regions.

The specification is in `doc/` (start at `doc/interface.rst`), the register
header for software in `sw/erc_regs.h`. The source lists are
`rtl/erc_trig.f` (top `erc_top`) and `rtl/erc_stream.f` (top
`erc_stream_top`).

## Test command

```
make -j$(nproc) ci
```

`make ci` runs `lint test elab formal mutants coverage`, and
`make lint test elab` is the quick subset. `bash .ci/run` installs what the
tests need and runs the test command. `make mutants MUTANT_SET=ci` runs
only the rows M01 to M51 of the mutant table.

The slice runs (`targets`, `slice-short`, `stream-slice`,
`stream-slice-short`), synthesis (`synth`, `synth-dcbus`, `synth-periph`,
`synth-chip`, `synth-full`, `synth-sort`), layout (`pnr`) and gate-level
runs (`gate-trig`, `gate-core`, `gate-top`, `gate-stream`) stay outside CI,
because each takes an hour or more on this machine. `make synth-region`,
`make gate-cg` and `make gate-dff` take about a minute but need the
OpenROAD flow's libraries or cell models, so they run outside CI as well,
as does `make pnr-synth`, the flow's synthesis of a layout block alone (5
to 12 minutes). Cases that fail on the design and stay in the suite are
listed in `KNOWN_FAIL` of the Makefile and print XFAIL. The list is empty.

## Measured results

The headline figure of each make target is listed below. Every figure was
measured on the RTL of this tree (commit 80c87b0) unless the row names a
commit or carries one of the marks below. `doc/release.rst` (section 2)
gives every target in full with its conditions, run time and peak memory.

| Mark | Tree |
|---|---|
| (89dbdf1) | the tree before the guard restart |
| (fine time) | the fine-time tree before its two repairs (e47901b) |
| (tree before fine time) | the tree before fine time, whose VERSION reads 0x0101 |
| (1.0) | the release 1.0 tree, whose VERSION reads 0x0100 |
| (1.0 or tree before fine time) | one of these two trees, without a record of which |
| (before 1.0) | trees before release 1.0 |

The CI targets were run by `bash .ci/run` on a clean clone of commit
4d14f9d, whose RTL, tests, checks and flow this tree keeps, with an empty
HOME, on eight cores and no other job. 219 passed and none failed in 46
minutes, with 2.6 GB in the largest process.

| Target | Headline figure |
|---|---|
| `make lint` | Verilator -Wall and slang clean on both builds |
| `make elab` | no latch, loop, undriven or multiply driven net in either build |
| `make test` | 16 unit testbenches (147 seeded runs), 57 TRIG and 38 STREAM top-level cases, start states 1 to 8 of nominal and late64, the lane and frame decoder self-tests and 113 model self-tests pass |
| `make formal` | 32 tasks, 30 proved and 2 bounded, none failed |
| `make mutants` | 233 rows, 203 killed, 27 proved equivalent, 2 waived, 1 open (M77) |
| `make coverage` | 98.9 % of lines (1,467 of 1,483), 98.2 % of branches (1,119 of 1,140), 38 of 38 cover point bins, against a gate of 90 % and every bin |
| `make targets` | 0 of 38,865 hits lost, 12.19 bits per pixel hit, 0.975 us at the 99.9th percentile, 57.8 % full-chip link load |
| `make targets FT_EN=1` | fine time on, no target: 0 of 38,875 hits lost, 15.35 bits per pixel hit, 0.925 us at the 99.9th percentile, 73.5 % full-chip link load |
| `make slice-short` | 0 of 1,676 hits lost, 12.27 bits per pixel hit, 0.875 us at the 99.9th percentile |
| `make unit-cmd` | worst relock 132 crossings at BER 1e-4 (limit 256) |
| `make stream-slice` | 198,072 hits at the rated flow, each in its own crossing's frame, none late, 80.12 % of the link |
| `make stream-slice STREAM_SLICE_FT_EN=1 STREAM_SLICE_RATE=79` | rated case passes with fine time at 79 MHz/cm2, every hit in its own frame, none late, 96.93 % of the link |
| `make stream-slice-short` | 22,967 hits at the rated flow, each in its own crossing's frame, none late |
| `make stream-load` | 82.5 % of the link for the full chip at 80 MHz/cm2 (budget 85 %) |
| `make targets FT_EN=1 SLICE_RATE=1.15` | 83.4 % full-chip link load from the one seed that ran (fine time) |
| `make synth` | core 47,734 cells, column of 48 cores 2,552,703 cells, 376,915 um2, clk_per setup +1,184.9 ps |
| `make synth-region` | region 2,333 cells, 455 flops (TRIG), 1,428 cells, 253 flops (STREAM) |
| `make synth-dcbus` | +1,553 ps (TRIG) and +1,292 ps (STREAM) over 48 core rows on the required M7 wiring (1.0) |
| `make synth-periph` | TRIG setup +347.6 ps, STREAM setup +738.1 ps, at N_DC = 200 (1.0) |
| `make synth-chip` | full TRIG chip 108,048,684 cells, 15,507,554 um2 (1.0) |
| `make synth-full` | PASS at 1 x 48 and 50 x 2 before placement, every edge into the core models within 320 ps; 50 x 48 not run to the end (tree before fine time) |
| `make synth-sort` | erc_sort 61,239 cells, +606.2 ps at `o_ready` (1.0) |
| `make pnr` | PASS for erc_guard at 8 DCs, erc_region and erc_pool, for erc_eoc (89dbdf1), erc_cmd and erc_sort_bcid (tree before fine time) and erc_link (1.0), each the same unit as in this tree, and on RTL that differs from this tree's for erc_trig at its reduced size (commit 542d897), erc_evb at 8 DCs (1.0), and erc_cfg and erc_sort_group (tree before fine time). On such older RTL erc_enc (1.0 or tree before fine time) stopped for memory in detailed routing, erc_sort_cal (1.0 and tree before fine time) and erc_sort_frame (tree before fine time) miss setup on a port-to-port path, and the whole erc_core (before 1.0) did not finish detailed routing |
| `make gate-trig` | all 12 unit-trig lines of 64 tags and 7 of 4 tags pass with the RTL's check counts, reset from X known |
| `make gate-core` | unit-dcol seeds 1 to 5 pass with the RTL's check counts, reset from X known |
| `make gate-top` | nominal equals the RTL run (430 events, 7 readbacks), reset from X known |
| `make gate-stream` | late64 equals the RTL run byte for byte (203 frames), reset from X known |
| `make gate-cg` | clock-gated bank matches an enable flop in Icarus and Verilator |
| `make gate-dff` | each flip-flop chain releases one stage a clock edge (19,950 checks each) |

## Known issues

Each known issue is listed below in short. `doc/release.rst` (section 4)
gives each in full.

- Mutant M77 (an out-of-range pool read) is open: Verilator reads entry 0
  again, so no test can see it. The TRIG fine-time rate run at 1.15 x
  stopped in the model on one seed. erc_enc loses about 71 ps of setup
  margin with fine time before placement.
- The targets run as four seeds rather than one long run, and the slice
  targets stay outside `make test`.
- At twice the rated flow the STREAM slice sends fewer hits than at the
  rated flow, with every frame late after the warm-up.
- No top-level case reaches the SORT_DROP_AGE drop, and the erc_sort
  synthesis figures predate it.
- The TRIG region is more than twice the specification's cell budget.
- Inside a unit one leaf reset flop drives every reset gate.
- Two macro write enables fail hold before placement and are left to hold
  repair in layout.
- The DC bus chain meets the crossing only with M7 wiring and repeaters
  that the chip integration must provide, and no routed column confirms it.
- The full matrix is not synthesized in one run, and the STREAM matrix is
  not counted.
- `make synth-full` passes only before placement, and the erc_core_bus
  model lacks one arc.
- `make synth-periph` leaves the matrix a black box and runs at two core
  rows.
- Earlier netlists merged the triplicated configuration registers, and
  some synthesis rows come from earlier trees.
- No SDC names the reset stretch path into the reset tree clears, and the
  summary lines of `syn/report.tcl` print the first path group.
- The guard samples about 12,400 status flops at full size.
- The glue of erc_core is routed by no finished run, and erc_trig is laid
  out to the end only at its reduced size.
- erc_enc was killed for memory in detailed routing at 9.5 GB, and
  erc_sort_cal and erc_sort_frame miss setup at WC on a combinational path
  from an input port to an output port, which needs registered outputs or
  another cut of erc_sort. The power grid of the core laid out from its
  unit abstracts partly covers the power pins of the units.
- An earlier layout report read parasitics that the timing did not use. No
  figure of it was published.
- The netlists pass in Verilator only with nonblocking flip-flop models.
- The dropped-hit count of the end-of-column marker wraps at a count that
  no sweep reaches.
- After a nibble slip, events that leave before the lock moves carry no
  cmd_slip flag, and a slip whose windows are all codewords is not
  reported.
- With the error queue full, an EVQ_OVF block is dropped and only an
  ERRQ_OVF block reports the loss.
- A periphery reset shorter than eight crossings frees the hits of up to
  seven more crossings than its pin shows.
- The periphery reset pin must be sampled high at two or more edges
  between two resets, because the reset stretch synchronizes it.
- After a periphery reset TRIG records pixel hits two crossings later than
  STREAM.
- Some double upsets of the BCID walk, three flipped bits of a table line
  and upsets of the STREAM table pipeline give a wrong BCID without a flag,
  no top-level case sets bcid_err, and the three copies of a register are
  not placed apart.
- Only the last pixel configuration request written during a matrix reset
  is sent, and one sent as the reset starts is lost.
- No test at the ports sees which end-of-column group a STREAM FIFO belongs
  to.
- A trigger testbench run much shorter than its default length can fail
  its own coverage checks.
- The erc_sort proofs run at a small sorter, and the marker counts of the
  end-of-column buffer are proved only to a bounded depth.
- The hit property is proved by parts, and the whole-core task is
  undecided.
- The region proofs assume that every crossing without a flush is decided,
  which erc_trig does not do after a flush, and no proof covers erc_trig
  with the regions.
- Events of tags being swept or sent at a periphery reset are not checked.
- The case guard_off checks that a guard window opened by a write from 0
  starts at the write only within the model's margins, so a strobe up to
  about 8 to 16 crossings late would pass, and the STREAM model assumes a
  decision lag of 32 crossings that was not measured.
- No test checks the readout time of 3 + N crossings a frame that the
  interface document gives, and the reference model estimates a sweep as
  shorter than that.
- erc_pkg is below the line coverage goal, because one function runs only
  at elaboration.
- The mutant table has changed since its draws, and `make mutants` makes
  CI much longer.
- M104 is killed only by the unit-trig seeds with delayed column reports.
- The netlist equivalence check of `make mutant-equiv` can fail (M02).
- The M84 and M169 proofs run on copies of the registers, M169 only from
  the end of the first reset, and M154 only on the specified BCIDs.
- M55 and M133 are waived, because each reads one bit past a vector.
- Several unit-test models were written with their RTL and are not
  independent.
- The Yosys check of `make elab` misses an undriven top-level output,
  which the lint finds.

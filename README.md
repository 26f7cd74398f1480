# Electrum-ROC

Electrum-ROC is the digital readout of a 400 x 384 hybrid pixel chip with
50 x 50 um pixels, written in synthesizable SystemVerilog. It ships as two
builds that share the matrix, command, configuration, guard, encoder and link
units. The TRIG build holds every hit for a programmable trigger latency of
up to 511 crossings, matches triggers with up to 64 tags in flight and sends
compressed events on four 64b/66b lanes of one 32-bit word per crossing. The
STREAM build sends every hit, in one frame for each crossing with hits, in
the order of a 16-bit crossing count.

The TRIG data path is drawn below. STREAM uses the STREAM variant of the
region (a 4-entry output buffer, no spill pool), the continuous mode of the
DC bus and an end-of-column FIFO, and replaces erc_trig and erc_evb by
erc_sort.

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

## Features

- 2 x 2 pixel regions with 4-bit ToT and a shared 8-entry latency buffer,
  backed by a 4-entry spill pool per 8 x 8 core, on one entry module.
- Trigger table with 64 tags, windows of 1 to 8 crossings that may overlap,
  minimum spacing, and an empty flagged event for every rejected trigger.
- Sweeps by a serial key of kept crossings, so a hit is read once in every
  event whose window holds its crossing, however far the readout lags.
- Every clk_per signal that the matrix reads is registered in clk_bx at the
  matrix edge. The DC feet grant from a credit count, and a DC reports a sweep
  done with the sequence number of the sweep it saw.
- Token readout of each double column into 16-entry end-of-column buffers,
  with per-tag column limits and drain mode for storms.
- Pipelined merge tree, event builder with hit limit and timeout, and a
  quad-tree core encoder.
- BCIDs from a 512-crossing table, right for any number of BCRs.
- Event queue, BCID table and decision history on ASAP7 register-file macros
  behind the RAM wrapper.
- STREAM: region entries freed and counted at an age of 384 crossings, the
  timestamp extended to 16 bits at the column foot, and erc_sort with a
  512-entry BCID table, an age drop at 480 crossings, a 128-slot calendar of
  linked lists in 1R1W RAM with its own free list, release 64 crossings after
  the crossing, a 16-entry insertion sorter and flagged late frames.
- Command decoder with its own distance-4 code, sync lock with hysteresis and
  CRC-protected register frames.
- Triplicated global registers, per-column pixel configuration and readback.
- Four 64b/66b lanes with the x^58 + x^39 + 1 scrambler and a 66-to-32
  gearbox.
- Guard with hit sums, storm detection on accepted and dropped hits, hot and
  stuck pixel masking under a budget, a hits-lost flag for crossings with
  matrix drops, BCID check at sync and error blocks. In STREAM the storm
  decision of each crossing frees its entries in the regions.

The specification is in `doc/` (start at `doc/interface.rst`), the register
header for software in `sw/erc_regs.h`. The source lists are
`rtl/erc_trig.f` (top `erc_top`) and `rtl/erc_stream.f` (top
`erc_stream_top`).

## Test command

```
make -j$(nproc) ci
```

`make ci` runs `lint test elab formal mutants`, and `make lint test elab` is
the quick subset. `bash .ci/run` installs what the tests need and runs the
test command. `make synth`, `make targets`, `make slice-short` and
`make coverage` run outside CI.

## Measured results

Every figure below was measured by the make target named.

| Target | Measured |
|---|---|
| `make lint` | Verilator -Wall and slang clean on both builds (one waiver file, each waiver with its reason) |
| `make elab` | Yosys with read_slang, one core column of two core rows, each build: no latch, loop, undriven or multiply driven net |
| `make test` | 12 unit testbenches (97 seeded runs), 22 TRIG top-level cases and 12 STREAM top-level cases against the reference model through the ports, the lane and frame decoder self-tests and the reference-model unit tests, all passing |
| `make formal` | 16 SymbiYosys tasks pass: 12 unbounded proofs, three bounded checks (end-of-column buffer and credit at depth 28, erc_sort time order and entry count at 15 cycles) and one cover run |
| `make mutants` | 43 live rows (31 TRIG and shared, 12 of erc_sort): 40 killed, 3 proved equivalent by k-induction (M23, M40, M42, run by `make mutant-equiv`), none waived or open. 8 rows left the table by its rule, with their reasons in `dv/mutants/removed.tsv` |
| `make stream-load` | 82.5 % of the link for the full chip at 80 MHz/cm2, on the reference model (budget 85 %) |
| `make targets` | 12.16 encoded bits per pixel hit on the 48-column slice on the reference model (target 14). The three targets are not yet measured on the RTL (known issues) |
| `make unit-cmd` | worst relock 134 crossings over three runs of 100,000 symbols at BER 1e-4 with bursts and slips (limit 256) |
| `make coverage` | 97.8 % of lines and 96.8 % of branches, 28 of 35 cover point bins, from an earlier tree of this session (known issues) |
| `make synth` | ASAP7, one full core column, hierarchy kept (the core, the DC bus slice and the end-of-column buffer synthesized once each), entry banks behind ICG cells, before placement with ideal clocks, see the table below |
| `make synth-periph` | ASAP7, the periphery of each build at N_DC = 200 and 64 tags with the matrix as a black box, see the table below |

The synthesis figures below are from this tree. All are before placement,
with ideal clocks and data pins only, setup at the slow corner (WC) and hold
at the fast corner (BC), at clk_per 2.5 ns and clk_bx 25 ns. `make synth`
(SYNTH_CCOL=1, SYNTH_CROW=48) times erc_core alone and the rest of the column
with the core as a black box, because timing the whole column does not fit
in memory. Run times were taken while the machine ran several other jobs.

| Item | Figure | Target, run time, peak memory |
|---|---|---|
| Worst setup slack within clk_per, core column | +1,295 ps (the encoder's packer) | `make synth`, 35 min, 1.3 GB in synthesis and 0.8 GB in timing |
| Worst hold slack, core column | -2.3 ps at BC (clk_per, decision history macro write enable straight from a flop, left to hold repair in layout), +30.8 ps (clk_bx) | `make synth` |
| Core alone, clk_bx | setup +23,361 ps at WC, hold +47.9 ps at BC | `make synth` |
| clk_per to clk_bx paths, core column | 270, each from one flop to one flop: 74 with no cell between, 178 with only the capture flop's reset gate, 18 through the load mux of the matrix timestamp, worst slack +2,330 ps | `make synth` |
| clk_bx to clk_per paths, core column | 506, each from one flop into one flop: 301 with no cell between, the rest through a buffer or the capture flop's own enable and reset gates, worst slack +2,306 ps. The matrix reset crossing has +2,339 ps | `make synth` |
| Region | 2,383 to 2,613 cells, 792 ICG cells per core | `make synth` |
| Spill pool | 5,104 cells per core | `make synth` |
| Core | 47,507 cells | `make synth` |
| DC bus slice | 245 cells | `make synth` |
| End-of-column buffer | 6,028 cells | `make synth` |
| Trigger table | 42,489 cells, with the event queue, the BCID table and the decision history on three 128 x 64 register files | `make synth` |
| Column of 48 cores with the periphery | 2,497,025 cells, 344,435 um2 | `make synth` |
| STREAM periphery at N_DC = 200, matrix a black box | 1,199,689 cells, 174,370 um2, of which the 200 end-of-column FIFOs are 965,200 cells, erc_guard 114,674 and erc_sort 68,117 | `make synth-periph BUILD_KIND=stream`, 75 min in synthesis (most of it Yosys FSM extraction on the round-robin pointer of erc_sort), 1.4 GB; timing 12 min, 4.2 GB |
| STREAM setup within clk_per | -1,093 ps on the fan-out of the synchronized periphery reset, which is unbuffered before placement (known issues). Every path from another flop meets, worst +783 ps (the encoder's ready into the calendar head read of erc_sort) | `make synth-periph BUILD_KIND=stream` |
| STREAM hold at BC | -2.3 ps (clk_per, BCID table macro write enable of erc_sort straight from a flop, as in TRIG left to hold repair in layout), +30.8 ps (clk_bx, reset synchronizer) | `make synth-periph BUILD_KIND=stream` |
| STREAM crossings | clk_per to clk_bx 147 paths, 129 through only the capture flop's reset gate and 18 through the load mux of the matrix timestamp, worst +2,330 ps. clk_bx to clk_per 15 paths, each into one flop through its own enable and reset gates, worst +2,306 ps | `make synth-periph BUILD_KIND=stream` |
| TRIG periphery at N_DC = 200, matrix a black box | 1,680,931 cells, 244,758 um2, of which the 200 end-of-column buffers are 1,205,600 cells, the merge tree 258,749, erc_guard 112,960 and erc_trig 45,482 | `make synth-periph BUILD_KIND=trig`, 54 min in synthesis, 1.5 GB; timing 14 min, 5.8 GB |
| TRIG setup within clk_per | -4,676 ps on the fan-out of the synchronized periphery reset (known issues). From every other flop -205 ps, the sweep start of erc_trig (`u_sweep.start_r`) into all 200 end-of-column buffers | `make synth-periph BUILD_KIND=trig` |
| TRIG hold at BC | -2.3 ps (clk_per, decision history macro write enable, as in the core column), +30.8 ps (clk_bx, reset synchronizer) | `make synth-periph BUILD_KIND=trig` |
| TRIG crossings | clk_per to clk_bx 147 paths, 131 through only the capture flop's reset gate and 16 through the load mux of the matrix timestamp, worst +2,322 ps. clk_bx to clk_per 15 paths, each into one flop through its own enable and reset gates, worst +2,306 ps | `make synth-periph BUILD_KIND=trig` |
| Full TRIG chip | 119,769,631 cells, 16,538,558 um2: the matrix as 50 times one core column (118,088,700 cells, 16,293,800 um2) and the TRIG periphery | `make synth-chip` |

## Known issues

- The three targets are not measured on the RTL. `make targets` and
  `make slice-short` simulate the 48-column slice (4,608 regions), and the
  Verilator build of that slice did not leave its front end in either of two
  attempts on this machine (69 and more than 19 processor minutes, the first
  with every core its own module). The best figures are 12.16 bits per pixel
  hit on the reference model, and 0.6 us at the 99.9th percentile of
  trigger-to-lane latency on the 2 x 2 test matrix (`make top-nominal`). The
  inefficiency has no RTL figure.
- The region is 2,383 to 2,613 cells and the spill pool 5,104 cells per core
  on ASAP7 with the entry banks behind ICG cells, about 2.6 times the area
  budget of about 900 cells per region, so one core column is 2.5 million
  cells.
- The full matrix is not synthesized in one run. At N_CCOL=50 the front end
  does not fit this machine, and at one core column the timing of the whole
  netlist did not either, so `make synth` times erc_core alone and leaves it
  a black box in the timing of the column. The core's port paths (from the
  matrix edge registers and into the bus slices, all in clk_bx) are timed by
  neither run. `make synth-chip` counts the full chip as 50 times the
  one-column matrix plus the TRIG periphery, so any matrix logic that does
  not grow with the columns is counted 50 times. The STREAM matrix has not
  been synthesized. `make pnr` is not run.
- `make synth-periph` leaves the matrix a black box, so the crossings between
  the DC feet and the periphery are timed only at one core column by
  `make synth`. It runs at N_CROW=2, because the core rows only widen the
  pixel ports of the black box, and at 48 rows the front end passed 13 GB
  against 2.7 GB at two rows. The STREAM figures come from a run that kept
  every module, made before the target set ERC_KEEP_SIZE, so a run of the
  target as it stands can differ slightly.
- The decision history macro's write enable (TRIG) and the BCID table
  macro's write enable of erc_sort (STREAM) fail hold by 2.3 ps at the fast
  corner before placement, each driven straight from a flop. They are left
  to hold repair in layout.
- The synchronized periphery reset reaches every clk_per flop of the
  periphery through one gate. Before placement that net is unbuffered, and
  at N_DC = 200 it fails setup by 1,093 ps in the STREAM periphery and by
  4,676 ps in the TRIG periphery. No RTL
  change was tried. A registered reset tree per unit would move the end of
  the periphery reset by a cycle and needs the reset tests rerun.
- erc_sort at N_DC = 200 meets 2.5 ns on every path that does not start at
  a reset synchronizer, with +783 ps on the worst, so none of the four paths
  its designer expected to be long fails before placement. Yosys takes its
  round-robin pointer (`rr_last_r`) for a state machine, and the extraction
  takes most of the 75 minutes of STREAM periphery synthesis.
- In the TRIG periphery at N_DC = 200 the sweep start flop of erc_trig
  drives all 200 end-of-column buffers and fails setup by 205 ps at the slow
  corner before placement. It was not fixed, because a registered copy per
  group of buffers adds a cycle to the sweep and needs its tests rerun. The
  first TRIG periphery run, with every module kept, mapped about a thousand
  merge tree modules one by one and was stopped. A STREAM run with
  ERC_KEEP_SIZE was stopped for lack of time.
- The erc_sort order proof is bounded at 15 cycles on a small sorter. The
  end-of-column buffer proofs are bounded at depth 28. The decision-count
  proof runs at four tags, and the eight-tag list at 64 tags is shown only in
  simulation.
- Under sustained output backpressure most STREAM entries become late, and
  each late entry costs three output items. A frame loaded 512 or more
  crossings after its crossing reads the flags of a later crossing, which
  only a link held back for hundreds of crossings can cause.
- The STREAM link load at the rated rate is measured on the reference model
  only. The RTL rate case runs on 2 x 4 cores, where it uses 0.3 % of the
  link.
- The STREAM periphery reset outcome of `doc/interface.rst` holds for resets
  of 8 or more crossings, and shorter ones were not simulated. erc_guard_dec
  has no unit test of its own.
- No top-level case produces the EVQ_OVF, ERRQ_OVF or BUDGET error blocks,
  and these are 7 of the 35 cover point bins missed. The coverage figures
  come from a tree on which the region and double-column testbenches did not
  build, and coverage is not yet part of `make ci`.
- Unit-test models of the command decoder, configuration, region,
  end-of-column buffer, sorter and the STREAM encoder decoder were written
  with their RTL, so they are not independent. The top-level models and
  testbenches are.
- Between a nibble slip and the move of the lock, at most one sync interval,
  a misaligned window that happens to be a codeword acts as a command.
- The guard samples about 62 bits of status per DC into flops, about 12,400
  flops at full size.
- The Yosys check of `make elab` does not find an undriven top-level output.
  The Verilator lint of `make lint` does.
- Mutant M08 left the table because its line moved into `rtl/erc_eoc_trig.sv`
  with a renamed signal. The same fault on the moved line, applied to a copy
  by hand and not by the mutant script, is killed by the fill run of
  `unit-eoc` (seed 5). The M23 equivalence proof covers the TRIG build of
  erc_enc only.

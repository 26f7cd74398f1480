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
| `make mutants` | 170 live rows over the 50 files of both builds that hold logic (90 on control lines, 80 on data lines). On this tree `scripts/mutants_run.sh`, the script of `make mutants`, ran 82 rows with at most three at a time: 74 killed, and of the 8 survivors M40, M42, M95, M143 and M151 are proved equivalent, M55 and M133 are waived, and M154 is open. `make mutant-equiv` proves 8 rows equivalent (k-induction for M19, M23, M26, M40, M42, M143 and M151, an unchanged netlist for M95) in 15 minutes at 0.7 GB peak. 85 rows have neither a run nor a proof (known issues) |
| `make stream-load` | 82.5 % of the link for the full chip at 80 MHz/cm2, on the reference model (budget 85 %) |
| `make targets` | 12.16 encoded bits per pixel hit on the 48-column slice on the reference model (target 14). The three targets are not yet measured on the RTL (known issues) |
| `make unit-cmd` | worst relock 134 crossings over three runs of 100,000 symbols at BER 1e-4 with bursts and slips (limit 256) |
| `make coverage` | 97.8 % of lines and 96.8 % of branches, 28 of 35 cover point bins, from an earlier tree of this session (known issues) |
| `make synth` | ASAP7, one full core column, hierarchy kept (the core, the DC bus slice and the end-of-column buffer synthesized once each), before placement with ideal clocks, see the table below |

The synthesis figures, from `make synth` (SYNTH_CCOL=1, SYNTH_CROW=48), are
given below. They were taken before two fixes of this tree (the periphery's own copy of
the matrix timestamp, and the pixel configuration readback joined into one
register at the matrix root) and have not been re-run since.

| Item | Figure |
|---|---|
| Worst setup slack, clk_per at 400 MHz, slow corner | -3,507 ps on the matrix timestamp crossing (now taken from its own copy, not re-timed), +1,295 ps on paths within clk_per (the encoder's packer) |
| Worst setup slack, clk_bx at 40 MHz, slow corner | +2,342 ps (a clk_per to clk_bx crossing) |
| Worst hold slack, slow corner | +47 ps (clk_per, decision history macro write enable), +67 ps (clk_bx) |
| Worst hold slack, fast corner | -2.3 ps (clk_per, decision history macro write enable straight from a flop, left to hold repair in layout), +31 ps (clk_bx) |
| clk_per to clk_bx paths | 261, each from one flop to one flop: 74 with no cell between, 187 with only the capture flop's reset gate |
| clk_bx to clk_per paths | 506, each into one flop through its enable and reset gates, except the configuration readback, which passed through seven cells (now one root register, not re-timed) |
| Region | 2,907 to 3,015 cells (budget about 900) |
| Spill pool | 5,877 cells per core |
| Core | 55,534 cells |
| DC bus slice | 245 cells |
| End-of-column buffer | 6,028 cells |
| Trigger table | 42,332 cells, with the event queue, the BCID table and the decision history on three 128 x 64 register files |
| Column of 48 cores with the periphery | 2,882,622 cells, 370,837 um2 |

## Known issues

- The three targets are not measured on the RTL. `make targets` and
  `make slice-short` simulate the 48-column slice (4,608 regions), and the
  Verilator build of that slice did not leave its front end in either of two
  attempts on this machine (69 and more than 19 processor minutes, the first
  with every core its own module). The best figures are 12.16 bits per pixel
  hit on the reference model, and 0.6 us at the 99.9th percentile of
  trigger-to-lane latency on the 2 x 2 test matrix (`make top-nominal`). The
  inefficiency has no RTL figure.
- The region is about 3,000 cells and the spill pool 5,877 cells per core on
  ASAP7, about three times the area budget, so one core column is 2.9
  million cells. The shared entry module made the pool 14 % smaller and left
  the region as it was. `make synth` does not define `ERC_ASAP7_CG`, so the
  entry storage is synthesized as enable flops instead of the clock-gated
  banks the design intends, which a standalone Yosys run puts at about 19 %
  of the region.
- `make synth` of the full matrix (SYNTH_CCOL=50) does not fit this machine.
  The front end took 1.0 GB at one core column and 6.0 GB at six, and the
  full-width run was stopped at 9.4 GB in the front end. One core column is
  the largest size synthesized and timed. The STREAM build has not been
  synthesized. `make pnr` is not run.
- Before placement the matrix reset crossing into clk_per (`o_mat_rst` of
  erc_tbase) failed setup by 97 ps at the slow corner, and the decision
  history macro's write enable fails hold by 2.3 ps at the fast corner.
- erc_sort has not been synthesized. Paths its designer expects to be long
  are the arrival classification into `o_ready`, the list walk from the RAM
  read data to the next read address, the round-robin pick over every
  end-of-column FIFO and the matrix-reset update of all 512 crossing flags.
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
- `make mutants` was not run whole on this tree. With up to three rows at a
  time on the shared machine (load 20 to 33 on 8 cores) a row took from 27 s
  (`unit-eoc`) to 2,066 s (`stream-storm`), and the front end of a
  double-column, top or STREAM simulator alone took more than 20 minutes, so
  85 of the 170 rows have neither a run nor a proof yet. Their whole run was
  not measured against the 120-minute CI budget on 8 free cores. From the row
  times it would take about eight hours on this machine as loaded.
- M154 is open. It sets the second-stage valid bit of the erc_sort BCID
  lookup out of reset and survived `unit-sort`. It was found at the end of
  the session, and neither a test nor a proof has been written for it.
- M55 and M133 are waived. Each lets a loop read one bit past the end of a
  vector. The read is X in the language, Verilator's two-state model showed
  nothing from it in any run of the unit test, and no proof can call the
  mutant equivalent.
- The M23 equivalence proof covers the TRIG build of erc_enc only. The
  netlist check of `scripts/mutants_netlist.sh` shows equivalence only when
  the netlist is unchanged. M79 and M81 change tie-offs that, by reading the
  code, no build uses, but their netlists came out reordered, so they need a
  proof if they survive their tests.
- Rows on files that are being reworked elsewhere (erc_sort, the tops,
  erc_cmd, erc_trig and erc_guard_err) may report `LINE-GONE` after those
  changes are merged. Each such row names its file, line and reason in the
  run summary, and it leaves the table only if its line is truly gone.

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
  the crossing, a 16-entry insertion sorter and flagged late frames, in
  which late entries of one crossing that arrive together share a frame.
- Command decoder with its own distance-4 code, sync lock with hysteresis,
  CRC-protected register frames and a report of every slip of the lock.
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

`make ci` runs `lint test elab formal mutants coverage`, and
`make lint test elab` is the quick subset. `bash .ci/run` installs what the
tests need and runs the test command. In CI `make mutants` runs the rows
M01 to M51 of the mutant table, and `make mutants MUTANT_SET=all` runs every
row, which takes several hours on eight cores. `make synth`,
`make synth-dcbus`, `make synth-periph`, `make synth-chip`, `make synth-sort`, `make pnr`,
`make gate-trig`, `make gate-core`, `make targets`, `make slice-short`,
`make stream-slice` and `make stream-slice-short` run outside CI, because
each takes an hour or more on this machine. `make synth-region` and
`make gate-cg` take about a minute but need the OpenROAD flow's libraries or
cell models, so they run outside CI as well. Cases that fail on the design and
stay in the suite are listed in `KNOWN_FAIL` of the Makefile and print XFAIL
(the list is empty).

## Measured results

Every figure below was measured by the make target named.

| Target | Measured |
|---|---|
| `make lint` | Verilator -Wall and slang clean on both builds (one waiver file, each waiver with its reason) |
| `make elab` | Yosys with read_slang, one core column of two core rows, each build: no latch, loop, undriven or multiply driven net |
| `make test` | 14 unit testbenches (113 seeded runs, the core hit checks among them), 31 TRIG and 18 STREAM top-level cases against the reference model through the ports, the lane and frame decoder self-tests and the reference-model unit tests, all passing |
| `make formal` | 27 SymbiYosys tasks, none failed: 25 proved (23 unbounded proofs, seven of them on erc_sort with time order and entry count, and the end-of-column marker order and overflow by k-induction, and two cover runs with every cover reached) and 2 bounded (end-of-column marker counts with buffers of 4 and 2 at depth 28). The hit property at one core and four tags is proved by parts: `make formal-region_contract` (port rules of one region with free neighbours) and `make formal-core_split` (one concrete region among 15 free ones, with the pool, bus slices and count sums), both by 1-induction, and `make formal-core_split_reach` reaches all 10 covers. All three run in `make formal`. The whole-core task `make formal-core_hits` is undecided and runs outside `make formal`. Table with times in `doc/test_plan.rst` |
| `make mutants` | CI runs the 47 live rows M01 to M51 of the 169-row table: 42 killed and 5 survivors proved equivalent (M19, M23, M26, M40, M42), none waived or open, in 879 s on 8 cores shared with the rest of `make ci`. Over the whole table 142 rows are killed, 18 proved equivalent, 2 waived, 5 open (M69, M81, M84, M95, M104) and 2 have no result yet (M70, M71) (`doc/test_plan.rst`, known issues) |
| `make mutant-equiv` | 18 rows proved equivalent: M19, M23, M26, M40, M42, M123, M124, M143 and M151 by k-induction, M53 by k-induction on a region of each build and the TRIG spill pool behind their broadcast registers, M169 by k-induction on a 4-place STREAM end-of-column FIFO behind the foot credit, M154 by k-induction on every BCID that the specification defines, M109 and M165 by k-induction with the register of the design beside the mutant copy, M164 by k-induction on erc_sort_frame, M79, M105 and M172 by the Yosys equivalence check of the builds cut at every register (`scripts/mutants_netlist.sh`). M81 and M95, which the earlier comparison of netlist items showed unchanged, are listed open until that check decides them. Not run whole (known issues) |
| `make coverage` | 99.4 % of lines (1,259 of 1,267) and 98.3 % of branches (1,053 of 1,071) over every unit and top-level run of both builds, and 37 of 37 cover point bins. One file is below 90 %: erc_stream_top (its end-of-column FIFO overflow count, which the foot credit should make unreachable, `doc/test_plan.rst`). The checker arms of four assertions in erc_core and erc_pool are excluded, each with its reason |
| `make stream-load` | 82.5 % of the link for the full chip at 80 MHz/cm2, on the reference model (budget 85 %) |
| `make targets` | the RTL slice, 48 x 384 pixels, 3 GHz/cm2, cluster size 4, 1 MHz Poisson triggers, latency 500, 64 tags, over 50,000 measured crossings (seeds 1 to 4 of 12,500 side by side, each after 1,500 crossings of warm-up): every event, readback and counter as the model, 0 of 38,865 hits in measured triggered windows lost (target 0.1 %, no loss of any cause), 9 of 1,909,425 pixel hits dropped by the matrix over the whole runs (0.0005 %, DROP_FULL), 12.19 encoded bits per pixel hit (target 14), 0.975 us at the 99.9th percentile over 1,146 events (target 25 us). The same figures came out of the earlier slice build with Verilator's own library wrapper on two threads (42 to 43 min a seed, 48 min in all) and of the slice with the core stand-in on one thread (12 min and 0.03 GB a seed, 27.6 crossings per CPU second, 15 min in all). On the reference model 12.16 bits per pixel hit |
| `make slice-short` | the RTL slice, 48 x 384 pixels, 3 GHz/cm2, 1 MHz triggers, latency 500, over 2,000 crossings: every event and readback as the model, 0 of 1,676 hits in triggered windows lost, 12.27 bits per pixel hit (target 14), 0.875 us at the 99.9th percentile (target 25 us), 5.4 min of simulation on the stand-in (21.2 min on the earlier build). Too short to stand for the targets |
| `make stream-slice-short` | STREAM RTL, 48 x 384 pixels, 3,000 crossings at the full chip's hit flow at 80 MHz/cm2: every one of 22,967 hits sent in its own crossing's frame, 2,553 frames in order, none late, 78.9 % of the link over the 3,107 crossings from the first frame to the last (81.7 % over the 3,000 crossings of traffic), 2.415 pixel hits per 32-bit link word. Twice that flow: each of 45,597 hits sent once or counted once (14,448 sent, DROP_ALIAS 28,365, DROP_FULL 129, SORT_DROP_AGE 1,510 entries), frames not flagged late in order, no hang, 97.0 % of the link, 1.090 pixel hits per link word, 5,481 of 5,909 frames late. Both taken before the late buffer of erc_sort |
| `make stream-slice` | STREAM RTL, 48 x 384 pixels, with the late buffer of erc_sort, seeds 1 to 4 of each case with 5,000 measured crossings after 1,500 of warm-up. At the full chip's hit flow (80 MHz/cm2): every one of 198,072 hits sent in its own crossing's frame, 22,141 frames in order, none late, no counter moved, 80.10 % of the link and 2.410 pixel hits per 32-bit link word. At twice that flow: each of 396,868 hits sent once or counted once (105,579 sent, DROP_ALIAS 266,301, DROP_FULL 1,525, SORT_DROP_AGE 13,049 entries), frames not flagged late in order, no hang, 98.41 % of the link, 0.985 pixel hits per link word, and every frame of the measured crossings late (known issues). 14 to 27 min and 0.04 GB a seed |
| `make unit-cmd` | worst relock 134 crossings over three runs of 100,000 symbols at BER 1e-4 with bursts and slips (limit 256) |
| `make synth` | ASAP7, one full core column, hierarchy kept (the core, the DC bus slice and the end-of-column buffer synthesized once each), entry banks behind ICG cells, before placement with ideal clocks, see the table below |
| `make synth-dcbus` | Passes on the wiring the column requires of the chip integration (M7, BUFx12f_ASAP7_75t_R every 200 um). The DC bus chain of a column of 48 core rows meets the 25 ns crossing at WC with +1,553 ps in TRIG and +1,292 ps in STREAM (`DCBUS_BUILD=stream`). On M5 the TRIG chain misses it (known issues). See the table below and the readout document, section 2.5 |
| `make synth-periph` | ASAP7, the periphery of each build at N_DC = 200 and 64 tags with the matrix as a black box, see the table below |
| `make pnr` | Not passed. The trigger table (erc_trig, flat, 200 DCs, three 128 x 64 register files, clk_per at 400 MHz) was stopped in global routing and the core (erc_core, clk_bx at 40 MHz) in detailed routing, see the layout table below |
| `make gate-trig` | The erc_trig netlist under the unit-trig testbench: seeds 1, 2, 3, 7, 9, 12 and 32 and the 1,000-crossing run of the 64-tag lines pass (14 to 40 min a seed on the loaded machine, 13 MB), and seeds 31 and 43 pass on this tree's netlist (138,888 and 122,910 checks, the counts of RTL runs of those seeds in other builds on this machine, 26 and 25 min, 12 MB). All six 4-tag seeds pass (2.4 min at most, 6 MB). Each passing run made as many checks as on the RTL. From X in Icarus every control output is known after reset |
| `make gate-core` | From X in Icarus every control output of the erc_core netlist is known after reset (65 s, 0.18 GB), and again on the netlist after the region reductions (8 min, 0.5 GB). The double-column test on this tree's core netlist (41,437 cells) fails seeds 1 to 5 at cycle 11 (7 s to 12 s a seed, 42 MB): with the testbench clocks now right, each status of crossing 5 counts fewer accepted hits than on the RTL (known issues) |
| `make gate-cg` | The clock-gated bank with the ASAP7 ICG cell model matches an enable flop in Icarus and in Verilator, for three pairings of clk_per and clk_bx over 2,000 cycles (26 s, 0.31 GB) |

The synthesis figures below are from this tree, except the STREAM periphery
rows, which come from the tree before the periphery reset tree and the sweep
copies and have not been rerun (known issues). All are before placement,
with ideal clocks and data pins only, setup at the slow corner (WC) and hold
at the fast corner (BC), at clk_per 2.5 ns and clk_bx 25 ns. `make synth`
(SYNTH_CCOL=1, SYNTH_CROW=48) times erc_core alone and the rest of the column
with the core as a black box, because timing the whole column does not fit
in memory. Run times were taken while the machine ran several other jobs.

| Item | Figure | Target, run time, peak memory |
|---|---|---|
| Worst setup slack within clk_per, core column | +1,295 ps (the encoder's packer) | `make synth`, 25 min, 1.3 GB in synthesis and 0.8 GB in timing |
| Worst hold slack, core column | -2.3 ps at BC (clk_per, decision history macro write enable straight from a flop, left to hold repair in layout), +30.8 ps (clk_bx) | `make synth` |
| Core alone, clk_bx | setup +23,146 ps at WC, hold +48.9 ps at BC (the slice count sum into `o_st`) | `make synth` |
| clk_per to clk_bx paths, core column | 270, each from one flop to one flop: 74 with no cell between, 178 with only the capture flop's reset gate, 18 through the load mux of the matrix timestamp, worst slack +2,330 ps | `make synth` |
| clk_bx to clk_per paths, core column | 506, each from one flop into one flop: 301 with no cell between, the rest through a buffer or the capture flop's own enable and reset gates, worst slack +2,306 ps. The matrix reset crossing has +2,339 ps | `make synth` |
| DC bus chain, TRIG column of 48 core rows, the required wiring (M7, BUFx12f every 200 um) | slack +1,553 ps at WC against 25 ns: 23,439 ps from `bcast_r` into core row 0, its request up the request line, the take of row 47 and down the bus to the foot, 48 hops up at 226 ps and 48 down at 259 ps a hop, the worst hop 740 ps (the core's arc from `i_bcast` to `o_req` and the take of the slice). The grant of row 47 has +13,381 ps and the broadcast to row 47 +12,615 ps | `make synth-dcbus`, 114 s with every netlist already made, of which 43 s and 0.85 GB for the timing |
| DC bus chain, STREAM column of 48 core rows, the required wiring | slack +1,292 ps (23,699 ps): from `bcast_r` into core row 0, its request up the request lines, the take of row 47 and down the bus to the foot, 48 hops up at 229 ps and 48 down at 261 ps a hop, the worst hops 708 ps up and 533 ps down. The grant of row 0, after the top of the request lines has come back down, has +4,702 ps and the broadcast to row 47 +12,842 ps | `make synth-dcbus DCBUS_BUILD=stream`, 6.0 min and 1.15 GB with the STREAM core (1.7 min), slice and column (3.6 min, 0.34 GB) synthesized side by side, of which 78 s and 1.1 GB for the timing |
| DC bus chain, TRIG, M5 wires, BUFx12f every 200 um (does not meet the requirement) | slack -5,700 ps (30,690 ps), 295 ps a hop up and 341 ps down | `make synth-dcbus DCBUS_LAYER=M5`, FAIL on negative slack, 141 s with every netlist already made, of which 61 s and 0.85 GB for the timing |
| DC bus chain, TRIG, M5 wires, BUFx4 every 200 um (does not meet the requirement) | slack -16,389 ps (41,368 ps), 431 ps a hop up and 427 ps down, the worst hop 950 ps. The grant of row 47 has +3,585 ps and the broadcast to row 47 +357 ps | `make synth-dcbus DCBUS_LAYER=M5 DCBUS_REPEATER=BUFx4_ASAP7_75t_R`, FAIL on negative slack, 188 s with every netlist already made, of which 70 s and 0.85 GB for the timing |
| Region | 2,069 to 2,719 cells (each of the 16 regions of the core is mapped on its own), 792 ICG cells per core | `make synth` |
| Region alone, by function | TRIG 2,091 cells (346 flops, 48 ICG cells), STREAM 1,215 cells (192 flops, 24 ICG cells), mapped as one module. Table by function in `doc/region.rst` | `make synth-region`, 1 min, 0.2 GB |
| Spill pool | 5,368 cells per core | `make synth` |
| Core | 42,621 cells | `make synth` |
| DC bus slice | 245 cells | `make synth` |
| End-of-column buffer | 6,028 cells | `make synth` |
| Trigger table | 42,489 cells, with the event queue, the BCID table and the decision history on three 128 x 64 register files | `make synth` |
| Column of 48 cores with the periphery | 2,263,193 cells, 323,922 um2 | `make synth` |
| STREAM periphery at N_DC = 200, matrix a black box | 1,198,453 cells, 173,990 um2, of which the 200 end-of-column FIFOs are 965,200 cells, erc_guard 112,773 and erc_sort 68,551 | `make synth-periph BUILD_KIND=stream`, 84 min in all with timing, 4.2 GB peak in timing |
| STREAM setup within clk_per | +690.7 ps from every flop, the reset tree included (formerly -1,093 ps on the single reset net). The worst path runs from the encoder into the read data flops of an end-of-column FIFO | `make synth-periph BUILD_KIND=stream` |
| STREAM hold at BC | -2.3 ps (clk_per, BCID table macro write enable of erc_sort straight from a flop, as in TRIG left to the flow's hold repair), +30.8 ps (clk_bx, reset synchronizer) | `make synth-periph BUILD_KIND=stream` |
| STREAM crossings | clk_per to clk_bx 147 paths, 131 through one cell and 16 through more, worst +2,321.8 ps. clk_bx to clk_per 15 paths, each into one flop, 11 through one cell and 4 through more, worst +2,305.7 ps | `make synth-periph BUILD_KIND=stream` |
| TRIG periphery at N_DC = 200, matrix a black box | 1,681,932 cells, 244,988 um2, of which the 200 end-of-column buffers are 1,205,600 cells, the merge tree 258,968, erc_guard 111,694 and erc_trig 45,521 | `make synth-periph BUILD_KIND=trig`, 66 min in synthesis, 1.5 GB; timing 20 min, 5.9 GB |
| TRIG setup within clk_per | +347.6 ps from every flop, the reset tree included. The worst path runs from a configuration register of erc_cfg into the buffer flops of all 200 end-of-column buffers. The reset tree (formerly -4,676 ps) and the sweep start (formerly -205 ps) are no longer among the worst ten endpoints and are not reported on their own | `make synth-periph BUILD_KIND=trig` |
| TRIG hold at BC | -2.3 ps (clk_per, decision history macro write enable of erc_trig, driven straight from the `o_xflags` flop of erc_guard, as in the core column), +30.8 ps (clk_bx, reset synchronizer). The figure is before placement and is left to the flow's hold repair | `make synth-periph BUILD_KIND=trig` |
| TRIG crossings | clk_per to clk_bx 147 paths, 131 through only the capture flop's reset gate and 16 through more than one cell, worst +2,321.8 ps. clk_bx to clk_per 15 paths, each into one flop, 11 through one cell and 4 through more, worst +2,305.7 ps | `make synth-periph BUILD_KIND=trig` |
| Full TRIG chip | 108,044,232 cells, 15,506,938 um2: the matrix as 50 times one core column (106,362,300 cells, 15,261,950 um2) and the TRIG periphery with its reset tree (1,681,932 cells, 244,988 um2). Before the region reductions it was 119,769,631 cells and 16,538,558 um2 | `make synth-chip`, from the cell counts of the `make synth` and `make synth-periph BUILD_KIND=trig` runs above |
| erc_sort alone at N_DC = 200 | 59,602 cells, 10,002 um2. Setup +1,006 ps between flops and +584 ps at `o_ready` (the round-robin pick), hold -2.3 ps at BC (the BCID table macro write enable) | `make synth-sort`, 17 min in synthesis, 0.65 GB |

### Layout

`make pnr` lays out one block with the stock OpenROAD flow from
`syn/pnr.mk` and `syn/pnr.sdc`, and `syn/pnr_report.tcl` reads the result
into a table. Each block is laid out flat. Each input and output has a
maximum delay of 40 % and a minimum delay of 5 % of the clock period, and no
path is excepted. Power uses the tool's default switching activity. Neither
block has been routed to the end, so the figures below are those of the last
stage each run finished, with parasitics estimated from placement (erc_trig)
or from the global routes (erc_core), taken by
`make pnr-report PNR_STAGE=<stage>`, which prints FAIL because routing was
not reached. They are not a sign-off result. Most of the time went to the
router's pin access, which in global routing ran on one thread whatever the
thread count.

The trigger table (`make pnr PNR_BLOCK=erc_trig`) is laid out at the full
chip's 200 DCs with clk_per at 2,500 ps and three 128 x 64 register files,
on the tree before the periphery reset tree and the region reductions. The
core (`make pnr PNR_BLOCK=erc_core PNR_CORES=4`) is laid out with clk_bx at
25,000 ps on the tree after the region reductions, whose erc_core RTL is
that of this tree.

| Item | erc_trig, clock tree stage | erc_core, global routing stage |
|---|---|---|
| Setup slack at the slow corner (WC) | +816.4 ps | +3,838.5 ps |
| Setup slack at the fast corner (BC) | +1,004.5 ps | +4,435.6 ps |
| Hold slack at the fast corner (BC) | -2.8 ps (the flow's own report after its hold repair of 800 endpoints with 4,003 buffers gives 0.0 ps) | +43.3 ps |
| Hold slack at the slow corner (WC) | -2.5 ps | +83.5 ps |
| Global routing | not reached | 42,355 nets, no overflow, 25.0 % of the tracks of M1 to M7 used |
| Detailed routing, router DRC violations | not reached | not reached |
| Standard cells | 48,497 (44,736 after synthesis) | 42,434 |
| Macros | 3 register files, 128 x 64 | none |
| Cell area, macros included | 6,724.6 um2 | 7,132.4 um2, 4.5 % of the 400 x 400 um of the 8 x 8 pixels above the core |
| Die | 114.08 x 114.08 um | 111.77 x 111.77 um |
| Utilisation of the core | 53.7 % | 59.3 % |
| Power, WC and BC | 12.0 mW and 15.1 mW | 0.6 mW and 0.8 mW |

The flow stages took the times below on a machine shared with other jobs,
as the flow logs them for each stage. The erc_trig run used four threads and
was stopped once in macro placement and restarted, and the flow skipped the
stages already done. It was stopped for good in global routing. The erc_core
run used four threads at a lower priority than the slice simulations. It was
stopped in detailed routing after 59 minutes, at 40 % of the first iteration
with 9.4 GB in use, because it could not finish before the landing and the
CI run needed the machine. Its earlier run, on the tree before the region
reductions, had been stopped at 20 % of the first iteration.

| Stage | erc_trig wall time, peak memory | erc_core wall time, peak memory |
|---|---|---|
| Synthesis | 14 min 2 s, 0.40 GB | 5 min 17 s, 0.40 GB |
| Floorplan, macro placement, power grid | 10 min 36 s, 0.52 GB | 1 min 49 s, 0.52 GB |
| Placement | 42 min 19 s, 0.92 GB | 27 min 12 s, 0.99 GB |
| Clock tree and hold repair | 10 min 34 s, 0.85 GB | 5 min 50 s, 0.97 GB |
| Global routing | stopped after 44 min, in its pin access step, 0.52 GB | 58 min 55 s (51 min of pin access), 1.47 GB |
| Detailed routing | not reached | stopped after 59 min, 9.4 GB when stopped |

## Known issues

- The targets are measured as four seeds of 12,500 crossings rather than
  one run of 50,000. They were first run on the earlier slice build, in
  which Verilator's own library wrapper passed the grant into the core
  library and read the request back in one call, a loop through every core
  of a DC that the simulator settled by iteration (about 7 crossings per
  second on a loaded machine). The slice now links a stand-in that stores
  the grant apart and runs on one thread, and `make targets` on it gave the
  same figures at 27.6 crossings per CPU second. Both runs used the slice
  testbench and RTL of the tree before this landing's stimulus and test
  changes, which leave the slice's RTL as it was. `make slice-short` and
  `make targets` stay outside `make test`, because the slice build takes
  about 30 processor minutes.
- `make stream-slice` is measured as four seeds of 5,000 crossings per case
  on the earlier STREAM slice build, with erc_core as a hierarchical block
  of Verilator, which simulated at 6 to 12 crossings per second and took
  30 minutes and 2.6 GB to build with three jobs. The STREAM slice now links
  the STREAM build of the same core library through the stand-in, which has
  been built and run at 2 x 4 cores only, not at 48 columns. The
  `make stream-slice-short` figures above were taken before the late buffer
  of erc_sort and have not been taken again.
- At twice the rated flow the STREAM slice sends fewer hits than at the
  rated flow (3.5 against 7.6 pixel hits per measured crossing in
  `make stream-slice`, with the late buffer). The link is full, every frame
  after the warm-up is a late frame of about two hits, and a link word
  carries 0.985 hits instead of 2.410. Late entries of one crossing that arrive one
  after another now share a late frame, which on the 2 x 4 overload case
  (`make stream-overload`) changed 2,622 late frames and 1.409 hits per link
  word into 2,483 and 1.435. Late entries of alternating crossings still cost
  three output items each. A frame loaded 512 or more crossings after its
  crossing reads the flags of a later crossing, which only a link held back
  for hundreds of crossings can cause.
- The TRIG region is 2,091 cells alone on ASAP7 with the entry banks behind
  ICG cells (`make synth-region`, 2,623 before the reductions in
  `doc/region.rst`), about 2.3 times the specification's budget of about 900
  cells and 330 flops per region (it has 346 flops). The entries alone hold
  280 flops, 48 ICG cells and two 9-bit comparators each. Going further would
  change what a region holds: ToT kept outside the entries, fewer entries
  with a larger shared pool, or the alias check moved out of the entries.
- Inside a unit the leaf reset flop still drives every reset gate of that
  unit. The largest such loads are erc_guard and the merge tree of erc_evb,
  which meet timing in the TRIG periphery as they are. A third row inside a
  unit has not been built.
- The STREAM top-level tests run at N_CCOL of 1 or 2 with groups of 8
  end-of-column FIFOs, so the per-group reset copies of erc_stream_top run
  with several groups only in lint, `make elab` and synthesis. In TRIG,
  `make top-reset_per_groups` and `make top-lanes_bx_groups` run the
  reset tree and the sweep copies with three groups.
- The decision history macro's write enable (TRIG) and the BCID table
  macro's write enable of erc_sort (STREAM) fail hold by 2.3 ps at the fast
  corner before placement, each driven straight from a flop, and are left to
  hold repair in layout. The TRIG figure was measured again with the reset
  tree. No RTL change was made for it, because only a delay cell, which the
  flow's hold repair places, adds the missing 2.3 ps.
- The DC bus chain meets the 25 ns crossing only with the wiring the column
  requires of the chip integration, its nets on M7 with a
  BUFx12f_ASAP7_75t_R repeater every 200 um (`make synth-dcbus`, readout
  document section 2.5). The layout of erc_core does not route these nets
  across the core and no constraint of the block flow places them, so the
  requirement must be carried into the floorplan and routing of the chip.
  The margin is thin, +1,553 ps in TRIG and +1,292 ps in STREAM at WC, and
  rests on Elmore pi segments, the timing model of erc_core, ideal clocks
  and pins at the middle of each core row. None of these has been compared
  with a routed column. On M5 the TRIG chain takes 30.7 ns with BUFx12f
  repeaters and 41.4 ns with BUFx4. The RTL has not been changed. If the
  wiring cannot be met, a register stage every 16 core rows in the request
  line and the bus word, with the broadcast delayed to match, would cut the
  path to a third of the column, and needs a new grant bound, credit for the
  words held in the stages, and new runs of `formal-dcol_bus`, `unit-dcol`
  and the reference model.
- The full matrix is not synthesized in one run. At N_CCOL=50 the front end
  does not fit this machine, and at one core column the timing of the whole
  netlist did not either, so `make synth` times erc_core alone and leaves it
  a black box in the timing of the column. Outside the DC bus chain and the
  broadcast, which `make synth-dcbus` times with a model of the core, the
  core's port paths are timed by neither run. `make synth-chip` counts the full chip as 50 times the
  one-column matrix plus the TRIG periphery. The STREAM matrix is
  synthesized only as the one-column matrix of
  `make synth-dcbus DCBUS_BUILD=stream`, with the core and the slice as
  black boxes, and is not counted.
- `make synth-periph` leaves the matrix a black box, so the crossings between
  the DC feet and the periphery are timed only at one core column by
  `make synth`. It runs at N_CROW=2, because the core rows only widen the
  pixel ports of the black box, and at 48 rows the front end passed 13 GB.
  Yosys takes the round-robin pointer of erc_sort for a state machine, and
  its extraction takes most of the STREAM periphery synthesis.
- No layout has finished. `make pnr PNR_BLOCK=erc_trig` was stopped in
  global routing, on an earlier tree, and `make pnr PNR_BLOCK=erc_core` at
  40 % of the first iteration of detailed routing, on a tree whose erc_core
  RTL is that of this tree, so routing, router DRC and slack on extracted
  parasitics are not known for either block. The pin access of global
  routing runs on one thread and takes close to an hour for each block. At the clock tree stage of erc_trig the
  report script estimates -2.8 ps of hold slack at the fast corner, where
  the flow's own report after its hold repair gives 0.0 ps. The path runs from `i_evq_pop` to the read
  enable of the event queue register file.
- The double-column test on the erc_core netlist (`make gate-core`) fails
  seeds 1 to 5 at cycle 11, in the first status check after reset. The
  `accepted` count of one double column for crossing 5 is lower than the
  testbench expects (0 of 2, 0 of 1, 0 of 2, 1 of 2 and 0 of 1 for seeds 1
  to 5), where the RTL passes the same seeds. This is a netlist mismatch in
  the accepted-hit count or in the hits the regions take, and it has not
  been located. An earlier build had its testbench clocks at the cell
  models' 1 ns unit, because the testbench files were read after the cell
  models and took their timescale. The build now reads them first, and the
  failure is at the right clk_bx edge (276,250 ps). The reset check from X
  was not reached on this tree, because the target stops at the failed
  runs. The netlist is the one
  the flow made for the erc_core layout of this tree, with the same
  parameters.
- A trigger testbench run much shorter than the default 12,000 crossings
  can fail its own coverage checks, because it may see no command slip while
  a symbol is taken (seed 2 at `+crossings=600` sees none). Such a run is no
  test of erc_trig and none is in the seeds file. The 1,000-crossing run of
  seed 2 passes.
- The erc_sort proofs run at a small sorter (four slots and entries) and
  hold the crossing count while a crossing on the ordered path is 32,767
  crossings old. `a_frame_order` in erc_sort would fire on frames held back
  65,536 crossings or more, which still leave in release order. The hit and
  word counts of the end-of-column marker are bounded at depth 28, far below
  the completeness threshold of their harness (`doc/test_plan.rst`), because
  the induction step with the count invariants did not finish. Marker order
  and the overflow check are proved unbounded. The decision-count proof runs
  at four tags, and the eight-tag list at 64 tags is shown only in
  simulation.
- The hit property at one core and four tags is proved by parts
  (`make formal-region_contract` and `make formal-core_split`), with the
  regions cut at their core ports. The whole-core task
  (`make formal-core_hits`: 16 regions, the pool and the bus slices of four
  DCs) is still undecided by every engine tried, so it runs outside
  `make formal`. The tally check, which shows that every count field adds
  each entry flag exactly once, and the region port rules run only in the
  split proofs, because the cut of the regions exists only in the Yosys
  script. The whole-core simulation (`make unit-core_hits`) runs the other
  checks. The proof assumes that erc_trig decides every crossing at the
  latency in force or flushes it, which no proof covers.
- The dropped-hit count of the end-of-column marker is 14 bits wide and
  wraps, so a sweep that dropped exactly 16,384 hits of one tag would report
  none. A double column holds at most 192 x 8 region entries of 4 hits and
  its pools' share, 6,144 and a few more, so no sweep reaches it.
- A misaligned window that decodes as a command between a nibble slip and
  the move of the lock is reported by a CMD_SLIP error block, but only events
  that have not left by the move carry the cmd_slip flag. An event leaves
  within a few tens of crossings of its trigger, and the move comes 129 to
  257 crossings after the last good sync, so most events of the interval,
  the empty events of rejected triggers and every STREAM frame rely on the
  error block alone. A slip and a slip back within one sync interval leave
  the lock in place and are not reported.
- When the error queue is full, an EVQ_OVF block is dropped with its count,
  as the guard document allows, and only an ERRQ_OVF block reports the loss.
  In `top-evq_overflow` the EVQ_OVF blocks carried 22 of the 90 lost
  triggers. TRIG_EVQ_OVF and the evq_lost fields of the events hold the full
  count. That case cannot predict which triggers find the event queue full,
  so those triggers are optional events, checked by the evq_lost accounting
  and the counters.
- The STREAM periphery reset outcome of `doc/interface.rst` holds for resets
  of 8 or more crossings, and shorter ones were not simulated.
- After a periphery reset TRIG records pixel hits from the fifth edge after
  the last low edge and STREAM from the third, so a TRIG event loses two
  crossings more. `doc/interface.rst` states both, TRIG from the flush rule
  of `doc/trigger.rst`, and `top-reset_per` and `stream-reset_per` check
  them. The TRIG edge was written into the interface document after a probe
  run of the RTL had shown it. DROP_FLUSH around a TRIG periphery reset is
  not specified and not checked.
- The BCID table walk recovers from an upset that puts it ahead of its
  target, which `unit-trig` simulates with flips of the write position. For
  up to 503 crossings after such an upset, triggers of crossings before the
  restart carry x mod 4096 as their BCID, with no flag. An upset that moves
  the write position or the target back is not recovered. Two probe runs on
  a copy of the testbench that cleared a bit of the write position (seeds 51
  and 52) failed, one on `a_read_written` and one on an event's BCID. Upsets
  of the target were not simulated.
- erc_stream_top is below the coverage goal of 90 % (`make coverage`, 66.7 %
  of lines and 75 % of branches). The missed lines count an overflow of an
  end-of-column FIFO, which the foot credit should make unreachable, and
  whose proof (`formal-dcol_eoc_credit`) is bounded at depth 28.
- Of the 169 live mutant rows, CI runs the 47 of M01 to M51. The whole table
  (`make mutants MUTANT_SET=all`) has not been run as one job on this tree,
  because it takes about ten lane-hours on the shared machine. The 45 fill
  rows that had no result were run instead with
  `MUTANT_RECORD=1 scripts/mutants_run.sh`, one row per run on two lanes,
  cheapest first, and the script wrote each result into the table. Of those,
  43 ran: 35 were killed and 8 survived (M69, M84, M104, M105, M109, M164,
  M165, M172). M70 and M71 (`top-nominal`) were not started, because a
  `top-nominal` row takes 14 to 25 minutes and could not finish within the
  session. A row took 57 to 335 s (`unit-sort`), 86 to 1,064 s
  (`unit-trig`), 472 to 542 s (`unit-dcol`), 76 s (M140, `unit-guard`), 886
  to 1,290 s (`stream-overload`) and 820 s (M69, `top-nominal`), two at a
  time at a load of 19 to 35 on eight cores, most of it from jobs at a
  higher priority. The fill rows of `unit-eoc` and `unit-link`, M80 and M168
  count as killed from earlier runs whose results were not recorded, and
  were not rerun. The CI set took 944 s within `make ci` on this tree and
  was not rerun in this session.
- Open mutant rows, each with the test or proof that will settle it in
  `dv/mutants/open.tsv`: M84 resets the matrix configuration register to a
  valid NOP request, which no core decodes into an action, and needs a
  k-induction proof because the netlist check fails on the register itself.
  M104 can change the first crossing of a new tag's sweep after an aborted
  tag, but only when the crossing strobe falls in that cycle, and it survived
  every unit-trig run. It needs a unit-trig case that issues a tag right
  after an aborted one at every phase of the crossing, or a proof that
  erc_trig never lets the two meet. M69 seeds the matrix timestamp two
  crossings behind the count after a matrix reset alone, which top-nominal
  appears not to make, and `top-reset_bx` should kill it but was not run on it.
- `make mutant-equiv` was not run whole on this tree. The proofs of M164,
  M165 and M109 were run one at a time (59 s, 2 min 13 s and 3 s under
  load), and those of M53, M169, M123, M124 and M154 in earlier sessions on
  the same RTL. The netlist equivalence check proved M79 on both builds
  (22 min, 2.5 GB), M105 on the TRIG build (5 min, 1.9 GB) and M172 on the
  STREAM build (4.5 min, 2.5 GB). A run on M02,
  a killed row in the same file, had failed to prove 32 points of erc_top
  when it was stopped unfinished, so the check has not yet been seen to
  print its own FAIL verdict. A rerun of M81 proved erc_top (59,150 points)
  and was stopped before erc_stream_top finished, and one of M95 was stopped
  before it finished, so both are listed open until the check decides
  them.
- M169 is proved equal to the design from the cycle after the first
  periphery reset ends. In that cycle the mutant count still holds its
  power-up value. A status read should not reach it, because the command
  decoder leaves the same periphery reset within a few cycles and must lock
  on sync symbols before it decodes a read, but this was only reasoned from
  the RTL, not simulated or proved. The proof runs a copy of the foot credit
  registers of erc_matrix, not the matrix itself.
- M55 and M133 are waived. Each lets a loop read one bit past the end of a
  vector, which is X in the language, and no proof can call the mutant
  equivalent.
- M154 is proved equal to the design only on the BCIDs that the
  specification defines. It changes the BCID of the crossing written last
  before a periphery reset, which a frame leaving after the reset can carry.
- Unit-test models of the command decoder, configuration, region,
  end-of-column buffer, sorter and the STREAM encoder decoder were written
  with their RTL, so they are not independent. The top-level models and
  testbenches are.
- The guard samples about 62 bits of status per DC into flops, about 12,400
  flops at full size.
- The Yosys check of `make elab` does not find an undriven top-level output.
  The Verilator lint of `make lint` does.

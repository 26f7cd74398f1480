# Electrum-ROC

Electrum-ROC is the digital readout of a 400 x 384 hybrid pixel chip with
50 x 50 um pixels, written in synthesizable SystemVerilog. The TRIG build
holds every hit for a programmable trigger latency of up to 511 crossings,
matches triggers with up to 64 tags in flight and sends compressed events on
four 64b/66b lanes of one 32-bit word per crossing. The STREAM build is not
built yet.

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
  backed by a 4-entry spill pool per 8 x 8 core.
- Trigger table with 64 tags, windows of 1 to 8 crossings that may overlap,
  minimum spacing, and an empty flagged event for every rejected trigger.
- Sweeps by a serial key of kept crossings, so a hit is read once in every
  event whose window holds its crossing, however far the readout lags.
- Token readout of each double column into 16-entry end-of-column buffers,
  with per-tag column limits and drain mode for storms.
- Pipelined merge tree, event builder with hit limit and timeout, and a
  quad-tree core encoder (12.2 bits per pixel hit on the reference model).
- Command decoder with its own distance-4 code, sync lock with hysteresis and
  CRC-protected register frames.
- Triplicated global registers, per-column pixel configuration and readback.
- Four 64b/66b lanes with the x^58 + x^39 + 1 scrambler and a 66-to-32
  gearbox.
- Guard with hit sums, storm detection on accepted and dropped hits, hot and
  stuck pixel masking under a budget, a hits-lost flag for crossings with
  matrix drops, BCID check at sync and error blocks.

The specification is in `doc/` (start at `doc/interface.rst`), the register
header for software in `sw/erc_regs.h`.

## Test command

```
make -j$(nproc) ci
```

`make ci` runs `lint test elab formal mutants`, and `make lint test elab` is
the quick subset. `bash .ci/run` installs what the tests need and runs the
test command. `make synth` and `make targets` run outside CI.

## Measured results

Every figure below was measured on this tree by the make target named.

| Target | Measured |
|---|---|
| `make lint` | Verilator -Wall and slang clean on the TRIG build (one waiver file, each waiver with its reason) |
| `make elab` | Yosys with read_slang, one core column of two core rows: no latch, loop, undriven or multiply driven net |
| `make test` | 10 unit testbenches (63 seeded runs), 11 top-level cases against the reference model on two core columns of two core rows, the lane receiver self-test and 26 reference-model unit tests, all passing |
| `make formal` | 12 SymbiYosys tasks pass: 11 unbounded proofs and one bounded check (end-of-column buffer, depth 28) |
| `make mutants` | 30 drawn mutants: 26 killed, 1 proved equivalent by k-induction, 2 waived as equivalent, 1 open (listed below) |
| `make targets` | 12.16 encoded bits per pixel hit on the 48-column slice at 3 GHz/cm2, window 1, 50,000 crossings, on the reference model (target 14) |
| `make synth` | ASAP7, one full core column, hierarchy kept (the core, the DC bus slice and the end-of-column buffer synthesized once each), before placement with ideal clocks, see the table below |

The synthesis figures, from `make synth` (SYNTH_CCOL=1, SYNTH_CROW=48), are
given below.

| Item | Figure |
|---|---|
| Worst setup slack, clk_per at 400 MHz, slow corner | -3,507 ps on the matrix timestamp crossing (known issues), +1,295 ps on paths within clk_per (the encoder's packer) |
| Worst setup slack, clk_bx at 40 MHz, slow corner | +2,342 ps (a clk_per to clk_bx crossing) |
| Worst hold slack, slow corner | +47 ps (clk_per, decision history macro write enable), +67 ps (clk_bx) |
| Worst hold slack, fast corner | -2.3 ps (clk_per, decision history macro write enable straight from a flop, left to hold repair in layout), +31 ps (clk_bx) |
| clk_per to clk_bx paths | 261, each from one flop to one flop: 74 with no cell between, 187 with only the capture flop's reset gate |
| clk_bx to clk_per paths | 506, from the DC feet, the command nibble register, the matrix timestamp, the strobe toggle and the matrix reset synchronizer, each into one flop through its enable and reset gates, except the configuration readback (known issues) |
| Region | 2,907 to 3,015 cells (budget about 900) |
| Spill pool | 5,877 cells per core |
| Core | 55,534 cells |
| Trigger table | 42,332 cells, with the event queue, the BCID table and the decision history on three 128 x 64 register files |
| Column of 48 cores with the periphery | 2,882,622 cells, 370,837 um2 |

## Known issues

- The STREAM build (erc_sort, the STREAM region variant and
  `rtl/erc_stream.f`) is not built. Its rules are in
  `doc/microarchitecture.rst` and its cases in `doc/test_plan.rst`.
- The digital inefficiency and the 99.9th-percentile trigger-to-lane latency
  are not yet measured on the 48-column slice. Only the bits-per-hit target is
  measured, on the reference model. On the two-by-two test matrix
  `make top-nominal` gives 0.6 us at the 99.9th percentile, and
  `make top-spacing_capacity`, which piles triggers past the tags in flight
  on purpose, gives 33.4 us.
- The region is 2,907 to 3,015 cells and the spill pool 5,877 cells per core
  on ASAP7, about three times the area budget. `make pnr` is not run.
- `make synth` of the full matrix (SYNTH_CCOL=50) does not fit this machine.
  The front end takes 1.0 GB at one core column and 6.0 GB at six, and the
  full-width run was stopped at 9.4 GB in the front end. The six-column run
  was stopped in synthesis to free memory for timing, so one core column is
  the largest size synthesized and timed.
- Before placement the matrix timestamp register (`o_ts` of erc_tbase) drives
  every region of the column unbuffered, so its crossing into clk_per fails
  setup by 3.5 ns at the slow corner (0.2 ns at the fast corner), and the
  matrix reset crossing into clk_per (`o_mat_rst`) fails by 97 ps. Each needs
  its own periphery copy of the register. The crossing into the configuration
  readback (`rsp_group_any` of erc_cfg) passes through seven cells.
- Coverage (`make coverage`) is not yet set up.
- Top-level cases still owed: storm, sweep lag past 512 crossings, event
  builder timeout, a matrix reset with an event on the lanes, command errors.
  The reference model does not predict region overflow, storms, truncation or
  timeouts, so the nominal case runs at half of 3 GHz/cm2.
- Mutant M08 (end-of-column room estimate with a pending marker) survives.
  A directed test did not kill it and it looks equivalent, but its
  equivalence proof is not yet in the repository.
- The end-of-column buffer proof is bounded (depth 28). The decision-count
  proof runs at four tags, and the eight-tag list at 64 tags is shown only in
  simulation.
- Unit-test models of the command decoder, configuration, region and
  end-of-column buffer were written with their RTL, so they are not
  independent. The top-level model and testbench are.
- Between a nibble slip and the move of the lock, at most one sync interval,
  a misaligned window that happens to be a codeword acts as a command.
- BCIDs are wrong if four or more BCRs arrive within one latency.
- The guard samples about 62 bits of status per DC into flops, about 12,400
  flops at full size.

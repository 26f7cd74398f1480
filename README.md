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
| `make synth` | ASAP7, one core column of two core rows, hierarchy kept, before placement with ideal clocks, see the table below |

The synthesis figures, from `make synth` (SYNTH_CCOL=1, SYNTH_CROW=2), are
given below.

| Item | Figure |
|---|---|
| Worst setup slack, clk_per at 400 MHz, slow corner | +988 ps (worst path 1.50 ns, the event builder's timeout counter) |
| Worst setup slack, clk_bx at 40 MHz, slow corner | +846 ps on the one-clk_per-period broadcast paths |
| Worst hold slack, slow and fast corners | +67 ps and +31 ps |
| Region | 2,898 cells (budget about 900) |
| Spill pool | 7,212 to 7,486 cells per core |
| Event queue, 128 x 65 bits in flops | 44,690 cells |
| Total area | 39,647 um2 |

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
- The region is 2,898 cells and the spill pool about 7,300 cells per core on ASAP7,
  about three times the area budget. The full-matrix `make synth` and
  `make pnr` are not run.
- The event queue is built from flops (44,690 cells), because the flow has no
  RAM macro of its shape.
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

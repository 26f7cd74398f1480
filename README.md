# Electrum-ROC

Electrum-ROC is the digital readout of a 400 x 384 hybrid pixel chip with
50 x 50 um pixels, written in synthesizable SystemVerilog. The TRIG build
holds every hit for a programmable trigger latency of up to 511 crossings,
matches triggers with up to 64 tags in flight and sends compressed events on
four 64b/66b lanes of one 32-bit word per crossing.

```
             clk_bx (40 MHz)                    clk_per (400 MHz)
 i_disc --> +----------------------+  words  +---------+  +---------+  +---------+  +----------+
            | erc_matrix           |-------->| erc_eoc |->| erc_evb |->| erc_enc |->| erc_link |--> o_lane[4]
 o_inj  <-- |  erc_core x cores    |  status | per DC  |  | merge   |  | quad-   |  | blocks,  |    32 bit per
            |   erc_region x 16    |-------->+---------+  | tree    |  | tree    |  | scramble,|    crossing
            |   erc_pool           |      |              +---------+  +---------+  | gearbox  |
            |  erc_core_bus per DC |      v                   ^                      +----------+
            +----------------------+   erc_guard -------------|----- error blocks -----^   ^
                 ^  decisions, sweeps     |  storm, drops      |                           |
                 |                        v                    |                           |
 i_cmd ----> erc_cmd -----------------> erc_trig --------------+  event queue              |
                  \-------------------> erc_cfg ------------------ register readback -----+
```

## Features

- 2 x 2 pixel regions with 4-bit ToT and a shared 8-entry latency buffer,
  backed by a 4-entry spill pool per 8 x 8 core.
- Trigger table with 64 tags, windows of 1 to 8 crossings that may overlap,
  minimum spacing, and an empty flagged event for every rejected trigger.
- Sweeps by serial key, so a hit is read once in every event whose window
  holds its crossing, however far the readout lags.
- Token readout of each double column into 16-entry end-of-column buffers,
  with per-tag column limits and drain mode for storms.
- Pipelined merge tree, event builder with hit limit and timeout, and a
  quad-tree core encoder.
- Command decoder with its own distance-4 code, sync lock with hysteresis and
  CRC-protected register frames.
- Triplicated global registers, per-column pixel configuration and readback.
- Four 64b/66b lanes with the x^58 + x^39 + 1 scrambler and a 66-to-32
  gearbox.
- Guard with hit sums, storm detection, hot and stuck pixel masking under a
  budget, BCID check at sync and error blocks.

## Test command

```
make lint test elab
```

`bash .ci/run` installs what the tests need and runs `make ci`.

## Measured results

Results are filled in from the make targets that produce them.

## Known issues

The known-issues list is kept below.

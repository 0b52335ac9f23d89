# Baelo-AE

Baelo-AE is a radiation-tolerant autoencoder block for a calorimeter front-end chip in IHP SG13G2.
Every 8 cycles of its 64 MHz clock it takes one trigger frame of 12-bit channel sums from the
deserializer, runs it through a 3x3 stride-2 convolution, ReLU and a dense layer, and sends the
signed 8-bit latents to the link serializer in a framed, CRC-protected word stream. The first
output word leaves exactly 40 cycles after the frame's last input word. Control and configuration
are triplicated and voted. The datapath is not, so an upset there corrupts at most one frame.

```
             lane_word_i (3 x 32)                                      link_word_o, sof, valid
                   |                                                            ^
          +--------v--------+   operands   +-----------+   latents   +---------+--------+
          |  input capture  |------------->| MAC array |------------>|  output framer   |
          | align, deskew,  |              | conv, ReLU|             | header, counter, |
          | calibration     |              | dense     |             | CRC-8, delay     |
          +--------^--------+              +-----^-----+             +---------^--------+
                   |  lane status     next view      |  weights                  |
          +--------+----------------------------------+------------------------+--------+
          |      layer sequencer (TMR phase, FSM, records, bank swap, next view)         |
          +---------------------^----------------------------------^---------------------+
                                | resync, frame zero, reset        | swap, lane enables
                     +----------+----------+            +----------+----------+   +--------------+
   fcmd_i ---------->| fast-command decoder|            |  I2C target and     |<->| weight store |
                     +---------------------+  scl/sda ->|  register file      |   | 2 TMR banks, |
                                                        +---------------------+   | scrubber     |
                                                                                  +--------------+
```

## Builds

| build | channel map | lanes | filters | latents | output word | file list |
|---|---|---|---|---|---|---|
| large | 8 x 6 | 3 | 8 | 16 | 20 bits | `rtl/bae_large.f` |
| small | 4 x 4 | 1 | 4 | 8 | 12 bits | `rtl/bae_small.f` |

## Features

- Per-lane bit alignment with a frame-start rule that cannot lock on steady channel data, one-word
  deskew between lanes, calibration shifts, and silent zeroing of disabled lanes.
- A fixed schedule with no backpressure: 12 (2) conv outputs and an outer product into 16 (8)
  latent accumulators every cycle, with zero-skip, 8x6-bit multipliers and clock gates of at
  most 256 flops each.
- Stage controls registered one cycle ahead from the sequencer's view of the next cycle, as
  triplicated groups of about a hundred loads each beside their loads (`doc/stage_control.rst`).
- Two weight banks of triplicated items with a background scrubber, a per-copy clock gate in every
  segment, and a bank swap only at a frame boundary.
- Fixed latency of 40 cycles, also after RESYNC, re-phase and fast RESET.
- I2C target (standard mode to Fast-mode Plus) with a 16-bit register address, counters, sticky
  flags and weight readback. The register map is in `sw/bae_regs.h`.
- Fast-command decoder for RESET, RESYNC and FRAME_ZERO with comma-free codes.

The interface is specified in `doc/interface.rst`, `doc/protection.rst` lists every protected
register, and `doc/design_review.rst` lists the review findings with the tests that cover them.
Test, coverage, netlist and power runs are described in `dv/README.rst`, the proofs in
`formal/README.rst`.

## Running

```
make lint        # Verilator -Wall and slang on both builds
make elab        # Yosys: no unintended latch, loop, undriven or multiply driven net
make test        # unit tests and every top-level case on both builds, with coverage data
make coverage    # merged line, branch and cover-point coverage (fails below 90%)
make formal      # SymbiYosys proofs and their Verilator counterparts
make mutants     # one-line faults from dv/mutants/mutants.tsv against their tests
make ci          # lint, elab, test, coverage, formal and mutants (.ci/run calls this)

make synth       # OpenROAD flow synthesis and timing of both builds, per-unit figures
make pnr         # layout of the small build, unit by unit, and a check of the flow's reports
make netlist-test  # upset case and start from X on the synthesized small netlist
make power       # OpenSTA power at the typical corner from 1,000 shower-like frames
make test-long   # the top-level runs too long for CI
```

The tools are the ones of the IHP open flow image: Verilator 5.052, slang, Yosys with the slang
front end, Icarus Verilog, Verible and Python 3 with NumPy.

## Measured results

Each figure names the make target that measured it. Synthesis, timing and the copy count come from
`make synth` on the RTL of this revision. `make ci` was timed on an 8-core machine while layout and
other runs shared it.

| figure | target | measured | make target |
|---|---|---|---|
| latency, last input word to first output word | exactly 40 cycles at full rate | 40 on every frame of every top-level case, both builds | `make test` |
| accuracy | bit-exact to the model on every frame | every output bit of every cycle matches the NumPy model in every passing case | `make test` |
| upset tolerance, RTL | no corrupted frame, every flip corrected within 64 cycles | one flip every 200 cycles, 232 flips over 2,543 frames (small) and 181 over 1,143 frames (large), stage control copies included: no frame differs, worst correction 32 cycles (weights) and 1 cycle (registers) | `make test` (case `upset_injection`) |
@@NETLIST@@
@@POWER@@
| timing, small build | 64 MHz, no negative setup slack (slow) or hold slack (fast) | as synthesized: setup +8.96 ns; after buffering: setup +8.73 ns slow, hold -0.064 ns fast | `make synth` |
| timing, large build | 64 MHz, no negative setup slack (slow) or hold slack (fast) | as synthesized: setup -79.8 ns; after buffering: setup +4.00 ns slow, hold -0.064 ns fast | `make synth` |
| triplicated copies kept by synthesis | every copy | 450 copies (7,596 flops) small, 591 copies (60,987 flops) large, all in the netlist | `make synth` |
@@PNR@@
@@FORMAL@@
@@COVERAGE@@
@@MUTANTS@@
@@CI@@

"After buffering" is the netlist timed again after OpenROAD's `repair_design -pre_placement`
has buffered the high-fanout nets, with wires from the library's wire-load model, an ideal clock
and no hold repair, as the flow does before it times a placed design. Recovery and removal on the
resets are left to layout. The remaining hold miss is the output port `link_word_o` against an
ideal clock. In the framer's layout, after clock-tree synthesis and hold repair, its fast-corner
hold slack is +0.19 ns.

### Synthesis by unit

Cells, flops and area in um² from `make synth`, which keeps the units as separate modules so ABC
maps one unit at a time (the large build takes about 55 minutes). The multiplier change to true
8x6-bit operands did not change the cell count, because Yosys already narrowed the widened
operands. The MAC array grew with the registered stage controls and the per-row weight selects:
in the large build the conv layer went from 73,638 cells (940,127 um²) to 83,051 (1,031,169 um²)
and the dense layer from 193,008 (1,872,489 um²) to 269,142 (2,342,013 um²).

| unit | small cells | small flops | small area | large cells | large flops | large area |
|---|---|---|---|---|---|---|
| input capture | 2,131 | 529 | 43,225 | 5,192 | 1,429 | 111,925 |
| sequencer | 619 | 111 | 9,957 | 717 | 129 | 11,735 |
| weight store | 37,747 | 6,267 | 626,127 | 507,239 | 58,827 | 7,422,279 |
| conv layer | 9,492 | 247 | 105,977 | 83,051 | 1,231 | 1,031,169 |
| dense layer | 16,763 | 880 | 204,058 | 269,142 | 2,333 | 2,342,013 |
| framer | 1,628 | 466 | 35,653 | 2,660 | 725 | 57,276 |
| I2C target | 2,695 | 427 | 42,316 | 3,904 | 625 | 62,237 |
| fast-command decoder | 410 | 75 | 6,528 | 410 | 75 | 6,528 |
| reset synchronizers | 40 | 12 | 802 | 40 | 12 | 802 |
| total | 71,529 | 9,014 | | 872,359 | 65,386 | |

## Known issues

| issue | reason |
|---|---|
@@KNOWN@@

## Release

This revision is not release 1.0, and the version register still reads 0x01. @@RELEASE@@

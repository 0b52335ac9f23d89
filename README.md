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

This is release 1.0, and the `VERSION` register reads 0x10. The block has every feature of its
specification, and no case shows corrupted data or a hang. It misses its power targets, and two
units of the small build's layout miss timing or are not complete. Both are listed with their best
figures under known issues.

## Builds

| build | channel map | lanes | filters | latents | output word | file list |
|---|---|---|---|---|---|---|
| large | 8 x 6 | 3 | 8 | 16 | 20 bits | `rtl/bae_large.f` |
| small | 4 x 4 | 1 | 4 | 8 | 12 bits | `rtl/bae_small.f` |

## Features

- Per-lane bit alignment with a frame-start rule that cannot lock on steady channel data, one-word
  deskew between lanes, calibration shifts, and silent zeroing of disabled lanes.
- A fixed schedule with no backpressure: 12 (2) conv outputs and an outer product into 16 (8)
  latent accumulators every cycle, with 8x6-bit multipliers, operand isolation and zero skip.
  A pipeline stage that can only receive zeros is not clocked.
- Stage controls registered one cycle ahead from the sequencer's view of the next cycle, as
  triplicated groups of about a hundred loads each beside their loads (`doc/stage_control.rst`).
  Clock gates drive at most 256 flops.
- Two weight banks of triplicated items with a background scrubber, a per-copy clock gate in every
  segment, and a bank swap only at a frame boundary.
- Triplicated registers that hold for long stretches (the I2C target, the frame counter, the
  fast-command decoder) clock each copy only when it differs from its next value (`doc/power.rst`).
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

Each figure names the make target that measured it, on the RTL of this revision unless its row
says otherwise. The runs outside CI shared an 8-core machine with other work.

| figure | target | measured | make target |
|---|---|---|---|
| latency, last input word to first output word | exactly 40 cycles at full rate | 40 on every frame of every top-level case, both builds | `make test` |
| accuracy | bit-exact to the model on every frame | every output bit of every cycle matches the NumPy model in every case, both builds, no known failure | `make test`, `make test-long` |
| upset tolerance, RTL | no corrupted frame, every flip corrected within 64 cycles | one flip every 200 cycles, 232 flips over 2,543 frames (small) and 181 over 1,143 frames (large), stage control copies included: no frame differs, worst correction 32 cycles (weights) and 1 cycle (registers) | `make test` (case `upset_injection`) |
| upset tolerance, netlist | as for the RTL, on the synthesized copies | small build: 417 copies found (as many as the RTL has), 232 flips over 2,542 frames, every frame bit-exact, worst correction 31 cycles. Large build not run (known issues) | `make netlist-test` |
| start from X | outputs known after reset, first frames bit-exact | small and large netlists: every output known from the first cycle in reset, 48 frames bit-exact | `make netlist-test`, `make netlist-x NETLIST_X_BUILDS=large` |
| power, typical corner, 1,000 shower-like frames | under 8 mW small, 25 mW large | small: 9.31 mW from an Icarus run of the netlist, missed. Large: 66.6 mW from an Icarus run of the netlist before the power changes; on this revision only the RTL-annotated run was made, 109.6 mW, which overstates data power about twofold (known issues) | `make power` |
| timing, small build | 64 MHz, no negative setup slack (slow) or hold slack (fast) | as synthesized: setup +8.17 ns; after buffering: setup +8.26 ns slow, hold -0.064 ns fast before layout (ideal clock) | `make synth` |
| timing, large build | 64 MHz, no negative setup slack (slow) or hold slack (fast) | as synthesized: setup -79.0 ns (unbuffered high-fanout nets); after buffering: setup +3.54 ns slow, hold -0.064 ns fast before layout (ideal clock) | `make synth` |
| triplicated copies kept by synthesis | every copy | small: 417 copies (7,260 flops), 204 of them clocked on change, each with its own gate; large: 579 copies (60,987 flops), 210 of them clocked on change, each with its own gate | `make synth` |
| layout, small build unit by unit | every net routed, no DRC violation, no negative setup or hold slack at slow and fast corners | six of eight units pass on this revision: reset synchronizers, fast-command decoder, sequencer, framer, I2C target and input capture (worst: sequencer setup +3.80 ns slow, framer hold +0.17 ns fast). The MAC array and the weight store miss after two attempts each (known issues) | `make pnr` |
| proofs: voters, sequencer recovery within 16 cycles, fixed latency | pass | 38 runs pass: 31 proof and cover tasks (every proof unbounded, by induction or PDR, including the gated form of the triplicated register with one copy or one gate enable free) and 7 simulation counterparts | `make formal` |
| coverage of lines and branches of the RTL, cover points of the test plan | 90% lines, 90% branches, every point hit | 97.3% of lines (679 of 698) and 98.1% of branches (260 of 265) over the unit and top-level runs of both builds; 117 of 117 cover points hit, none excluded | `make coverage` |
| mutants killed | 30 drawn, at most 2 waived | 30 rows: 27 killed by their tests, and rows 5, 28 and 34 survive and are proved equivalent to the unchanged RTL with Yosys, so none is waived | `make mutants` |
| CI run time | about 30 minutes on 8 cores | `.ci/run` passes in 1,093 s: lint 8 s, elab 21 s, test 553 s, coverage 2 s, formal 70 s, mutants 439 s, on 8 cores while other runs shared the machine | `.ci/run` (`make ci`) |

"After buffering" is the netlist timed again after OpenROAD's `repair_design -pre_placement`
has buffered the high-fanout nets, with wires from the library's wire-load model, an ideal clock
and no hold repair, as the flow does before it times a placed design. Recovery and removal on the
resets are left to layout.

### Synthesis by unit

Cells, flops and area in um² from `make synth`, which keeps the units as separate modules so ABC
maps one unit at a time (the large build takes about an hour).

| unit | small cells | small flops | small area | large cells | large flops | large area |
|---|---|---|---|---|---|---|
| input capture | 2,131 | 529 | 43,225 | 5,293 | 1,429 | 114,870 |
| sequencer | 619 | 111 | 9,957 | 717 | 129 | 11,735 |
| weight store | 38,006 | 6,267 | 630,642 | 509,148 | 58,827 | 7,424,583 |
| conv layer | 9,285 | 249 | 104,581 | 83,455 | 1,236 | 1,041,118 |
| dense layer | 15,355 | 546 | 178,046 | 264,258 | 2,336 | 2,307,916 |
| framer | 1,694 | 466 | 36,595 | 2,726 | 725 | 58,218 |
| I2C target | 3,311 | 427 | 50,255 | 4,788 | 625 | 73,606 |
| fast-command decoder | 474 | 75 | 7,441 | 474 | 75 | 7,441 |
| reset synchronizers | 40 | 12 | 802 | 40 | 12 | 802 |
| total | 70,920 | 8,682 | | 870,906 | 65,394 | |

Buffers are 17,024 of the small build's cells and 463,416 of the large build's. The per-copy
gates and comparators of the held registers add about 600 cells to the I2C target in the small
build.

### Layout by unit

The small build's netlist has over 40,000 cells, so `make pnr` lays it out unit by unit, each unit
with the block's SDC and 30% of the period as the budget of its internal ports. Figures in ns.

| unit | cells | routed, DRC | slow setup | slow hold | fast setup | fast hold | result | revision |
|---|---|---|---|---|---|---|---|---|
| reset synchronizers | 22 | yes, 0 | +9.88 | +0.21 | +10.24 | +0.19 | pass | this |
| fast-command decoder | 459 | yes, 0 | +8.00 | +0.41 | +9.55 | +0.18 | pass | this |
| sequencer | 584 | yes, 0 | +3.80 | +0.28 | +5.10 | +0.18 | pass | this |
| framer | 2,552 | yes, 0 | +5.84 | +0.26 | +8.78 | +0.17 | pass | this |
| I2C target | 3,030 | yes, 0 | +4.75 | +0.34 | +5.47 | +0.18 | pass | this |
| input capture | 2,604 | yes, 0 | +4.77 | +0.31 | +5.46 | +0.19 | pass | this |
| MAC array | | not complete | +2.49 after global routing | | | | miss | this, MAC array files (second attempt) |
| weight store | | not complete | -0.25 after global routing | | | | miss | earlier, the store's own files unchanged since (second attempt) |

Input capture takes both whole weight banks at its ports (2,281 pins), so `syn/config.mk` gives it a
die of 600 um. The reset synchronizers and the fast-command decoder have a die of 160 um, and the
other units are placed at 40% utilization.

## Known issues

| issue | reason |
|---|---|
| Power misses both targets. The small build draws 9.31 mW (target 8 mW). The large build drew 66.6 mW (target 25 mW) before the power changes, and on this revision only the RTL-annotated run was made: 109.6 mW, of which 16.7 mW clock power (20.3 mW before). That source overstates data power about twofold, so the large build is estimated near 63 mW. | Two attempts, both built and measured on the small build by `make power`: zero skip in the MAC array with shared select groups (13.25 to 11.02 mW), then the held registers clocked on change (to 9.31 mW). What remains is mostly flops clocked in every cycle: the MAC array's pipeline, input capture, the framer, and the copies of the sequencer and the stage controls. In the large build the MAC array's data power and the synthesis buffers dominate. The large build's Icarus run takes two and a half hours and was not repeated on this revision (`dv/README.rst`, section Power). |
| The MAC array's layout is not complete. | Two attempts. The first, on an earlier RTL, had +0.93 ns setup after global routing. The second, on this revision, had +2.49 ns after global routing, and detailed routing still had 27,830 violations after its second iteration (38,823 after the first) when it was stopped for time. |
| The weight store's layout misses 64 MHz by 0.25 ns. | Best of two attempts, after global routing, on an earlier revision whose store files are unchanged: a recovery check from the unit's `rst_ni` port through a seven-level buffer tree to about 6,300 flops at the slow corner. Both runs were stopped in detailed routing for time. In the chip the store's reset comes from the reset synchronizer's voter, not a port, so the unit's port budget may be pessimistic, but this was not shown. |
| Fast-corner hold slack is -0.064 ns in both builds after buffering, before layout. | The path is a framer flop straight to the output port `link_word_o`, timed against an ideal clock with no hold repair. In the framer's layout, after clock-tree synthesis and hold repair, the fast-corner hold slack is +0.17 ns. |
| The large build is not laid out. | It is far past 40,000 cells, and the small build, unit by unit, is the one laid out. The large build is synthesized and timed by `make synth`. |
| The large build's netlist upset test was not run. | On this machine Verilator's front end stayed in one loop for 37 minutes at 8.8 GB on the unflattened large netlist, flattening it needed more than 10 GB, and Icarus would take three to five hours for the case. Its start from X passes. |
| `make synth` takes about an hour for the large build, and `make power` two and a half hours for it. | Most of synthesis is ABC mapping the weight store. Most of the power run is Icarus simulating 872,000 cells and OpenSTA reading a 5 GB activity file. |
| A write refused because frames in flight still use the old bank cannot be reached through the ports. | A swap follows its request within 8 cycles and two I2C commits are hundreds of cycles apart. The rule is checked in the sequencer unit test (`bank_in_use`). |
| `large/i2c_bank_load_fmplus` and `small/frame_counter_wrap` are not in `make test`. | They take about 30 and 4 minutes. `make test-long` runs them, and both pass on this revision. |
| 19 lines and 5 branches of the RTL are never executed by a test and are not excluded. | The odd-count step of the dense layer's adder tree, which no build uses, functions that run only while parameters are worked out (`group_size`, `group_count`, `segment_mask` and the kinds of `item_mask`), and `vote3` of the package, which no unit calls. |
| A stuck-closed clock gate of one weight copy is not part of a proof. | The store proof cuts the copies to cover every segment. The case is covered by the unit test `stuck_gate`. |
| Mutant rows 25, 32 and 36 plant their fault in code that exists only with assertions on. | They check that an assertion fires, not that a test sees wrong data. `dv/mutants/draw.sh` skips assertion lines but not assertion-only blocks, and the rows were kept as drawn. |
| Some counter rules are checked only in unit tests or at one cycle. | The 16-bit lane-error and fast-command error counters saturate in the I2C unit test only, because at the top level they advance at most once per frame. Loss counting against a `LANE_ENABLE` write is checked in the cycle of the loss, not the cycle before. |
| With `BAE_ASSERTIONS_ON`, Verilator `-Wall` reports SYNCASYNCNET on the reset nets. | The `disable iff` of the assertion macro reads the asynchronous reset. Lint runs without assertions. |

## Release

This is release 1.0. It has every feature of the specification, the `VERSION` register reads
0x10, no case shows corrupted data or a hang, and `.ci/run` passes. The targets it misses are in
the results table and the known issues, each with its best figure: power in both builds, the
layouts of the weight store and the MAC array, and the large build's netlist upset test, which was
not run.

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
| upset tolerance, netlist | as for the RTL, on the synthesized copies | not measured on this revision; on the earlier RTL's small netlist, 232 flips into all 321 copies over 2,543 frames, every frame bit-exact, worst correction 31 cycles, start from X passes in both builds | `make netlist-test` |
| power, typical corner, 1,000 shower-like frames | under 25 mW large, 8 mW small | not measured on this revision; on the earlier RTL 18.5 mW small and 184 mW large (RTL-annotated, an overestimate), both over target (known issues) | `make power` |
| timing, small build | 64 MHz, no negative setup slack (slow) or hold slack (fast) | as synthesized: setup +8.96 ns; after buffering: setup +8.73 ns slow, hold -0.064 ns fast | `make synth` |
| timing, large build | 64 MHz, no negative setup slack (slow) or hold slack (fast) | as synthesized: setup -79.8 ns; after buffering: setup +4.00 ns slow, hold -0.064 ns fast | `make synth` |
| triplicated copies kept by synthesis | every copy | 450 copies (7,596 flops) small, 591 copies (60,987 flops) large, all in the netlist | `make synth` |
| layout, small build unit by unit | every net routed, no DRC violation, no negative setup or hold slack at slow and fast corners | reset synchronizers, fast-command decoder, sequencer, framer and I2C target pass (worst: sequencer setup +3.80 ns slow, I2C target hold +0.18 ns fast); weight store, MAC array and input capture not complete (known issues) | `make pnr` |
| proofs: voters, sequencer recovery within 16 cycles, fixed latency | pass | 25 proofs and 7 simulation counterparts; the weight-store voter proof now covers every segment kind of both builds and the whole store, every proof unbounded (induction or PDR), covers to depth 80 | `make formal` |
| coverage of lines and branches of the RTL, cover points of the test plan | 90% lines, 90% branches, every point hit | 96.0% of lines (651 of 678) and 94.9% of branches (244 of 257) over 86 runs of both builds; 116 of 117 cover points hit, the lane-2 deskew point listed as not hit (known issues) | `make coverage` |
| mutants killed | 30 drawn, at most 2 waived | on the table before seven rows left it (their lines are gone) and seven were drawn: 28 killed, rows 5 and 28 waived as equivalent. Of the new rows only row 34 has run, a survivor that `make mutants` proves equivalent with Yosys (`dv/mutants/equivalent.tsv`); the full run of this table had not finished when this revision was written | `make mutants` |
| CI run time | about 30 minutes on 8 cores | lint 9 s, elab 24 s, test 1,654 s, coverage 3 s, formal 98 s (32 runs pass), mutants not finished when this revision was written; measured at a load of 25 to 45 on 8 cores while layouts and other runs shared the machine | `make ci` |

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
| Fast-corner hold slack is -0.064 ns in both builds after buffering, before layout. | The path is a framer flop straight to the output port `link_word_o`, timed against an ideal clock with no hold repair. Two synthesis attempts (-0.027 ns on the earlier RTL, -0.064 ns now). In the framer's layout, after clock-tree synthesis and hold repair, the same port has +0.19 ns at the fast corner. |
| The weight store's layout misses 64 MHz by 0.25 ns. | Best of two attempts, after global routing: a recovery check from the unit's `rst_ni` port through a seven-level buffer tree to about 6,300 flops at the slow corner. The run was stopped in detailed routing for time. In the chip the store's reset comes from the reset synchronizer's voter, not a port, so the unit's port budget may be pessimistic, but this was not shown. |
| The MAC array's layout is not complete. | One attempt, stopped in detailed routing for time, with +0.93 ns setup after global routing. |
| The input capture layout is not complete. | The first attempt stopped at pin placement, because the unit takes both whole weight banks at its 2,281 pins. A larger die is set in `syn/config.mk` and the second attempt was still running when this revision was written. |
| The large build is not laid out. | It is far past 40,000 cells, and the small build, unit by unit, is the one laid out. The large build is synthesized and timed by `make synth`. |
| The MAC array is larger than before the registered stage controls (large build: conv layer +13% area, dense layer +25%). | The per-row one-hot weight selects and the triplicated groups add cells, and the 8x6 multiplier change saved nothing, because Yosys already narrowed the widened operands. |
| Power misses both targets, measured only on the RTL before the registered stage controls. | `make power` gave 18.5 mW for the small build (activity from an Icarus run of the netlist, 107,015 of 107,016 nets annotated), of which 6.4 mW clock and 9.2 mW in buffers that synthesis inserted. The large build gave 184 mW with activity annotated from the RTL onto 91,618 of 779,666 nets, a figure the small build shows to be far too high in the data logic (its netlist-based estimate is near 48 mW). Neither has been rerun on this revision, and no reduction was attempted. |
| The large build's netlist upset test was not run. | Flattening its netlist for Verilator passed 10 GB within five minutes. Its start from X passed on the earlier RTL. |
| The netlist upset test and the start from X are not measured on this revision. | `make netlist-test` needed two fixes for the new weight-store hierarchy and the cover modules, and was still running when this revision was written. The large build's netlist was not run. |
| `make synth` takes about 55 minutes for the large build. | Most of it is ABC mapping the weight store, even with the units kept as separate modules. |
| A write refused because frames in flight still use the old bank cannot be reached through the ports. | A swap follows its request within 8 cycles and two I2C commits are hundreds of cycles apart. The rule is checked in the sequencer unit test (`bank_in_use`). |
| `large/i2c_bank_load_fmplus` is not in `make test`. | It takes 25 to 45 minutes. `make test-long` runs it, and it was not rerun on this revision. |
| Two lines of the RTL are never executed by any test and are not excluded. | The odd-count step of the dense layer's tree function, which no build uses, and the I2C bit counter's hold at the acknowledge bit, which no legal bus sequence reaches. |
| A stuck-closed clock gate of one weight copy is no longer part of a proof. | The store proof cuts the copies to cover every segment. The case is covered by the unit test `stuck_gate`. |
| Cover point `c_lane2_deskew` (lane 2 of the large build at deskew 1 in RUN) is never hit. | No case makes lane 2 the early lane (`lane_skew` makes lane 0 early). It is listed in `dv/coverage/exclusions.txt` until a case is written. |
| The CI time is not known for the whole run. | `make ci` was started once on this revision's tests, and its test step alone took 28 minutes under heavy load. The mutant step had not finished when this revision was written. |
| With `BAE_ASSERTIONS_ON`, Verilator `-Wall` reports SYNCASYNCNET on the reset nets. | The `disable iff` of the assertion macro reads the asynchronous reset. Lint runs without assertions. |

## Release

This revision is not release 1.0, and the version register still reads 0x01. A release needs a passing layout of every unit, power and the netlist tests measured on the final RTL, and a measured CI time. The weight store, MAC array and input capture layouts, power, and the netlist runs are missing (see the known issues).

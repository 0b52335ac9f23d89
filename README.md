# Baelo-AE

Baelo-AE is a radiation-tolerant autoencoder block for a calorimeter front-end chip in IHP SG13G2.
Every 8 cycles of its 64 MHz clock it takes one trigger frame of 12-bit channel sums from the
deserializer, runs it through a 3x3 stride-2 convolution, ReLU and a dense layer, and sends the
signed 8-bit latents to the link serializer in a framed, CRC-protected word stream. The first
output word leaves exactly 40 cycles after the frame's last input word, except for the frames
sent while the latest lane is lost, which leave after 41 (known issues). Control and configuration
are triplicated and voted. The datapath is not, so an upset there corrupts at most one frame.

The repository also holds the first companion block, a boosted-tree trigger classifier that
listens to the autoencoder's link stream on the same chip and gives every frame a trigger decision
exactly 5 cycles after the frame's last word (see Trigger classifier below).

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

Release 1.0 of the autoencoder set the `VERSION` register to 0x10, and this revision still reads
0x10. Since that release the MAC array, input capture and the output framer were changed to save
power, and the trigger classifier was added. The small autoencoder meets its power target. The
large autoencoder still misses its own, while both classifier builds meet theirs at the placement
start, the small one by 0.001 mW. Every unit of the small autoencoder but the weight store passes
layout, the sequencer, the I2C target and the framer on this revision's RTL, and so does the
classifier at 4 trees. The weight store is routed with no DRC violation and misses setup by
0.04 ns. Each miss is listed under known issues with its best figure.

## Builds

| build | channel map | lanes | filters | latents | output word | file list |
|---|---|---|---|---|---|---|
| large | 8 x 6 | 3 | 8 | 16 | 20 bits | `rtl/bae_large.f` |
| small | 4 x 4 | 1 | 4 | 8 | 12 bits | `rtl/bae_small.f` |

## Features

- Per-lane bit alignment with a frame-start rule that cannot lock on steady channel data, one-word
  deskew between lanes, calibration shifts, and silent zeroing of disabled lanes.
- A fixed schedule with no backpressure: 12 (2) conv outputs per cycle, and a dense layer in which
  every activation group is held for a whole frame slot while its multipliers step through the
  latents (`doc/dense_schedule.rst`). Operand isolation and zero skip, so a multiplier whose
  activation is zero stays still for the frame. In the large build each row of P products is
  summed from the base-4 digits of its offset weights (w + 32), which pick 0, a, 2a or 3a of the
  held activation, so a new weight moves only the picks (`doc/power.rst`, section Row form of the
  MAC array).
- Stage controls registered one cycle ahead from the sequencer's view of the next cycle, as
  triplicated groups beside their loads (`doc/stage_control.rst`). Clock gates drive at most 256
  flops.
- Two weight banks of triplicated items with a background scrubber, a per-copy clock gate in every
  segment, and a bank swap only at a frame boundary. Both stores are built from one bank module
  (`bae_store_banks`).
- Triplicated registers that hold for long stretches (the I2C target, lane lock state, the frame
  counter, the fast-command decoder) clock each copy only when it differs from its next value, and
  the framer loads its output register once per frame (`doc/power.rst`).
- Fixed latency of 40 cycles, also after RESYNC, re-phase and fast RESET, apart from the frames sent
  while the latest lane is lost.
- I2C target (standard mode to Fast-mode Plus) with a 16-bit register address, counters, sticky
  flags and weight readback. Its input filters suppress every pulse of up to 62.5 ns. The register map is in `sw/bae_regs.h`.
- Fast-command decoder for RESET, RESYNC and FRAME_ZERO with comma-free codes.

The interface is specified in `doc/interface.rst`, `doc/protection.rst` lists every protected
register, and `doc/design_review.rst` lists the review findings with the tests that cover them.
Test, coverage, netlist and power runs are described in `dv/README.rst`, the proofs in
`formal/README.rst`.

## Trigger classifier

The classifier (`bae_classifier`) taps the autoencoder's `link_word_o`, `link_sof_o` and
`link_valid_o` on the same clock. It checks each frame's sync pattern and CRC-8, takes the latents
as features, and walks every depth-3 tree of the bank named in the frame's own header one level
per cycle, comparing only the three nodes on each tree's path (`doc/path_compare.rst`), so a swap
of the autoencoder's weights also swaps the trees. The score is the bias plus one leaf per tree,
saturated to 16 bits, and the frame triggers when triggering is enabled and the score reaches the
decision threshold. It sits on the same I2C bus at
its own address. The specification is `doc/classifier.rst` and the register map
`sw/bae_classifier_regs.h`.

```
  link_word_i, sof, valid
          |
  +-------v--------+  features, CRC, header  +----------------+  leaves  +-------------+
  | link receiver  |------------------------>| tree evaluator |--------->| score unit  |---> decision_o
  | count, sync,   |                         | the path's     |          | sum, bias,  |     valid, trigger,
  | CRC-8, cuts    |                         | nodes, a level |          | threshold   |     error, bank,
  +-------+--------+                         | per cycle      |          +------^------+     score, counter
          |                                  +-------^--------+                 |
          | frame end, bank                          | trees                    | bias, threshold
  +-------v------------------------+         +-------+--------------------------+------+
  | decision sequencer (TMR tokens,|-------->|  tree store: 2 TMR banks, scrubber       |
  | bank in use, fixed latency)    | in use  +-------^---------------------------------+
  +--------------------------------+                 | items
                                   scl/sda <-> +-----+------------------+
                                               | I2C target, registers |
                                               +------------------------+
```

| build | features | trees | depth | bank bits | file list |
|---|---|---|---|---|---|
| large | 16 | 32 | 3 | 4,768 | `rtl/bae_classifier_large.f` |
| small | 8 | 16 | 3 | 2,400 | `rtl/bae_classifier_small.f` |

- A decision for every frame exactly 5 cycles after its word 7, also for frames with a bad sync
  pattern or CRC and for cut frames, which leave with the error flag and score 0.
- Stray words are counted and ignored, and the header's lane-error flag passes to the decision.
- Triggering is disabled after reset, so cleared or half-loaded banks never trigger.
- Writes to a bank in use (the bank of the latest good frame, or of a frame in flight) are refused.
- 32-bit frame and trigger counters with a full snapshot, 16-bit saturating error, stray-word and
  upset counters, and sticky flags.
- Control and configuration triplicated and voted, tree items scrubbed so that a flipped copy is
  repaired within 32 cycles, and datapath registers loaded once per frame behind clock gates.

## Running

```
make lint        # Verilator -Wall and slang on every build of both blocks
make elab        # Yosys: no unintended latch, loop, undriven or multiply driven net
make test        # unit tests and every top-level case of both blocks, with coverage data
make coverage    # merged line, branch and cover-point coverage of each block (fails below 90%)
make formal      # SymbiYosys proofs and their Verilator counterparts
make mutants     # one-line faults from dv/mutants/mutants.tsv against their tests
make ci          # lint, elab, test, coverage, formal and mutants (.ci/run calls this)

make synth       # OpenROAD flow synthesis and timing of both builds of both blocks
make pnr         # layout of the small autoencoder unit by unit and of the classifier at 4 trees, and a check
                 # of the flow's reports
make netlist-test  # upset case and start from X on the synthesized netlists of both blocks
make power       # OpenSTA power of both blocks at the typical corner from 1,000 shower-like frames
make test-long   # the top-level runs too long for CI
```

`make test-classifier` runs the classifier's cases alone. The tools are the ones of the IHP open
flow image: Verilator 5.052, slang, Yosys with the slang front end, Icarus Verilog, Verible and
Python 3 with NumPy. `make power` and `make netlist-test` read the netlists of `make synth`, so
synthesis runs first.

## Measured results

Each figure names the make target that measured it, on the RTL of this revision unless its row
says otherwise. Release 1.0 means the RTL of that release, before the power changes. "The earlier
RTL" means the revision before this revision's power changes: the MAC array's row form and late
weight copy clocked on change, the previous raw word gated by byte, the stores' shared bank module,
and the classifier's control groups, path compare and tree store group gates. "Before the
issue-cycle sums" means the RTL of this revision's parent line before the conv and dense sums moved
into the issue cycle (`doc/power.rst`, section Sums in the issue cycle). "The previous revision"
means the RTL before this revision's changes to the sequencer's deskew rule and the I2C input
filter, whose other units are the same. The runs outside CI shared an 8-core machine with other
work at a load of 3 to 35.

### Autoencoder

| figure | target | measured | make target |
|---|---|---|---|
| latency, last input word to first output word | exactly 40 cycles at full rate | 40 on every frame of every top-level case in both builds, except the frames sent while the latest lane is lost and every remaining good lane is at deskew 1, which leave after 41 cycles until the re-phase: one frame each in the large runs of `frame_order_resync` and `swap_rephase_resync` (missed, known issues) | `make test` |
| accuracy | bit-exact to the model on every frame | every output bit of every cycle matches the NumPy model in every case, both builds, no known failure | `make test` |
| upset tolerance, RTL | no corrupted frame, every flip corrected within 64 cycles | one flip every 200 cycles into every kind of protected group, stage controls included: no frame differs from the model, both builds | `make test` (case `upset_injection`) |
| upset tolerance, netlist | as for the RTL, on the synthesized copies | small, this revision: 330 copies found, as many as the RTL has, 250 flips (195 register, 55 weight) into every kind of protected group over 2,543 frames, every frame bit-exact, worst correction 31 cycles. Large, this revision (Icarus replay of the RTL run, `dv/README.rst`): 390 copies found, 199 flips (172 register, 27 weight) into every kind of protected group, 1,143 frames bit-exact, worst correction 32 cycles | `make netlist-test NETLIST_BUILDS="small large"` |
| start from X, netlist | every control output known after reset | both builds, this revision: every output known from the first cycle of reset and 48 frames bit-exact | `make netlist-test NETLIST_X_BUILDS="small large"` |
| power, typical corner, 1,000 shower-like frames | under 8 mW small, 25 mW large | on the netlist that placement starts from, ideal clock, no clock tree. Small: 7.539 mW, met (7.573 mW as synthesized). 7.530 mW on the previous revision, 7.62 mW on the earlier RTL and 9.19 mW on release 1.0. Large: 26.265 mW, missed by 1.265 mW, measured at the placement start only, 1,100 frames bit-exact. 26.254 mW on the previous revision, 29.926 mW on the earlier RTL, 34.22 mW before the issue-cycle sums and 41.56 mW on release 1.0 | `make power` |
| timing, small build | 64 MHz, no negative setup slack (slow) or hold slack (fast) | as synthesized, setup +1.75 ns. After buffering, setup +2.17 ns at the slow corner, on the path to `link_word_o`, and hold -0.046 ns at the fast corner, before layout with an ideal clock | `make synth` |
| timing, large build | 64 MHz, no negative setup slack (slow) or hold slack (fast) | as synthesized, setup -126.8 ns on unbuffered high-fanout nets. After buffering, setup +1.96 ns at the slow corner and hold -0.046 ns at the fast corner, before layout with an ideal clock | `make synth` |
| triplicated copies kept by synthesis | every copy | small: 330 copies (7,182 flops), 213 of them clocked on change, each with its own gate. Large: 390 copies (60,225 flops), 228 of them clocked on change, each with its own gate | `make synth` |
| layout, small build unit by unit | every net routed, no DRC violation, no negative setup or hold slack at slow and fast corners | seven of eight units pass on the RTL they were laid out on: the sequencer, the I2C target and the framer on this revision's, the MAC array and input capture on the earlier RTL, the reset synchronizers and the fast-command decoder on release 1.0's (table below). The weight store, on the earlier RTL, is routed with no DRC violation and misses setup by 0.04 ns on its combinational path from `item_write_i` to `upset_o` (known issues). The MAC array, the weight store and input capture changed since | `make pnr` |
| proofs: voters, sequencer recovery within 16 cycles, fixed latency | pass | 38 runs pass: 31 proof and cover tasks (every proof unbounded, by induction or PDR) and 7 simulation counterparts, in the `.ci/run` of this revision | `make formal` |
| coverage of lines and branches of the RTL, cover points of the test plan | 90% lines, 90% branches, every point hit | 95.4% of lines (666 of 698) and 97.6% of branches (245 of 251) over the unit and top-level runs of both builds. All 117 cover points are hit and none is excluded | `make coverage` |
| mutants killed | 30 drawn, at most 2 waived | 30 rows: 24 killed by their tests, rows 5, 28, 34 and 60 survive and are proved equivalent to the unchanged RTL by Yosys's equivalence passes, row 3 survives and is proved equivalent by a miter from reset (SymbiYosys, PDR), and row 61 is waived (known issues). Rows 7 and 8 left when their lines moved into the store access module, and rows 62 and 63 were drawn to replace them | `make mutants` |

### Trigger classifier

| figure | target | measured | make target |
|---|---|---|---|
| latency, word 7 to decision | exactly `LATENCY` = 5 cycles (at most 8) on every frame | 5 on every decision of every case, both builds, including error and cut frames and after reset | `make test-classifier` |
| throughput | one frame every 8 cycles, none lost | back-to-back frames at full rate, every frame decided | `make test-classifier` (case `back_to_back`) |
| accuracy | every decision field bit-exact to the model | every field of every cycle matches the NumPy model in every case, both builds | `make test-classifier` |
| upset tolerance, RTL | no wrong decision, every flip corrected within 64 cycles | one flip every 200 cycles into every protected group, 144 flips in shower traffic with an autoencoder swap (small build), and random and directed flips in both builds: every decision matches, `UPSETS` counts every flip, and every flip is corrected within its bound (one cycle in a register, 32 cycles in a tree copy) | `make test-classifier` (cases `upset_injection`, `random_mix_upsets`, `flips_in_flight`, `upset_last_word`) |
| upset tolerance, netlist | as for the RTL, on the synthesized copies | small, this revision: 234 copies found, as many as the RTL has, and six group gates, 159 flips (80 register, 79 tree item) into every kind of protected group, 3,400 decisions bit-exact, worst correction 1 cycle in a register and 32 in a tree copy, `UPSETS` as the model reads it. Large, this revision: 234 copies, as many as the RTL has, and six group gates, 159 flips (80 register, 79 tree item), 3,400 decisions bit-exact, the same worst corrections | `make netlist-test` (case `random_mix_upsets` replayed in Icarus) |
| start from X, netlist | every control output known after reset | both builds on this revision: `decision_o` and `sda_oe_o` known in every cycle from the first reset cycle, 1,655 decisions bit-exact in the small build and 1,663 in the large one | `make netlist-test` (case `random_mix`) |
| integration | both blocks bit-exact across an autoencoder swap | 2,856 decisions, the first bank-1 frame scored with the bank-1 trees | `make test-classifier` (case `autoencoder_swap`) |
| power, typical corner, the autoencoder's 1,000 shower-like frames | under 1 mW small, 2 mW large | on the netlist that placement starts from, ideal clock, no clock tree, 1,099 decisions bit-exact. Small: 0.999 mW (1.088 mW as synthesized), met by 0.001 mW. Large: 1.876 mW (2.197 mW as synthesized), met. 1.839 mW and 3.175 mW on the earlier RTL | `make power-classifier-small`, `make power-classifier-large` |
| timing, small build | 64 MHz, no negative setup slack (slow) or hold slack (fast) | as synthesized, setup +7.48 ns. After buffering, setup +7.21 ns at the slow corner and hold -0.062 ns at the fast corner, before layout with an ideal clock | `make synth-classifier-small` |
| timing, large build | 64 MHz, no negative setup slack (slow) or hold slack (fast) | as synthesized, setup -87.9 ns on unbuffered high-fanout nets. After buffering, setup +6.44 ns at the slow corner and hold -0.062 ns at the fast corner, before layout with an ideal clock | `make synth-classifier-large` |
| size | | small 157,414 cells (79,264 of them synthesis buffers), 15,614 flops, 234 triplicated copies and 6 group gates kept, 87,971 cells at the placement start. Large 327,416 cells (179,418 of them synthesis buffers), 30,022 flops, 234 copies and 6 group gates kept, 166,480 cells at the placement start | `make synth-classifier-small`, `make synth-classifier-large`, `make power-classifier-small`, `make power-classifier-large` |
| layout, at 4 trees | every net routed, no DRC violation, no negative setup or hold slack at slow and fast corners | 28,585 cells, routed with no DRC violation, setup +2.10 ns and hold +0.60 ns at the slow corner, setup +7.68 ns and hold +0.16 ns at the fast corner, pass | `make pnr` |
| proofs | pass | 45 runs pass: tree-store voters at byte width for every segment kind (induction), recovery of the receiver and sequencer from any state (k-induction, depth 16, the state groups clocked on change taken as plain copies), fixed latency (PDR, unbounded), each with its simulation counterpart | `make formal` |
| coverage | 90% lines, 90% branches, every point hit | 96.9% of lines (463 of 478) and 94.0% of branches (126 of 134). All 38 cover points are hit | `make coverage` |
| mutants killed | 20 drawn, at most 2 waived in the table | 19 rows: 16 killed, rows 56 and 66 proved equivalent, row 43 waived (known issues). Rows 48, 49, 50, 52 and 55 left with their lines when the evaluator took the path compare, and rows 64 to 67 were drawn to replace them, all the lines the draw found | `make mutants` |

Every classifier figure above is of this revision. The cases
`held_features`, `every_path`, `threshold_saturated` (both builds) and `index_past_levels` (small)
came with the path compare, and the unit test `unit-tree_evaluator` checks the leaf of every tree
on all four of its paths.

### CI

`make ci` runs the proofs first with the job slots to themselves, then lint, elaboration, the
mutants and the tests side by side in one make of 8 jobs, and coverage once the tests are done. The
test step holds 172 runs of the autoencoder's list (149 top-level runs of its cases in their builds
and 23 unit test runs of both blocks) and 59 classifier runs, the formal step 83 runs, and the
mutant step 49 rows and the proofs of its equivalent rows.

`.ci/run` ran on this revision in a fresh clone with an empty `HOME`, in 1,481 s on 8 cores, at a
load average of 11 to 16 from a large synthesis, power and netlist runs and a layout. The proofs
took 182 s, then lint 95 s, elaboration 40 s, the mutants 975 s and the tests 1,295 s side by side,
and coverage 4 s. It was not timed on an idle machine or on 2 cores. Summed from the CPU time of
each step, measured under load on the previous revision, about an hour on 2 cores is expected.

### Synthesis by unit

Cells, flops and area in um² of the autoencoder from `make synth`, which keeps the units as
separate modules so ABC maps one unit at a time. Both builds are of this revision.

| unit | small cells | small flops | small area | large cells | large flops | large area |
|---|---|---|---|---|---|---|
| input capture | 1,848 | 466 | 38,645 | 5,359 | 1,360 | 113,926 |
| sequencer | 611 | 111 | 9,935 | 711 | 129 | 11,695 |
| weight store | 38,441 | 6,267 | 621,486 | 499,301 | 58,827 | 6,934,057 |
| conv layer | 9,311 | 243 | 105,795 | 80,512 | 1,283 | 1,013,179 |
| dense layer | 16,737 | 631 | 199,305 | 212,095 | 2,057 | 1,914,194 |
| framer | 1,657 | 449 | 35,069 | 2,410 | 705 | 53,709 |
| I2C target | 3,285 | 433 | 50,448 | 4,714 | 631 | 72,866 |
| fast-command decoder | 474 | 75 | 7,441 | 474 | 75 | 7,441 |
| reset synchronizers | 40 | 12 | 802 | 40 | 12 | 802 |
| top level, outside the units | 5 | 0 | 67 | 7 | 0 | 85 |
| total | 72,409 | 8,687 | | 805,623 | 65,079 | |

Buffers are 17,412 of the small build's cells and 429,463 of the large build's. "After buffering"
is the netlist timed again after OpenROAD's `repair_design -pre_placement` has buffered the
high-fanout nets, with wires from the library's wire-load model, an ideal clock and no hold
repair, as the flow does before it times a placed design. Recovery and removal on the resets are
left to layout. The large build's row form made its conv layer larger in area and its dense layer
smaller, and took its setup slack after buffering from +2.29 ns to +1.96 ns.

### Layout by unit

The small autoencoder's netlist has over 40,000 cells, so `make pnr` lays it out unit by unit,
each unit with the block's SDC. A unit port between two units has 30% of the period as the budget
of the neighbouring unit. The exceptions are the resets, which come from the synchronizer's voter
and take its own clock-to-output, the weight store's readback, which takes the I2C target's own
delays, and the link nets, on which the framer must settle its outputs by 4.3 ns and hold them
until 0.3 ns with a load of 0.05 pF, so that the classifier's tap gets its 5.0 ns and 0.3 ns
with 0.7 ns of wire. Each is explained in `syn/constraint.sdc`. The classifier is laid out whole with the small build's
features and schedule and 4 trees (`PNR_CLASSIFIER_TREES`). Figures in ns. The last column names
the RTL each layout ran on. "Earlier" means the RTL before this revision's power changes: before
the MAC array's row form and the late weight copy clocked on change, before the previous raw word
was gated by byte in input capture, before the stores shared their bank module and, for the
classifier, before the control groups, the path compare and the tree store's group gates. The units
marked release 1.0 have not changed since that release.

| unit | cells | routed, DRC | slow setup | slow hold | fast setup | fast hold | result | revision |
|---|---|---|---|---|---|---|---|---|
| reset synchronizers | 22 | yes, 0 | +9.88 | +0.21 | +10.24 | +0.19 | pass | release 1.0 |
| fast-command decoder | 459 | yes, 0 | +8.00 | +0.41 | +9.55 | +0.18 | pass | release 1.0 |
| sequencer | 571 | yes, 0 | +3.24 | +0.25 | +4.86 | +0.19 | pass | this revision |
| framer | 2,471 | yes, 0 | +0.69 | +0.28 | +2.83 | +0.19 | pass | this revision |
| I2C target | 3,059 | yes, 0 | +4.61 | +0.27 | +5.41 | +0.20 | pass | this revision |
| input capture | 2,500 | yes, 0 | +4.77 | +0.35 | +5.46 | +0.21 | pass | earlier |
| MAC array | 25,074 | yes, 0 | +2.07 | +0.32 | +7.26 | +0.13 | pass | earlier |
| weight store | 33,674 | yes, 0 | -0.04 | +0.59 | +3.53 | +0.18 | miss | earlier |
| classifier, 4 trees | 28,585 | yes, 0 | +2.10 | +0.60 | +7.68 | +0.16 | pass | this revision |

The check of `make pnr` (`syn/pnr_check.py`) passes on this revision's four layouts, the sequencer,
the I2C target, the framer and the classifier. The other rows are of earlier runs. Every layout in the table ran through the flow's final report, after detailed routing and the
antenna repair, and left no routing violation and no antenna violation. The MAC array took 3.4
hours and the weight store 3.7 on the earlier RTL, and the classifier 66 minutes on this
revision, each beside other runs. Neither the MAC array nor the weight store has been laid out on
this revision's RTL (known issues). The framer's worst paths are its link ports. At the slow
corner `link_word_o[8]` settles 3.61 ns after the clock edge, against 4.3 ns, and at the fast
corner `link_word_o[5]` holds until 0.69 ns, against 0.3 ns. The path runs from a word counter
copy through the word select to the port. The MAC array,
the weight store and the classifier are placed at 25% utilization and 35% placement density and
reserve 40% of every routing layer in global routing (`syn/config.mk`), the other units at 40%
utilization and the platform's density. The reset synchronizers and the fast-command decoder sit
on a die of 160 um, and every other core keeps 20 um from the die edge, so that port wires clear
the power ring's via stacks.

## Known issues

| issue | reason |
|---|---|
| The large autoencoder misses its power target of 25 mW. It draws 26.265 mW at the placement start (`make power-large`), against 26.254 mW on the previous revision, 29.926 mW on the earlier RTL, 34.22 mW before the issue-cycle sums and 41.56 mW on release 1.0. | One attempt at a new data path after the two earlier attempts. Each row of the large MAC array now sums the base-4 digits of its offset weights over multiples of its held activation, the late weight copy is clocked only when a weight differs, and input capture gates the previous raw word by byte (`doc/power.rst`, sections Row form of the MAC array and Large build with the row form). They saved 3.672 mW, 3.297 mW of it in the MAC array (25.594 to 22.297 mW) and 0.390 mW in input capture, against an estimate of about 3 mW. On this revision the MAC array draws 16.624 mW of data power and 5.647 mW of clock power, and no other change of the data path that keeps the schedule and the control distribution was estimated to save the rest. A bank select per layer in the store, which halves the weight multiplexers, and the removal of the held row-sum stage change the control distribution and the schedule, so each needs a review before it is built, and neither was tried. |
| The latency target of exactly 40 cycles is missed while the latest lane is lost. A frame sent after the latest lane is disabled or loses lock, while every remaining good lane sits at deskew 1, leaves 41 cycles after the last word of the lanes that remain, until the sequencer re-phases at the second marker that misses phase 0 (interface specification, Latency). `make test` reports these frames in the model's summary line of each case that has them. | The sequencer keeps the lost lane's phase 0 until the re-phase, which needs two misses so that one bad marker cannot move the frame timing. Meeting 40 cycles on these frames would change the schedule, which needs a review before it is built, and was not tried. |
| `make -j netlist-test` can start the copy list of a flattened netlist before the netlist is flattened. | In `dv/netlist/netlist.mk` the rule for `bae_upset_targets.svh` names `flat.v` through a `%` filter, which make replaces with the stem, so the prerequisite drops out. A serial make works because of the order of the prerequisites, and a second parallel run passes once `flat.v` exists. It was found in this revision's netlist runs and left as it is. |
| The autoencoder model's self-test (`dv/model/test_model.py`) is run by no make target. | Its 23 tests pass on this revision, run by hand with Python's unittest. The classifier's model self-test runs in `make test-classifier`. The top-level cases check the model against the RTL in every run, but a model change that only the self-test would catch goes unseen in CI. |
| The power figures count no glitches. | The activity comes from netlist runs without delays. The issue-cycle sums let the multipliers' glitches run on through the adder trees, so their data power in silicon will be higher than measured. Only a run with timing annotated from layout can say by how much. |
| The late weight copy clocked on change costs power in the small build. | In the small build the MAC array went from 5.090 to 5.157 mW with it (`make power-small`), because its 72 flops saved less than the compare and the changed copy multiplexer cost. In the large build, with 864 flops, it was estimated to save about 0.38 mW, but it was measured only together with the row form. |
| The large build's power was measured only at the placement start on this revision. | The netlist as synthesized, which `make power-large` also measures, was left out to finish inside the time of the run (`POWER_NETLISTS=place`). |
| The large autoencoder's netlist as synthesized has no power figure on release 1.0 or before the issue-cycle sums. | Its runs had not finished when those figures were taken. The placement start, which decides the target, was measured both times, and on this revision both netlists were measured. |
| The weight store's layout misses setup by 0.04 ns at the slow corner. | It is routed with no DRC violation on the earlier RTL (`make pnr`), and its worst path runs combinationally from the port `item_write_i` through the write's segment decode and the mismatch flags to the port `upset_o`, between two port budgets of 30% of the period each, with two hold delay cells on it. Five runs in all, the best at -0.04 ns. Registering `upset_o` in the store moves the cycle in which `UPSETS` counts a flip, which the specification fixes, so it is a change of the specification and was not made. |
| The MAC array, the weight store and input capture are not laid out on this revision's RTL. | Their layouts pass on the earlier RTL (table Layout by unit) with `make pnr`'s settings. The row form and the late weight copy in the MAC array, the shared bank module of the stores and the gated previous raw word in input capture came after, and a layout of the MAC array or the weight store takes about 3.5 hours on this machine. |
| The classifier is laid out whole at 4 trees, not unit by unit. | Its specification asks for layout by unit past 40,000 cells. The tree store alone holds 73,334 of the small build's 93,936 cells at the placement start, so `make pnr` lays out the whole classifier with fewer trees (`PNR_CLASSIFIER_TREES`), and no layout covers it at its shipped size. |
| The small classifier meets its power target of 1 mW by 0.001 mW. | It draws 0.999 mW at the placement start and 1.088 mW as synthesized (`make power-classifier-small`). The placement start leaves out the clock tree, so a layout will very likely take it over 1 mW. The rest goes mostly into the evaluator's data power (0.326 mW), the link receiver, whose count and CRC flops and nine clock gates take the clock in every cycle of back-to-back traffic (0.235 mW), and the tree store (0.121 mW). |
| Fast-corner hold slack is -0.062 ns in both classifier builds after buffering, before layout. | The path is a flop of the score unit through one AND gate to `decision_o`, whose minimum output delay of -0.1 ns gives the receiving flop its hold time. It is timed against an ideal clock with no hold repair. The classifier's layout at 4 trees repairs it to +0.16 ns. |
| Fast-corner hold slack is -0.046 ns in both autoencoder builds after buffering, before layout. | The path is a framer flop straight to the output port `link_word_o`, which must hold until 0.3 ns for the classifier's tap, timed against an ideal clock with no hold repair. In the framer's layout, after clock-tree synthesis and hold repair, the link ports hold with +0.39 ns at the fast corner. |
| The large build's dense issue stage is short of slack when the MAC array is timed alone. | Synthesized as a unit with 30% of the period at its input ports, the issue stage missed by 1.13 ns after buffering. At the block top, where the weights come straight from the store's voters, the large build has +1.96 ns (`make synth`). The large build is not laid out, so there is no figure with wires. |
| The split of the MAC array's power by part relies on net names of the top. | `dv/power/mac_split.py` finds the operands, weights and activations by the nets `bank`, `operand` and `u_mac_array.conv_activation`. If they were renamed, multipliers and trees would be counted as weight multiplexers without showing up as unattributed. |
| The large build is not laid out. | It is far past 40,000 cells, so the small build is the one laid out, unit by unit. |
| `make synth` takes over an hour for the large autoencoder and `make power` up to an hour and a half per netlist for it. | On this revision the large autoencoder's netlist took 58 minutes at a load of 7 to 26, and 2 hours 23 minutes on the earlier RTL at a load near 30. Its power run at the placement start took 37 minutes on an otherwise idle machine. Most of synthesis is ABC mapping the stores. Most of the power run is Icarus simulating 417,000 to 806,000 cells. |
| A write refused because frames in flight still use the old bank cannot be reached through the autoencoder's ports. | A swap follows its request within 8 cycles and two I2C commits are hundreds of cycles apart. The rule is checked in the sequencer unit test (`bank_in_use`), and that the dense layer reads no bank after the in-use window only in the MAC unit bench, whose bank contents change right after it. |
| `large/i2c_bank_load_fmplus` and `small/frame_counter_wrap` are not in `make test`. | They take about 30 and 4 minutes. `make test-long` runs them. Both pass on this revision, run with `BAE_COVERAGE=0`. |
| Some lines and branches of the RTL are never executed by a test and are not excluded. | Functions that run only while parameters are worked out (`group_size`, `group_count`, `segment_mask`, `bank_mask` and the kinds of `item_mask`) and the odd-count step of an adder tree that no build uses. `make coverage` lists them. |
| A stuck-closed clock gate of one weight copy is not part of a proof. | The store proof cuts the copies to cover every segment. The case is checked by the unit test `stuck_gate`. |
| Mutant row 32 plants its fault in code that exists only with assertions on. | It checks that an assertion fires, not that a test sees wrong data. `dv/mutants/draw.sh` now skips such blocks, every line of an assertion macro and the functions that only assertions call, and the row was kept as drawn. |
| Mutant row 61 of the autoencoder is waived. | Its line is in a dense-layer function that only an assertion calls, and the function returns the same value with the fault. The netlist of the mutant equals the unchanged one, so it can be neither killed nor proved. It was counted as proved until the proof compared the two netlists. |
| Mutant row 43 of the classifier is waived. | It widens a padding slot of the tree store that nothing reads, and the equivalence proof cannot pair the extra flops, so it can be neither killed nor proved. |
| No proof covers the conv and dense layers. | The proofs treat the MAC array as a black box. The layers are checked by the MAC unit bench, the top-level cases and their assertions. |
| Four proofs have a time limit of 900 s instead of 300 s. | `latency.frames`, `latency.cover`, `store_voter.large_store` and `classifier_recovery.large_prove` ran past 300 s at a load average above 20 on eight cores, although each needs at most a few minutes of CPU time (`formal/README.rst`). |
| Some counter rules are checked only in unit tests or at one cycle. | The autoencoder's 16-bit lane-error and fast-command error counters saturate in the I2C unit test only, because at the top level they advance at most once per frame. Loss counting against a `LANE_ENABLE` write is checked in the cycle of the loss, not the cycle before. Bytes 2 and 3 of the classifier's `TRIGGERS` and byte 3 of its `FRAMES` are never non-zero in CI. |
| The classifier's integration case runs only on the small build, loads most trees by backdoor and gives the classifier an I2C master of its own. | The autoencoder's testbench master sees only the autoencoder's pull-down. The bias and threshold go over I2C, and `i2c_bank_load` writes and reads back a whole bank over the bus. |
| The netlist replays cannot steer their own I2C traffic. | The large autoencoder's and both classifier netlist runs replay the ports of a passing RTL run, SDA included, so a netlist that answered the bus differently shows up as an `sda_oe_o` mismatch rather than as a different transfer. |
| `.ci/run` was not timed on an idle machine or on 2 cores. | On this revision it took 1,481 s on 8 cores at a load average of 11 to 16. The expected hour on 2 cores is a sum of CPU time, not a timed run (section CI). The test and mutant steps set its length: within the tests the builds of the large testbenches and the small build's standard-mode bank load, within the mutants the classifier's register-map and tree-store rows. |
| With `BAE_ASSERTIONS_ON`, Verilator `-Wall` reports SYNCASYNCNET on the reset nets. | The `disable iff` of the assertion macro reads the asynchronous reset. Lint runs without assertions. |

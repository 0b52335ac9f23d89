# Baelo-AE

Baelo-AE is a radiation-tolerant autoencoder block for a calorimeter front-end chip in IHP SG13G2.
Every 8 cycles of its 64 MHz clock it takes one trigger frame of 12-bit channel sums from the
deserializer, runs it through a 3x3 stride-2 convolution, ReLU and a dense layer, and sends the
signed 8-bit latents to the link serializer in a framed, CRC-protected word stream. The first
output word leaves exactly 40 cycles after the frame's last input word. Control and configuration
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
power, and the trigger classifier was added. The autoencoder still misses its power targets, two
units of the small build's layout are not complete, and the classifier has not been laid out or
measured for power yet. Each miss is listed under known issues with its best figure.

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
  latents (`doc/dense_schedule.rst`). 8x6-bit multipliers with operand isolation and zero skip, so
  a multiplier whose activation is zero stays still for the frame.
- Stage controls registered one cycle ahead from the sequencer's view of the next cycle, as
  triplicated groups beside their loads (`doc/stage_control.rst`). Clock gates drive at most 256
  flops.
- Two weight banks of triplicated items with a background scrubber, a per-copy clock gate in every
  segment, and a bank swap only at a frame boundary.
- Triplicated registers that hold for long stretches (the I2C target, lane lock state, the frame
  counter, the fast-command decoder) clock each copy only when it differs from its next value, and
  the framer loads its output register once per frame (`doc/power.rst`).
- Fixed latency of 40 cycles, also after RESYNC, re-phase and fast RESET.
- I2C target (standard mode to Fast-mode Plus) with a 16-bit register address, counters, sticky
  flags and weight readback. The register map is in `sw/bae_regs.h`.
- Fast-command decoder for RESET, RESYNC and FRAME_ZERO with comma-free codes.

The interface is specified in `doc/interface.rst`, `doc/protection.rst` lists every protected
register, and `doc/design_review.rst` lists the review findings with the tests that cover them.
Test, coverage, netlist and power runs are described in `dv/README.rst`, the proofs in
`formal/README.rst`.

## Trigger classifier

The classifier (`bae_classifier`) taps the autoencoder's `link_word_o`, `link_sof_o` and
`link_valid_o` on the same clock. It checks each frame's sync pattern and CRC-8, takes the latents
as features, and evaluates every node of every depth-3 tree in parallel with the trees of the bank
named in the frame's own header, so a swap of the autoencoder's weights also swaps the trees. The
score is the bias plus one leaf per tree, saturated to 16 bits, and the frame triggers when
triggering is enabled and the score reaches the decision threshold. It sits on the same I2C bus at
its own address. The specification is `doc/classifier.rst` and the register map
`sw/bae_classifier_regs.h`.

```
  link_word_i, sof, valid
          |
  +-------v--------+  features, CRC, header  +----------------+  leaves  +-------------+
  | link receiver  |------------------------>| tree evaluator |--------->| score unit  |---> decision_o
  | count, sync,   |                         | all nodes at   |          | sum, bias,  |     valid, trigger,
  | CRC-8, cuts    |                         | once           |          | threshold   |     error, bank,
  +-------+--------+                         +-------^--------+          +------^------+     score, counter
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
make pnr         # layout of the small autoencoder, unit by unit, and a check of the flow's reports
make netlist-test  # upset case and start from X on the synthesized netlists
make power       # OpenSTA power at the typical corner from 1,000 shower-like frames
make test-long   # the top-level runs too long for CI
```

`make test-classifier` runs the classifier's cases alone. The tools are the ones of the IHP open
flow image: Verilator 5.052, slang, Yosys with the slang front end, Icarus Verilog, Verible and
Python 3 with NumPy.

## Measured results

Each figure names the make target that measured it, on the RTL of this revision unless its row
says otherwise. Release 1.0 means the RTL of that release, before the power changes. The runs
outside CI shared an 8-core machine with other work.

### Autoencoder

| figure | target | measured | make target |
|---|---|---|---|
| latency, last input word to first output word | exactly 40 cycles at full rate | 40 on every frame of every top-level case, both builds, apart from the frames that the specification allows 41 while the latest lane is lost (Latency) | `make test` |
| accuracy | bit-exact to the model on every frame | every output bit of every cycle matches the NumPy model in every case, both builds, no known failure | `make test` |
| upset tolerance, RTL | no corrupted frame, every flip corrected within 64 cycles | one flip every 200 cycles into every kind of protected group, stage controls included: no frame differs from the model, both builds | `make test` (case `upset_injection`) |
| upset tolerance, netlist | as for the RTL, on the synthesized copies | release 1.0 netlists. Small: 417 copies found, 232 flips over 2,543 frames, every frame bit-exact, worst correction 31 cycles. Large (Icarus replay of the RTL run, `dv/README.rst`): 579 copies found, as many as the RTL has, 181 flips into every kind of protected group, 1,143 frames bit-exact, worst correction 32 cycles, `UPSETS` as the model counts. Not run on this revision | `make netlist-test NETLIST_BUILDS="small large"` |
| power, typical corner, 1,000 shower-like frames | under 8 mW small, 25 mW large | on the netlist that placement starts from, ideal clock, no clock tree. Small: 8.22 mW (8.27 mW as synthesized), missed. Large: 41.56 mW on release 1.0, missed, not measured on this revision. Release 1.0 small: 9.19 mW | `make power` |
| timing, small build | 64 MHz, no negative setup slack (slow) or hold slack (fast) | as synthesized: setup +8.17 ns; after buffering: setup +7.93 ns slow, hold -0.018 ns fast before layout (ideal clock) | `make synth` |
| timing, large build | 64 MHz, no negative setup slack (slow) or hold slack (fast) | release 1.0: as synthesized setup -79.0 ns (unbuffered high-fanout nets); after buffering setup +3.54 ns slow, hold -0.064 ns fast before layout | `make synth` |
| triplicated copies kept by synthesis | every copy | small: 330 copies (7,176 flops), 213 of them clocked on change, each with its own gate. Large, release 1.0: 579 copies (60,987 flops) | `make synth` |
| layout, small build unit by unit | every net routed, no DRC violation, no negative setup or hold slack at slow and fast corners | six of eight units pass on release 1.0 (table below). The MAC array and the weight store are not complete (known issues) | `make pnr` |
| proofs: voters, sequencer recovery within 16 cycles, fixed latency | pass | 38 runs pass: 31 proof and cover tasks (every proof unbounded, by induction or PDR) and 7 simulation counterparts | `make formal` |
| coverage of lines and branches of the RTL, cover points of the test plan | 90% lines, 90% branches, every point hit | 95.7% of lines (683 of 714) and 97.2% of branches (246 of 253) over the unit and top-level runs of both builds; 117 of 117 cover points hit, none excluded | `make coverage` |
| mutants killed | 30 drawn, at most 2 waived | 30 rows: 25 killed by their tests, and rows 5, 28, 34, 60 and 61 survive and are proved equivalent to the unchanged RTL with Yosys, so none is waived | `make mutants` |

### Trigger classifier

| figure | target | measured | make target |
|---|---|---|---|
| latency, word 7 to decision | exactly 5 cycles on every frame | 5 on every decision of every case, both builds, including error and cut frames and after reset | `make test-classifier` |
| throughput | one frame every 8 cycles, none lost | back-to-back frames at full rate, every frame decided | `make test-classifier` (case `back_to_back`) |
| accuracy | every decision field bit-exact to the model | every field of every cycle matches the NumPy model in every case, both builds | `make test-classifier` |
| upset tolerance, RTL | no wrong decision, every flip corrected within 64 cycles | one flip every 200 cycles into every protected group, 144 flips in shower traffic with an autoencoder swap (small build), and random and directed flips in both builds: every decision matches, `UPSETS` counts every flip, and every flip is corrected within its bound (one cycle in a register, 32 cycles in a tree copy) | `make test-classifier` (cases `upset_injection`, `random_mix_upsets`, `flips_in_flight`, `upset_last_word`) |
| integration | both blocks bit-exact across an autoencoder swap | 2,856 decisions, the first bank-1 frame scored with the bank-1 trees | `make test-classifier` (case `autoencoder_swap`) |
| timing, small build | 64 MHz at both corners after buffering | as synthesized setup +7.96 ns; after buffering setup +8.27 ns slow, hold +0.023 ns fast (ideal clock) | `make synth` |
| timing, large build | 64 MHz at both corners after buffering | as synthesized setup -59.6 ns (unbuffered high-fanout nets); after buffering setup +6.62 ns slow, hold +0.023 ns fast (ideal clock) | `make synth` |
| size | | small 164,003 cells (80,567 of them synthesis buffers), 15,624 flops; large 374,038 cells, 30,048 flops; 222 triplicated copies kept in both | `make synth` |
| proofs | pass | 45 runs pass: tree-store voters at byte width for every segment kind (induction), recovery of the receiver and sequencer from any state (k-induction, depth 16), fixed latency (PDR, unbounded), each with its simulation counterpart | `make formal` |
| coverage | 90% lines, 90% branches, every point hit | 96.4% of lines (403 of 418) and 93.9% of branches (123 of 131); 38 of 38 cover points hit | `make coverage` |
| mutants killed | 20 drawn, at most 2 waived in the table | 20 rows: 18 killed, row 56 proved equivalent, row 43 waived (known issues) | `make mutants` |
| power, netlist upset test, layout | under 1 mW small, 2 mW large; as the autoencoder | not run yet (known issues) | |

### CI

`.ci/run` passes on this revision in 2,601 s (lint 16 s, elab 47 s, test 1,374 s, coverage 4 s,
formal 164 s, mutants 996 s), on 8 cores while two layouts and a power run shared the machine at a
load of 12 to 15. The previous landing's CI took 1,015 s on the same machine. The test step now
holds 117 autoencoder runs and 36 classifier runs, the formal step 83 runs and the mutant step 50
rows. The aim is about half an hour on 8 cores, and this run took longer under that load.

### Synthesis by unit

Cells, flops and area in um² of the small autoencoder on this revision, from `make synth`, which
keeps the units as separate modules so ABC maps one unit at a time. The large build's figures are
those of release 1.0 (the large build takes over an hour).

| unit | small cells | small flops | small area | large cells (release 1.0) | large flops (release 1.0) |
|---|---|---|---|---|---|
| input capture | 1,763 | 466 | 38,446 | 5,293 | 1,429 |
| sequencer | 621 | 111 | 10,055 | 717 | 129 |
| weight store | 38,031 | 6,267 | 630,177 | 509,148 | 58,827 |
| conv layer | 9,216 | 372 | 109,407 | 83,455 | 1,236 |
| dense layer | 16,443 | 631 | 195,065 | 264,258 | 2,336 |
| framer | 1,625 | 449 | 34,822 | 2,726 | 725 |
| I2C target | 3,311 | 427 | 50,255 | 4,788 | 625 |
| fast-command decoder | 474 | 75 | 7,441 | 474 | 75 |
| reset synchronizers | 40 | 12 | 802 | 40 | 12 |
| total | 71,529 | 8,810 | | 870,906 | 65,394 |

Buffers are 17,339 of the small build's cells. "After buffering" is the netlist timed again after
OpenROAD's `repair_design -pre_placement` has buffered the high-fanout nets, with wires from the
library's wire-load model, an ideal clock and no hold repair, as the flow does before it times a
placed design. Recovery and removal on the resets are left to layout.

### Layout by unit

The small autoencoder's netlist has over 40,000 cells, so `make pnr` lays it out unit by unit,
each unit with the block's SDC. A unit port between two units has 30% of the period as the budget
of the neighbouring unit. The exceptions are the resets, which come from the synchronizer's voter
and take its own clock-to-output, and the weight store's readback, which takes the I2C target's
own delays. Both are explained in `syn/constraint.sdc`. Figures in ns.

| unit | cells | routed, DRC | slow setup | slow hold | fast setup | fast hold | result | revision |
|---|---|---|---|---|---|---|---|---|
| reset synchronizers | 22 | yes, 0 | +9.88 | +0.21 | +10.24 | +0.19 | pass | release 1.0 |
| fast-command decoder | 459 | yes, 0 | +8.00 | +0.41 | +9.55 | +0.18 | pass | release 1.0 |
| sequencer | 584 | yes, 0 | +3.80 | +0.28 | +5.10 | +0.18 | pass | release 1.0 |
| framer | 2,552 | yes, 0 | +5.84 | +0.26 | +8.78 | +0.17 | pass | release 1.0 (changed since) |
| I2C target | 3,030 | yes, 0 | +4.75 | +0.34 | +5.47 | +0.18 | pass | release 1.0 |
| input capture | 2,604 | yes, 0 | +4.77 | +0.31 | +5.46 | +0.19 | pass | release 1.0 (changed since) |
| MAC array | | not complete | +0.93 after global routing | | | | miss | this |
| weight store | | not complete | -0.08 after global routing | | | | miss | this |

The MAC array and the weight store are placed at 25% utilization and 35% placement density
(`syn/config.mk`), the other units at 40% and the platform's density, and the reset synchronizers
and the fast-command decoder on a die of 160 um.

## Known issues

| issue | reason |
|---|---|
| Power misses both targets. The small build draws 8.22 mW on the netlist that placement starts from, against 8 mW. The large build has not been measured on this revision. | One attempt since release 1.0, measured on the small build by `make power`: the framer's output register loaded once per frame, input capture's stage groups merged and its lane state clocked on change (9.31 to 8.33 mW on the release netlist), and the dense layer's held activations (9.31 to 9.19 mW alone). The figure of 8.22 mW is the placement-start netlist of both changes together, against 8.27 mW on the netlist as synthesized. Most of what remains is datapath flops clocked in every cycle (2.7 mW), the MAC array's logic and buffers, and the copies of the sequencer and stage controls. The large build drew 41.56 mW on release 1.0 at the placement start, 35.5 mW of it in the MAC array, and its run takes over an hour per netlist, so it was not repeated. Its 192 dense multipliers should gain more from the held activations than the small build's 16. |
| The MAC array's layout is not complete. | Two attempts, both placed at 25% utilization. The first, on the release 1.0 MAC array at the platform's placement density of 65%, routed globally without overflow but had 8,927 detailed routing violations at 30% of the router's first iteration and was stopped. The second, on this revision's MAC array at 35% density, routed globally without overflow with setup slack +0.93 ns, and its detailed router went from 26,312 violations after the first iteration to 14,591 and 13,644 after the next two, nearly all spacing and shorts on Metal2, with 1.4 m of wire almost all on Metal2 and Metal3. It was still routing when this revision was committed. The next step is fewer wires into the array, for example a per-layer bank select in the store, which halves the weight wiring. |
| The weight store's layout is not complete. | Two attempts on the store's RTL of this revision (unchanged in logic since release 1.0). The release's recovery miss came from the SDC, which gave the store's `rst_ni` the chip reset's 5.0 ns input delay. It now takes the synchronizer's own 0.92 ns (1.0 ns), and recovery has +8.46 ns after global routing. The readback path then missed by 0.08 ns with 30% of the period on each side, and the readback ports now take the I2C target's own delays. In the second attempt, at 35% density, the worst path after global routing is the `upset_o` output at its 30% budget, -0.08 ns. The first attempt had 10,418 detailed routing violations at 40% of the first iteration and was stopped, and the second, at 35% density, had 19,899 at 80% of it and was still routing when this revision was committed, so the lower density did not help the store. |
| The framer and input capture changed after their layouts passed. | Their layouts in the table are from release 1.0 and were not repeated on this revision. |
| Fast-corner hold slack is -0.018 ns in the small build after buffering, before layout. | The path is a framer flop straight to the output port `link_word_o`, timed against an ideal clock with no hold repair. In the framer's layout, after clock-tree synthesis and hold repair, the fast-corner hold slack was +0.17 ns. |
| The large build is not laid out, and its synthesis and netlist figures are from release 1.0. | It is far past 40,000 cells, so the small build is the one laid out, unit by unit. `make synth` of the large build takes over an hour and was not repeated on this revision. |
| The netlist upset tests have not been run on netlists of this revision. | Both pass on the release 1.0 netlists. The large build's test is a replay in Icarus of the RTL run's inputs and flips, because Icarus cannot compile the top-level testbench and Verilator's front end does not finish on the large netlist (`dv/README.rst`). |
| The classifier has no power figure, no netlist upset test and no layout yet. | They follow in later work. Its synthesized small build has 164,003 cells, over the 40,000 above which the flow lays a block out by unit, and the tree store is about 88% of them. |
| `make synth` takes over an hour for the large autoencoder, and `make power` over an hour per netlist for it. | Most of synthesis is ABC mapping the weight store. Most of the power run is Icarus simulating 450,000 to 870,000 cells. |
| A write refused because frames in flight still use the old bank cannot be reached through the autoencoder's ports. | A swap follows its request within 8 cycles and two I2C commits are hundreds of cycles apart. The rule is checked in the sequencer unit test (`bank_in_use`), and that the dense layer reads no bank after the in-use window only in the MAC unit bench, whose bank contents change right after it. |
| `large/i2c_bank_load_fmplus` and `small/frame_counter_wrap` are not in `make test`. | They take about 30 and 4 minutes. `make test-long` runs them. `small/frame_counter_wrap` passes on this revision, and `large/i2c_bank_load_fmplus` was last run on release 1.0. |
| Some lines and branches of the RTL are never executed by a test and are not excluded. | Functions that run only while parameters are worked out (`group_size`, `group_count`, `segment_mask` and the kinds of `item_mask`) and the odd-count step of an adder tree that no build uses. `make coverage` lists them. |
| A stuck-closed clock gate of one weight copy is not part of a proof. | The store proof cuts the copies to cover every segment. The case is covered by the unit test `stuck_gate`. |
| Mutant row 32 plants its fault in code that exists only with assertions on. | It checks that an assertion fires, not that a test sees wrong data. `dv/mutants/draw.sh` now skips such blocks and every line of an assertion macro, and the row was kept as drawn. |
| Mutant row 43 of the classifier is waived. | It widens a padding slot of the tree store that nothing reads, and the equivalence proof cannot pair the extra flops, so it can be neither killed nor proved. |
| Some counter rules are checked only in unit tests or at one cycle. | The autoencoder's 16-bit lane-error and fast-command error counters saturate in the I2C unit test only, because at the top level they advance at most once per frame. Loss counting against a `LANE_ENABLE` write is checked in the cycle of the loss, not the cycle before. The classifier's `TRIGGERS` upper bytes and byte 3 of `FRAMES` are never non-zero in CI. |
| The classifier's integration case runs only on the small build, loads most trees by backdoor and gives the classifier an I2C master of its own. | The autoencoder's testbench master sees only the autoencoder's pull-down. The bias and threshold go over I2C, and `i2c_bank_load` writes and reads back a whole bank over the bus. |
| `.ci/run` took 2,601 s on 8 cores, over the aim of about half an hour. | The run shared the machine with two layouts and a power run at a load of 12 to 15, and the classifier added 36 test runs, 45 formal runs and 20 mutant rows. It was not timed on an idle machine. On a 2-core machine it would come near the 120-minute limit, so the test and mutant steps need trimming before the machine shrinks. |
| With `BAE_ASSERTIONS_ON`, Verilator `-Wall` reports SYNCASYNCNET on the reset nets. | The `disable iff` of the assertion macro reads the asynchronous reset. Lint runs without assertions. |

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
                   |  lane status    phase, records  |  weights                  |
          +--------+----------------------------------+------------------------+--------+
          |             layer sequencer (TMR phase, FSM, records, bank swap)             |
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
  latent accumulators every cycle, with zero-skip and a clock gate per layer.
- Two weight banks of triplicated items with a background scrubber, a per-copy clock gate in every
  segment, and a bank swap only at a frame boundary.
- Fixed latency of 40 cycles, also after RESYNC, re-phase and fast RESET.
- I2C target (standard mode to Fast-mode Plus) with a 16-bit register address, counters, sticky
  flags and weight readback. The register map is in `sw/bae_regs.h`.
- Fast-command decoder for RESET, RESYNC and FRAME_ZERO with comma-free codes.

The interface is specified in `doc/interface.rst`, and `doc/design_review.rst` lists the review
findings with the tests that cover them.

## Running

```
make lint        # Verilator -Wall and slang on both builds
make elab        # Yosys: no unintended latch, loop, undriven or multiply driven net
make test        # unit tests and every top-level case on both builds
make formal      # SymbiYosys proofs and their Verilator counterparts
make mutants     # one-line faults from dv/mutants/mutants.tsv against their tests
make synth       # OpenROAD flow synthesis of both builds (outside CI)
make test-long   # the top-level runs too long for CI
make ci          # everything CI runs (.ci/run calls this)
```

The tools are the ones of the IHP open flow image: Verilator 5.052, slang, Yosys with the slang
front end, Icarus Verilog, Verible and Python 3 with NumPy.

## Measured results

Each figure names the make target that measured it. The synthesis figures come from runs on the
RTL a few changes before this revision (before the clock-gate enables opened during reset and the
vote cell's attribute changed); `make synth` has not been rerun since.

| figure | target | measured | make target |
|---|---|---|---|
| latency, first input word to first output word | exactly 40 cycles at full rate | 40 on every frame of every top-level case, both builds | `make test` |
| accuracy | bit-exact to the model on every frame | every output bit of every cycle matches the NumPy model in every passing case | `make test` |
| upset tolerance | no corrupted frame, every flip corrected within 64 cycles | one flip every 200 cycles over 2,543 frames (small) and 1,143 frames (large): no frame differs, worst correction 32 cycles (weights) and 1 cycle (registers) | `make test` (case `upset_injection`) |
| power, typical corner, 1,000 shower-like frames | under 25 mW large, 8 mW small | not measured | none yet |
| synthesis, small build | 64 MHz, no negative slack | 106,271 cells, 8,444 flops; setup +5.35 ns slow, +9.48 ns fast; hold +0.19 ns slow, +0.01 ns fast (before layout, ideal clocks) | `make synth` |
| synthesis, large build | 64 MHz, no negative slack | 792,701 cells, 64,324 flops; setup -227.9 ns slow, -90.8 ns fast; hold -0.027 ns fast (before layout, unbuffered nets) | `make synth` |
| triplicated copies kept by synthesis | every copy | 321 copies small, 366 large, all intact | `make synth` |
| proofs: voter, sequencer recovery within 16 cycles, fixed latency | pass | 18 proofs and 7 simulation runs pass; all proofs unbounded (induction or PDR), covers to depth 80 | `make formal` |
| mutants killed | 30 drawn, at most 2 waived | 28 killed; rows 5 and 28 survive and are waived as equivalent (`dv/mutants/waivers.tsv`) | `make mutants` |
| CI run time | about ten minutes | about 70 minutes: lint to test-top 16 minutes, formal 6, mutants 48, measured step by step on 8 cores alongside other runs | `make ci` |

## Known issues

| issue | reason |
|---|---|
| Power is not measured. | The OpenSTA power run with activity from 1,000 shower-like frames is not built yet. |
| The large build misses 64 MHz before layout by 228 ns at the slow corner. | Decodes of the sequencer phase fan out to about 4,800 loads in the dense layer and clock-gate outputs to 300 to 800 loads, with no buffering before placement. The decodes need replicated registers near their loads. One synthesis attempt so far. |
| Fast-corner hold on `link_word_o` is -0.027 ns in the large build before layout. | Ideal clocks; not yet through clock-tree synthesis and hold repair. |
| Layout (`make pnr`), the netlist test and the start-from-X netlist check are not run. | Release steps; the flow's layout settings in `syn/config.mk` have not been exercised. |
| The weight-store voter proof covers three segments (bank 0 segment 0, bank 1 segments 10 and 30) with the rest cut. | A proof of the whole store did not finish within several minutes with either engine. The simulation counterpart covers the whole store. |
| Coverage (lines, branches and cover points) is not measured. | The coverage target is not built yet. |
| CI takes about 70 minutes against the aim of ten minutes. | Each mutant rebuilds its testbenches in a fresh copy of the tree, and the top-level suite builds two Verilator testbenches. |
| `make synth` takes about 90 minutes for the large build. | Most of it is ABC's default script on 800,000 cells. |
| A write refused because frames in flight still use the old bank cannot be reached through the ports. | A swap follows its request within 8 cycles and two I2C commits are hundreds of cycles apart. The rule is checked in the sequencer unit test (`bank_in_use`). |
| `large/i2c_bank_load_fmplus` is not in `make test`. | It takes 25 to 45 minutes; `make test-long` runs it, and it passed on this revision. |
| With `BAE_ASSERTIONS_ON`, Verilator `-Wall` reports SYNCASYNCNET on the reset nets. | The `disable iff` of the assertion macro reads the asynchronous reset. Lint runs without assertions. |

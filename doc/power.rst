=====
Power
=====

Most of the power of Baelo-AE goes into flops that are clocked in every cycle. With shower-like
input most channels are zero, and the multipliers see isolated operands whenever their activation
is zero. The MAC array therefore also skips the pipeline registers of a stage in the cycles in
which that stage can only receive zeros, and the dense layer shares its weight select registers
between rows wherever the load limit allows it. The dense layer holds each group of activations for
a frame slot, so its multipliers change only their weights. Triplicated registers that hold for
long stretches clock each copy only when its next value differs from what it holds.

Zero skip in the MAC array
==========================

A stage of the MAC array loads its pipeline register only when a nonzero value can arrive. Beside
each gated register group sits a one-flop live flag, clocked in every cycle, that says whether the
group was loaded in the previous cycle. The stage below reads a group whose flag is clear as zero,
so a skipped register may keep a stale value without harm.

.. list-table::
   :header-rows: 1
   :widths: 24 40 36

   * - Register
     - Loaded when
     - Read by the next stage as
   * - Conv products, per clock gate
     - The frame is valid and a tap of the gate's slots has a nonzero activation
     - The pair sums, or zero if the gate's live flag is clear
   * - Conv adder tree
     - The frame is valid and an issue gate was live
     - The tree sum, or zero for the requantization if the tree was skipped
   * - Dense first adder levels, per activation group
     - A select line of the group is set and one of its P activations is nonzero
     - The tree sum, or zero if the group's live flag is clear
   * - Dense row sums, per activation group
     - The group's first adder levels were loaded
     - The accumulator input, or zero if the group's live flag is clear
   * - Dense accumulators, per latent step
     - The accumulator restarts or the row sum it takes is live
     - The latent requantization, as before

The accumulator must load on every restart, because it may still hold the previous frame's sum.
The results stay bit-exact and the latency does not change, because a skipped stage would only
have loaded zeros. Assertions check that the products are zero in every skipped cycle.

The live flags are datapath state and are not triplicated. A flipped flag either drops one sum or
lets one stale sum through, so it damages only the frame in flight, like any other upset in the
datapath.

With shower traffic a dense cycle often has all of its activations at zero, because ReLU clears
the negative conv outputs as well. The conv layer gains less, because a group of slots is skipped
only when every tap of every slot in it reads zero.

Weight select groups
====================

The dense layer's weight select was one triplicated group per latent row. A row of the small
build has 12 weight multiplexers per select line, so the rows now share a group up to the limit of
about a hundred loads that applies to every stage control. The small build has one group of eight
rows (96 loads) where it had eight groups, which removes 336 flops. The large build keeps one group
per row (72 loads). With the held activations below, the select lines are AND gates of voted phase
and record lines, as the Dense schedule document describes.

Held activations in the dense layer
===================================

The dense layer used to form an outer product, so every live multiplier saw a new activation and a
new weight in every cycle. It now holds each group of P activations for a frame slot in a register
of the conv layer, and each multiplier steps through the weights of the eight latents of its half,
as the Dense schedule document describes. A multiplier changes only its weight, and one whose
activation is zero holds both operands for the whole frame. The multipliers and adder trees keep
their number and size, the latents are ready 7 cycles later, and the framer's shorter buffer wait
keeps the latency at 40 cycles.

The change adds the activation registers (8 groups of P activations, loaded once a frame each, so
they load as many flops per cycle as the single register they replace), a small rotating select in
front of each accumulator, a copy of the late weights and of the dense shift that keeps every bank
read inside the bank-in-use window, and one gate and live flag per activation group or latent step.
A first version gave each new gate and select its own triplicated register and drew more than
before, because a copy flop clocked in every cycle costs about 3.5 uW in this build. The dense
layer now takes every control from the AND of a voted phase line and a voted record line, so it
holds 22 control bits in the small build where it held 24.

Held registers clocked on change
================================

A triplicated register that holds its value still clocks all three copies in every cycle.
``bae_tmr_reg`` therefore has a parameter, ``CLOCK_ON_CHANGE``, that puts each copy behind its own
clock gate with the enable ``copy_q != d_i``, computed from that copy alone inside the copy's kept
hierarchy. A copy is clocked exactly when its next value differs from what it holds, so after
every edge it holds ``d_i`` of the cycle before, as a plain copy does. How this survives upsets in
the copies, the gates and the comparators is described in the Upset protection document, section
Clocked on change.

A gate costs about as much clock power as one flop, and the comparator adds an XOR per bit, so the
parameter is set only on wide registers that hold most of the time.

.. list-table:: Registers clocked on change
   :header-rows: 1
   :widths: 22 40 12 26

   * - Unit
     - Register
     - Bits (small, large)
     - Changes with
   * - I2C target
     - Line state (glitch filters, SCL and SDA history)
     - 23, 23
     - Bus activity
   * - I2C target
     - Byte state (phase, bit count, shift register, ACK, pointer)
     - 32, 32
     - SCL edges, START and STOP
   * - I2C target
     - Register file (lane enables, sticky flags, counters and snapshots)
     - 86, 152
     - Writes, counted events, low-byte reads, clears
   * - Output framer
     - Frame counter
     - 16, 16
     - Every frame
   * - Fast-command decoder
     - Lock, word count and reset count
     - 8, 8
     - Hunting, invalid words, a RESET
   * - Fast-command decoder
     - Pending effects, effects and invalid flag
     - 5, 5
     - Commands and invalid words
   * - Input capture
     - Lock state of a lane (state, offset, hunt run, skip flag, bad-header and bad-frame counts,
       frame-bad flag), one group per lane
     - 19, 19
     - Hunting, bad headers, bad frames
   * - Input capture
     - Sampled lane enables and good flags
     - 2, 6
     - Lane errors, lane enable writes, lock losses

The decoder's lock, word count and reset count used to be three registers, and its strobes three
more. Each set is now one group, so that every gate serves several flops. The sequencer and the
stage controls keep plain copies. The stage controls change in most cycles, and the sequencer keeps
plain copies so that its recovery proof needs no model of the gate latches.

The gated copies take their reset value from the asynchronous reset alone, because the gates stay
closed while the reset is asserted. A simulation must therefore give the reset a falling edge after
time zero, as every testbench here does.


Results
=======

``make power`` measures each build on the netlist that placement starts from: the netlist of
``make synth`` after the flow's buffer removal and ``repair_design``, in its pre-placement mode.
The activity comes from an Icarus run of that netlist over 1,000 frame slots of shower traffic,
which the model checks bit for bit, and OpenSTA reports the power at the typical corner. The
netlist as synthesized, with the buffers of ABC, is measured the same way beside it. Both have an
ideal clock, so they leave out the clock tree of layout, and neither has extracted wires. How the
netlists are made and measured is described in the Top-level verification document, section
Power.

The figures are of the release 1.0 RTL, before the power changes that follow it. Clock is the
dynamic power that remains when every data pin is held still, and data is the rest.

.. list-table:: Totals (mW)
   :header-rows: 1
   :widths: 12 22 16 10 10 10 10 10

   * - Build
     - Netlist
     - Target
     - Cells
     - Total
     - Clock
     - Data
     - Requirement
   * - small
     - placement start
     - ``make power-small``
     - 60,785
     - 9.19
     - 4.65
     - 4.52
     - 8
   * - small
     - as synthesized
     - ``make power-small``
     - 70,920
     - 9.31
     - 4.65
     - 4.64
     - 8
   * - large
     - placement start
     - ``make power-large``
     - 448,280
     - 41.56
     - 16.71
     - 24.76
     - 25

Budget per unit, small build
----------------------------

Each cell is counted in the unit its hierarchical name starts with, and a buffer that
``repair_design`` inserted in the unit of the nearest named cell it drives.

.. list-table:: Power per unit at the placement start (mW)
   :header-rows: 1
   :widths: 24 10 10 10 10 12

   * - Unit
     - Cells
     - Total
     - Clock
     - Data
     - Share
   * - MAC array
     - 24,058
     - 5.76
     - 2.01
     - 3.74
     - 63%
   * - Input capture
     - 2,067
     - 1.51
     - 1.13
     - 0.38
     - 16%
   * - Output framer
     - 2,102
     - 0.85
     - 0.64
     - 0.21
     - 9%
   * - Sequencer
     - 506
     - 0.46
     - 0.41
     - 0.05
     - 5%
   * - Weight store
     - 28,253
     - 0.30
     - 0.25
     - 0.04
     - 3%
   * - Fast-command decoder
     - 451
     - 0.25
     - 0.14
     - 0.10
     - 3%
   * - Reset synchronizers
     - 32
     - 0.05
     - 0.05
     - 0.00
     - 1%
   * - I2C target
     - 3,316
     - 0.02
     - 0.02
     - 0.00
     - 0%
   * - Total
     - 60,785
     - 9.19
     - 4.65
     - 4.52
     - 100%

Budget per unit, large build
----------------------------

.. list-table:: Power per unit at the placement start, large build (mW)
   :header-rows: 1
   :widths: 24 10 10 10 10 12

   * - Unit
     - Cells
     - Total
     - Clock
     - Data
     - Share
   * - MAC array
     - 181,471
     - 35.51
     - 12.08
     - 23.40
     - 85%
   * - Input capture
     - 5,206
     - 3.57
     - 2.75
     - 0.81
     - 9%
   * - Output framer
     - 3,400
     - 1.27
     - 0.93
     - 0.34
     - 3%
   * - Sequencer
     - 580
     - 0.52
     - 0.47
     - 0.05
     - 1%
   * - Weight store
     - 252,325
     - 0.38
     - 0.26
     - 0.05
     - 1%
   * - Fast-command decoder
     - 452
     - 0.25
     - 0.14
     - 0.10
     - 1%
   * - Reset synchronizers
     - 32
     - 0.05
     - 0.05
     - 0.00
     - 0%
   * - I2C target
     - 4,814
     - 0.02
     - 0.02
     - 0.00
     - 0%
   * - Total
     - 448,280
     - 41.56
     - 16.71
     - 24.76
     - 100%

Budget per cell class, small build
----------------------------------

.. list-table:: Power per cell class at the placement start (mW)
   :header-rows: 1
   :widths: 24 10 10 10 10 12

   * - Class
     - Cells
     - Total
     - Clock
     - Data
     - Share
   * - Flops outside the copies
     - 1,422
     - 3.08
     - 2.43
     - 0.66
     - 34%
   * - Combinational logic
     - 41,414
     - 2.32
     - 0.00
     - 2.32
     - 25%
   * - Flops of the triplicated copies
     - 7,260
     - 2.07
     - 1.84
     - 0.23
     - 23%
   * - Buffers and inverters
     - 9,435
     - 1.31
     - 0.00
     - 1.31
     - 14%
   * - Clock gates
     - 224
     - 0.39
     - 0.38
     - 0.01
     - 4%
   * - Tie cells
     - 1,030
     - 0.00
     - 0.00
     - 0.00
     - 0%
   * - Total
     - 60,785
     - 9.19
     - 4.65
     - 4.52
     - 100%

Budget per cell class, large build
----------------------------------

.. list-table:: Power per cell class at the placement start, large build (mW)
   :header-rows: 1
   :widths: 24 10 10 10 10 12

   * - Class
     - Cells
     - Total
     - Clock
     - Data
     - Share
   * - Combinational logic
     - 308,260
     - 13.88
     - 0.00
     - 13.84
     - 33%
   * - Flops outside the copies
     - 4,407
     - 13.04
     - 10.50
     - 2.54
     - 31%
   * - Buffers and inverters
     - 72,668
     - 7.91
     - 0.00
     - 7.90
     - 19%
   * - Flops of the triplicated copies
     - 60,987
     - 5.77
     - 5.27
     - 0.47
     - 14%
   * - Clock gates
     - 240
     - 0.95
     - 0.94
     - 0.01
     - 2%
   * - Tie cells
     - 1,718
     - 0.00
     - 0.00
     - 0.00
     - 0%
   * - Total
     - 448,280
     - 41.56
     - 16.71
     - 24.76
     - 100%

Where the power goes
--------------------

In the small build the buffer removal saves less than the 1.50 mW that ABC's buffers drew. The
placement start has 16,861 buffers fewer and 6,111 new ones, and its buffers and inverters draw
1.31 mW against 1.56 mW as synthesized. The cells that drove ABC's buffers now drive their loads
themselves, and the switching power of the logic and the flops rises by 0.12 mW. The total falls
by 0.12 mW, to 9.19 mW, which still misses the 8 mW target.

Half of the small build's power is clock power in flops and gates, 4.65 mW, and it is the same
in both netlists. The flops outside the copies draw a third of the total (3.08 mW, 2.43 mW of it
clock). They are the MAC array's pipeline, input capture and the framer's buffer and shift
register, and they are clocked in every cycle. The copies of the sequencer, the stage controls
and the lane state reload in every cycle as well and draw most of the 1.84 mW of copy flop clock
power. The data power, 4.52 mW, is mostly the MAC array's (3.74 mW). The weight store holds
nearly half of the cells but draws 0.30 mW, because its copies are clocked only when a segment is
written or scrubbed.

The large build draws 41.56 mW at the placement start against its target of 25 mW, 29.71 mW of
it internal and 11.76 mW switching power. The MAC array draws 35.5 mW of it (85%), 23.4 mW as
data power and 12.1 mW as clock power. By cell class the logic draws 13.9 mW, the 4,407 flops
outside the copies 13.0 mW (10.5 mW of it clock), the buffers and inverters 7.9 mW and the copy
flops 5.8 mW. The flops outside the copies are 7% of the flops and draw almost a third of the
power, most of them in the MAC array's pipeline. Gating that pipeline further and cutting the data
power of the multipliers and adder trees are therefore where the large build has to find the
17 mW by which it misses its target. The weight store holds more than half of the cells and draws
0.38 mW.

The large build's netlist as synthesized was still running when these figures were written. The
last figure as synthesized, on the RTL before the power changes, was 66.6 mW, of which the MAC
array drew 57.0 mW (43.7 mW as data power) and ABC's 464,626 buffers 28.8 mW. How much of the
difference comes from the buffer removal and how much from the power changes will show when the
netlist as synthesized of this RTL has been measured.

Steps of the power changes
--------------------------

The tables below come from ``make power POWER_BUILDS=small`` on the netlist as synthesized, as
that target measured it before the placement start was added. Each column is the same target on
the RTL of that step: *Before* without any of the changes above, *Skip* with zero skip and select
groups, and *Held* with the held registers clocked on change as well. Clock and data are split as
above, for the last step. The split of the first run into cell classes was summed from OpenSTA's
power per instance with the same class rules.

.. list-table:: Power per unit, small build, as synthesized (mW)
   :header-rows: 1
   :widths: 28 15 15 15 14 13

   * - Unit
     - Before
     - Skip
     - Held
     - Clock
     - Data
   * - MAC array
     - 8.058
     - 5.823
     - 5.823
     - 2.014
     - 3.806
   * - Input capture
     - 1.522
     - 1.522
     - 1.522
     - 1.126
     - 0.395
   * - I2C target
     - 1.465
     - 1.465
     - 0.025
     - 0.023
     - 0.001
   * - Output framer
     - 0.973
     - 0.973
     - 0.828
     - 0.640
     - 0.188
   * - Sequencer
     - 0.458
     - 0.458
     - 0.458
     - 0.406
     - 0.052
   * - Fast-command decoder
     - 0.394
     - 0.394
     - 0.265
     - 0.143
     - 0.122
   * - Weight store
     - 0.331
     - 0.333
     - 0.335
     - 0.251
     - 0.076
   * - Reset synchronizers
     - 0.050
     - 0.050
     - 0.050
     - 0.050
     - 0.000
   * - Total
     - 13.250
     - 11.017
     - 9.305
     - 4.651
     - 4.641

.. list-table:: Power per cell class, small build, as synthesized (mW)
   :header-rows: 1
   :widths: 36 16 16 16 16

   * - Cell class
     - Cells (held)
     - Before
     - Skip
     - Held
   * - Flops of triplicated copies
     - 7,260
     - 5.076
     - 3.815
     - 2.076
   * - Other flops
     - 1,422
     - 3.917
     - 3.080
     - 3.080
   * - Logic
     - 45,760
     - 2.321
     - 2.252
     - 2.256
   * - Buffers
     - 17,194
     - 1.503
     - 1.500
     - 1.501
   * - Clock gates
     - 224
     - 0.433
     - 0.370
     - 0.393

Clocking the held registers on change took the I2C target from 1.465 to 0.025 mW, the framer's frame
counter saved 0.145 mW and the fast-command decoder 0.129 mW. The 18 new gates and their comparators
add about 1,900 cells, which draw 0.023 mW in the gates and little in the logic, because the
comparators toggle only when a register changes. ``make synth-small`` gave 71,860 cells and 8,682
flops on the RTL of this step, against 69,958 cells and 8,682 flops before it and 71,529 cells and
9,014 flops before zero skip. The weight store was not changed, and its figure moved by 0.002 mW
between synthesis runs. With two later fixes of the register file's read data, the release 1.0 RTL
synthesizes to 70,920 cells.

Held activations
----------------

The table below gives ``make power-small`` (activity from the Icarus run, checked by the model) on
the released RTL and on three steps of the held-activation schedule: *First* with a triplicated
enable or select register for every new gate and select, *Lines* with the dense layer's controls
taken from phase and record lines, and *Cut* with the weight multiplexer lines of each multiplier
cut while its activation is zero and the record lines clocked on change. Power is in mW.

.. list-table:: Held activations, small build (mW)
   :header-rows: 1
   :widths: 30 14 14 14 14

   * - Unit or figure
     - Before
     - First
     - Lines
     - Cut
   * - MAC array, total
     - 5.823
     - 6.376
     - 5.865
     - 5.661
   * - MAC array, clock
     - 2.014
     - 2.549
     - 2.124
     - 2.059
   * - MAC array, data
     - 3.806
     - 3.823
     - 3.737
     - 3.599
   * - Output framer
     - 0.828
     - 0.872
     - 0.872
     - 0.872
   * - Total
     - 9.309
     - 9.901
     - 9.385
     - 9.191
   * - Cells, flops (``make synth-small``)
     - 70,920, 8,682
     - 72,994, 9,017
     - 71,759, 8,894
     - 71,232, 8,894

The schedule saves 0.21 mW of data power in the small build's MAC array, while the clock power of
the array rises by 0.05 mW with the added gates, live flags and activation registers, so the array
draws 5.66 mW where it drew 5.82 mW. The framer's second lane-error flag and its strobe add 0.04 mW. The
small build draws 9.19 mW and still misses its target of 8 mW. The small build has only two
activations per group and 16 dense multipliers, so most of its MAC power lies in the conv layer,
the trees, the accumulators and the weight multiplexers. The large build has 192 dense multipliers
and should gain more, but its power was not measured on this revision.

Where the rest goes
===================

A third of what remains goes into the datapath flops (3.08 mW, 2.43 mW of it clock), which sit
in the MAC array's pipeline, in input capture and in the framer's buffer. The
copies of the sequencer, the stage controls and the lane state still reload in every cycle and draw
most of the 1.84 mW of copy flop clock power that is left. The stage controls change in most
cycles, so gating them would save little, and the sequencer would need its recovery proof to model
the gate latches first.

Input capture and framer
========================

After the held registers, input capture and the framer still clocked most of their flops in every
cycle. Four changes cut that, and each keeps every output word and the latency of 40 cycles exactly
as before.

The framer's output shift register took the frame due next at the send decision and then shifted
it by one word in every cycle while the frame was sent. It is now an output register that loads
once per frame, behind the gate of the send strobe, and the voted word count picks the word that
goes to the link. The load multiplexers and load select groups are gone, and the three buffer
entries decode their gate enables from the voted write strobe and pointer instead of keeping a
group each.

Input capture had one triplicated group for each select and gate enable: the 16 calibration select
lines, the first-word flag, the operand strobe, and the gate enables of the eight capture slots and
of each lane's operands (12 groups of 27 bits in the small build, 14 of 29 in the large). A single
group of 6 bits now holds the valid bit, bank and step of the word stage and the operand strobe,
and the lines and enables are decoded from its voter (Stage control document, section Groups of
input capture and framer).

The lock state of each lane and the sampled lane enables and good flags hold while the lanes are
locked and clean, so both are now clocked on change (section Held registers clocked on change).
Of the lane state only the word count, which moves in every cycle, still reloads its copies at
every edge.

The deskew delay of a lane (32 flops) loads only while the lane is deskewed and in the cycle
before each phase 0, behind a clock gate whose enable comes from the sequencer's voted deskew and
next view. A deskew changes only at phase 0, so the delay holds the previous aligned word whenever
it is selected, and an assertion in input capture checks this. The clean lane of the small build's
power run is never deskewed, so its delay loads once per frame.

Input capture also takes only the calibration shifts of the two banks (``bae_bank_calib_t``)
instead of both whole banks. This saves no power, but the unit's ports in the small build fall
from 2,281 to 293 pins.

The table gives ``make power-small`` on the RTL before and after these changes, each on its own
``make synth-small`` netlist, with the activity of the Results section. Clock and data are split as
there.

.. list-table:: Power of input capture and framer, small build (mW)
   :header-rows: 1
   :widths: 28 12 12 12 12 12 12

   * - Unit
     - Before
     - Clock
     - Data
     - After
     - Clock
     - Data
   * - Input capture
     - 1.522
     - 1.126
     - 0.395
     - 0.970
     - 0.599
     - 0.370
   * - Output framer
     - 0.828
     - 0.640
     - 0.188
     - 0.422
     - 0.257
     - 0.165
   * - Whole block
     - 9.309
     - 4.651
     - 4.644
     - 8.327
     - 3.741
     - 4.572

The small build drops from 9.309 to 8.327 mW and still misses its target of 8 mW. Input capture
saves 0.552 mW and the framer 0.406 mW, most of it clock power, and the copy flops of the whole
block draw 1.552 mW where they drew 2.076 mW. The model checked both runs bit for bit over 1,100
frames, and the 1,098 frames with a good lane had a latency of 40 cycles. The other units moved by
at most 0.021 mW between the two netlists, although their RTL did not change.

``make synth-small`` gave 71,467 cells and 8,598 flops after the change, against 70,920 cells and
8,682 flops before it. Input capture went from 2,131 cells and 529 flops to 1,763 and 466, and the
framer from 1,694 cells and 466 flops to 1,556 and 445. The weight store and the dense layer came
out 1,049 cells larger in the second run with the same RTL. The copy check found 348 copies, 210
of them gated, where it found 417 and 204. The large build was neither synthesized nor measured
with these changes.

Both changes together
---------------------

With the held activations and the input capture and framer changes together, ``make power-small``
on this revision gives 8.22 mW on the netlist that placement starts from and 8.27 mW on the
netlist as synthesized, against 9.19 mW and 9.31 mW on the release 1.0 RTL (Results). The MAC
array draws 5.69 mW, input capture 0.97 mW, the framer 0.49 mW and the sequencer 0.46 mW. The small
build still misses its target of 8 mW, and the large build was not measured on this revision.

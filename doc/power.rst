=====
Power
=====

Most of the power of Baelo-AE goes into flops that are clocked in every cycle. With shower-like
input most channels are zero, and the multipliers see isolated operands whenever their activation
is zero. The MAC array therefore also skips the pipeline registers of a stage in the cycles in
which that stage can only receive zeros. The dense layer holds each group of activations for a
frame slot, so its multipliers change only their weights, and in the large build each row of the
array picks multiples of its held activations with the digits of its offset weights. Triplicated
registers that hold for long stretches clock each copy only when its next value differs from what
it holds.

The figures below that are called "this revision" were measured before the sequencer's deskew
rule and the I2C input filter were last changed. Those changes leave the MAC array, the weight
store, input capture and the classifier's data path as they were, and moved the totals by about
0.01 mW. The figures of the RTL as it stands are in the README, table Measured results: 7.539 mW
small and 26.265 mW large, 0.999 mW and 1.876 mW for the two classifier builds, each at the
placement start (``make power``).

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
   * - Conv sums, per clock gate
     - The frame is valid and a tap of the gate's slots has a nonzero activation
     - The requantization, or zero if the gate's live flag is clear
   * - Conv requantization
     - The frame is valid and an issue gate was live
     - The activation register, or zero if the requantization was skipped
   * - Conv activations, per activation group
     - The group's phase, unless it holds zeros and would load zeros
     - The dense multipliers for a frame slot
   * - Dense row sums at issue, per activation group
     - A select line of the group is set and one of its P activations is nonzero
     - The held row sum, or zero if the group's live flag is clear
   * - Dense held row sums, per activation group
     - The group's row sums at issue were loaded
     - The accumulator input, or zero if the group's live flag is clear
   * - Dense accumulators, per latent step
     - The accumulator restarts or the row sum it takes is live
     - The latent requantization, as before

The accumulator must load on every restart, because it may still hold the previous frame's sum.
The results stay bit-exact and the latency does not change, because a skipped stage would only
have loaded zeros. Assertions check that the sums are zero in every skipped cycle.

The live flags are datapath state and are not triplicated. A flipped flag either drops one sum or
lets one stale sum through, so it damages only the frame in flight, like any other upset in the
datapath.

With shower traffic a dense cycle often has all of its activations at zero, because ReLU clears
the negative conv outputs as well. The conv layer gains less, because a group of slots is skipped
only when every tap of every slot in it reads zero.

Weight select groups
====================

In release 1.0 the latent rows of the dense layer shared their weight select groups. The select
had been one triplicated group per row, and a row of the small build has 12 weight multiplexers
per select line, so the rows shared a group up to the limit of about a hundred loads that applies
to every stage control. In the small build one group of eight rows (96 loads) took the place of
eight groups, which removed 336 flops, and the large build kept one group per row (72 loads). The
held activations below replaced these groups. The select lines are now AND gates of voted phase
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

The figures are of the release 1.0 RTL. It holds the zero skip, the weight select groups and the
held registers clocked on change, but not the held activations or the later changes. Clock is the
dynamic power that remains when every data pin is held still, and data is the rest.

.. list-table:: Totals (mW)
   :header-rows: 1
   :widths: 12 22 16 10 10 10 10 10

   * - Build
     - Netlist
     - Make target
     - Cells
     - Total
     - Clock
     - Data
     - Target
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

The large build's netlist as synthesized was not measured on this RTL, because its run had not
finished when these figures were taken. The last figure as synthesized, on the RTL before the power
changes, was 66.6 mW, of which the MAC array drew 57.0 mW (43.7 mW as data power) and ABC's 464,626
buffers 28.8 mW. How much of the difference comes from the buffer removal and how much from the
power changes is therefore not known.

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
draws 5.66 mW where it drew 5.82 mW. The framer's second lane-error flag and its strobe add
0.04 mW. The small build draws 9.19 mW and still misses its target of 8 mW. The small build has
only two activations per group and 16 dense multipliers, so most of its MAC power lies in the conv
layer, the trees, the accumulators and the weight multiplexers. The large build has 192 dense
multipliers and should gain more. It was not measured at this step, and section Large build before
the issue-cycle sums gives its power with this change and the next.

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
of them gated, where it found 417 and 204. The large build was not measured at this step, and
section Large build before the issue-cycle sums gives it with both changes.

Both changes together
---------------------

With the held activations and the input capture and framer changes together, ``make power-small``
on this revision gives 8.22 mW on the netlist that placement starts from and 8.27 mW on the
netlist as synthesized, against 9.19 mW and 9.31 mW on the release 1.0 RTL (Results). The MAC
array draws 5.69 mW, input capture 0.97 mW, the framer 0.49 mW and the sequencer 0.46 mW. The small
build still misses its target of 8 mW. Section Large build before the issue-cycle sums gives the
large build with both changes.

Sums in the issue cycle
=======================

The conv layer used to register the products of each slot as five pair sums (75 flops a slot)
and to add them up in the next cycle. These registers were clocked in nearly every cycle of a valid
frame, because a slot is skipped only when all nine of its taps read zero. The layer now adds the
whole tree in the cycle in which the products are formed and registers the 18-bit sum of each
slot. The next cycle requantizes the sum into an 8-bit register, and the activation group loads
from that register in the same cycle as before. A slot therefore holds 26 pipeline flops where it
held 93. The requantization reads the conv shift one cycle earlier, at age 10 + *g*, still inside
the bank-in-use window, and ``u_result_bank`` now decodes the bank of that stage.

The dense rows of the large build did the same with their first two adder levels (48 flops a row).
A row now adds all of its P products in the issue cycle and registers the 18-bit row sum, which is
held for one more cycle as before, so the accumulators take it at the same age. The small build's
rows have two products each and keep their registers.

An activation group of the conv layer that holds zeros and would load zeros again is no longer
clocked. The dense multipliers read the same values either way.

The schedule, the stage controls, the clock gates and their enable registers are unchanged, and so
are the results and the latency of 40 cycles. The issue stage of both layers now holds a
multiplier and a whole adder tree, so its paths are longer than before. The conv and dense layers
take the tree from one module, ``bae_adder_tree``, which adds neighbours pairwise as both layers
did before.

The table gives ``make power-small`` on the placement start before and after this change, each on
its own ``make synth-small`` netlist with the activity of the Results section. The model checked
both runs bit for bit over 1,100 frames, and the 1,098 frames with a good lane had a latency of 40
cycles.

.. list-table:: Sums in the issue cycle, small build, placement start (mW)
   :header-rows: 1
   :widths: 28 12 12 12 12 12 12

   * - Unit
     - Before
     - Clock
     - Data
     - After
     - Clock
     - Data
   * - MAC array
     - 5.688
     - 2.059
     - 3.625
     - 5.090
     - 1.596
     - 3.489
   * - Input capture
     - 0.969
     - 0.599
     - 0.370
     - 0.969
     - 0.599
     - 0.370
   * - Output framer
     - 0.494
     - 0.271
     - 0.223
     - 0.492
     - 0.271
     - 0.221
   * - Sequencer
     - 0.457
     - 0.406
     - 0.051
     - 0.457
     - 0.406
     - 0.051
   * - Weight store
     - 0.294
     - 0.251
     - 0.036
     - 0.298
     - 0.251
     - 0.041
   * - Fast-command decoder
     - 0.246
     - 0.143
     - 0.103
     - 0.246
     - 0.143
     - 0.103
   * - Reset synchronizers
     - 0.050
     - 0.050
     - 0.000
     - 0.050
     - 0.050
     - 0.000
   * - I2C target
     - 0.024
     - 0.023
     - 0.000
     - 0.024
     - 0.023
     - 0.000
   * - Whole block
     - 8.220
     - 3.800
     - 4.408
     - 7.625
     - 3.338
     - 4.275

The small build now draws 7.625 mW at the placement start and meets its target of 8 mW. The
netlist as synthesized draws 7.61 mW in the same run. The MAC array saves 0.598 mW, 0.463 mW of
it clock power. The placement start has 129 flops fewer outside the copies (1,505 against 1,634),
and these flops draw 2.179 mW where they drew 2.736 mW. The data power of the array falls by
0.136 mW, because the pair sums no longer load in every cycle, although the tree now switches in
the issue cycle.

Both activities come from a netlist simulation without delays, so they count no glitches. The
multipliers' glitches used to stop at the pair registers and now run on through the adder tree, so
the data power of the tree in silicon will be higher than this figure. Only a run with timing
annotated from layout can say by how much.

Large build before the issue-cycle sums
=======================================

``make power-large`` was run on the RTL with the held activations and the input capture and
framer changes, before the sums moved into the issue cycle. The model checked the run bit for bit,
and the 1,098 frames with a good lane had a latency of 40 cycles. The large build draws 34.22 mW at
the placement start, against 41.56 mW on the release 1.0 RTL and a target of 25 mW. The netlist as
synthesized was not measured on this RTL, because its run had not finished when these figures were
taken.

.. list-table:: Power per unit, large build, placement start, before the issue-cycle sums (mW)
   :header-rows: 1
   :widths: 24 10 10 10 10

   * - Unit
     - Cells
     - Total
     - Clock
     - Data
   * - MAC array
     - 164,873
     - 29.89
     - 10.14
     - 19.72
   * - Input capture
     - 5,371
     - 2.38
     - 1.59
     - 0.79
   * - Output framer
     - 3,090
     - 0.74
     - 0.34
     - 0.40
   * - Sequencer
     - 587
     - 0.52
     - 0.47
     - 0.05
   * - Weight store
     - 251,021
     - 0.37
     - 0.26
     - 0.05
   * - Fast-command decoder
     - 452
     - 0.25
     - 0.14
     - 0.10
   * - Reset synchronizers
     - 32
     - 0.05
     - 0.05
     - 0.00
   * - I2C target
     - 4,740
     - 0.02
     - 0.02
     - 0.00
   * - Total
     - 430,166
     - 34.22
     - 13.01
     - 21.12

.. list-table:: Power per cell class, large build, placement start, before the issue-cycle sums (mW)
   :header-rows: 1
   :widths: 24 10 10 10 10

   * - Class
     - Cells
     - Total
     - Clock
     - Data
   * - Logic
     - 301,675
     - 12.29
     - 0.00
     - 12.25
   * - Flops outside the copies
     - 6,040
     - 12.69
     - 10.21
     - 2.48
   * - Buffers and inverters
     - 60,216
     - 6.12
     - 0.00
     - 6.11
   * - Flops of the triplicated copies
     - 60,219
     - 2.07
     - 1.78
     - 0.26
   * - Clock gates
     - 304
     - 1.04
     - 1.02
     - 0.02
   * - Total
     - 430,166
     - 34.22
     - 13.01
     - 21.12

The held activations took the MAC array from 35.51 to 29.89 mW. The flops outside the copies
still draw 12.69 mW, most of it clock power in the MAC array's pipeline, and the issue-cycle sums
remove 1,187 of the large build's flops (``make synth-large``: 65,072 flops against 66,259).
Section Large build with the issue-cycle sums gives the large build with them.

Large build with the issue-cycle sums
=====================================

``make power-large`` was run on the earlier RTL, with the sums in the issue cycle, on the netlist of
``make synth-large`` (825,638 cells as synthesized). For the placement start OpenROAD removed
439,138 buffers, and ``repair_design`` inserted 39,458 on 27,214 nets, which left 426,131 cells.
The model checked both runs bit for bit over 1,100 frames, and the 1,098 frames with a good lane
had a latency of 40 cycles. Every net but ``clk_i`` took its activity from the run (426,238 of
426,239 nets at the placement start and 825,745 of 825,746 as synthesized).

The large build draws 29.926 mW at the placement start and misses its target of 25 mW by
4.926 mW. Of the total, 19.892 mW is internal power, 9.946 mW switching power and 0.088 mW
leakage.

The netlist as synthesized draws 41.437 mW and misses the target as well. It still holds the
buffers of synthesis, and its 458,371 buffers and inverters draw 18.389 mW against 6.426 mW at the
placement start. The placement start has 399,507 cells fewer and draws 11.511 mW less,
while the clock power is 8.963 mW in both netlists. As synthesized the MAC array draws 35.916 mW
and the weight store 1.516 mW.

.. list-table:: Totals, large build, with the issue-cycle sums (mW)
   :header-rows: 1
   :widths: 22 22 12 11 11 11 11

   * - Netlist
     - Make target
     - Cells
     - Total
     - Clock
     - Data
     - Target
   * - placement start
     - ``make power-large``
     - 426,131
     - 29.926
     - 8.963
     - 20.874
     - 25
   * - as synthesized
     - ``make power-large``
     - 825,638
     - 41.437
     - 8.963
     - 32.327
     - 25

.. list-table:: Power per unit, large build, placement start, with the issue-cycle sums (mW)
   :header-rows: 1
   :widths: 24 10 10 10 10

   * - Unit
     - Cells
     - Total
     - Clock
     - Data
   * - MAC array
     - 163,416
     - 25.594
     - 6.091
     - 19.478
   * - Input capture
     - 5,392
     - 2.390
     - 1.591
     - 0.797
   * - Output framer
     - 3,085
     - 0.728
     - 0.335
     - 0.392
   * - Sequencer
     - 587
     - 0.519
     - 0.467
     - 0.052
   * - Weight store
     - 248,384
     - 0.376
     - 0.263
     - 0.053
   * - Fast-command decoder
     - 452
     - 0.246
     - 0.143
     - 0.103
   * - Reset synchronizers
     - 32
     - 0.050
     - 0.050
     - 0.000
   * - I2C target
     - 4,783
     - 0.024
     - 0.023
     - 0.000
   * - Total
     - 426,131
     - 29.926
     - 8.963
     - 20.874

.. list-table:: Power per cell class, large build, placement start, with the issue-cycle sums (mW)
   :header-rows: 1
   :widths: 24 10 10 10 10

   * - Class
     - Cells
     - Total
     - Clock
     - Data
   * - Logic
     - 300,949
     - 12.573
     - 0.000
     - 12.532
   * - Flops outside the copies
     - 4,853
     - 8.095
     - 6.443
     - 1.650
   * - Buffers and inverters
     - 58,094
     - 6.426
     - 0.000
     - 6.410
   * - Flops of the triplicated copies
     - 60,219
     - 2.070
     - 1.782
     - 0.258
   * - Clock gates
     - 304
     - 0.762
     - 0.738
     - 0.024
   * - Tie cells
     - 1,712
     - 0.000
     - 0.000
     - 0.000
   * - Total
     - 426,131
     - 29.926
     - 8.963
     - 20.874

The next table compares the units with release 1.0 (section Results) and with the RTL before the
sums moved into the issue cycle (section Large build before the issue-cycle sums), all at the
placement start.

.. list-table:: Power per unit, large build, placement start (mW)
   :header-rows: 1
   :widths: 28 18 24 18

   * - Unit
     - Release 1.0
     - Before the issue-cycle sums
     - This revision
   * - MAC array
     - 35.51
     - 29.89
     - 25.594
   * - Input capture
     - 3.57
     - 2.38
     - 2.390
   * - Output framer
     - 1.27
     - 0.74
     - 0.728
   * - Sequencer
     - 0.52
     - 0.52
     - 0.519
   * - Weight store
     - 0.38
     - 0.37
     - 0.376
   * - Fast-command decoder
     - 0.25
     - 0.25
     - 0.246
   * - Reset synchronizers
     - 0.05
     - 0.05
     - 0.050
   * - I2C target
     - 0.02
     - 0.02
     - 0.024
   * - Total
     - 41.56
     - 34.22
     - 29.926

The issue-cycle sums took the large build from 34.22 to 29.926 mW, and nearly all of the saving is
in the MAC array, which went from 29.89 to 25.594 mW. Its clock power fell from 10.14 to 6.091 mW
and its data power only from 19.72 to 19.478 mW. The placement start has 1,187 flops fewer outside
the copies (4,853 against 6,040), as ``make synth-large`` gave, and these flops draw 8.095 mW where
they drew 12.69 mW, 1.650 mW of it data power against 2.48 mW. The logic and the buffers draw 0.59
mW more than before, which takes back most of that data power saving. The clock gates draw 0.762 mW
against 1.04 mW. Every unit other than the MAC array moved by at most 0.02 mW. Against release 1.0
the build draws 11.634 mW less, and the MAC array saves 9.916 mW of it, input capture 1.180 mW and
the framer 0.542 mW.

The MAC array still draws 86% of the total, and most of it is now data power. The logic and the
buffers and inverters draw 18.999 mW between them, and the data power of the MAC array alone
(19.478 mW) is more than three quarters of the target. The clock power of the whole block is 8.963
mW, 6.443 mW of it in the flops outside the copies. The MAC array's whole clock power (6.091 mW) is
only a little more than the 4.926 mW by which the target is missed, so gating alone can hardly meet
it, and the data power of the multipliers and adder trees has to come down as well. As in the small
build, the activity comes from a simulation without delays and counts no glitches, so the data
power of the adder trees in silicon will be higher than these figures.

Previous raw word by byte
=========================

Most of the clock power left in input capture goes into the three registers of each lane that load
in every cycle, the raw word, the previous raw word and the aligned word. The other datapath
registers load once per frame behind the gates of the word stage, and the lock state and the lane
check are clocked on change. The table gives the registers of the small build's single lane, with
the share of cycles in which they are clocked and the value changes per flop and cycle in the
activity of ``make power-small``, before the change below.

.. list-table:: Registers of input capture, small build
   :header-rows: 1
   :widths: 34 10 26 20

   * - Register
     - Flops
     - Clocked
     - Changes per flop and cycle
   * - Raw word
     - 32
     - Every cycle
     - 0.30
   * - Previous raw word
     - 31
     - Every cycle
     - 0.30
   * - Aligned word
     - 28
     - Every cycle
     - 0.34
   * - Deskew delay word
     - 28
     - 1 cycle in 8
     - 0.04
   * - Capture slots
     - 128
     - 1 cycle in 8 each
     - 0.06
   * - Operand register
     - 128
     - 1 cycle in 8
     - 0.06
   * - Word count, 3 copies
     - 9
     - Every cycle
     - 0.58
   * - Word stage controls, 3 copies
     - 18
     - Every cycle
     - 0.33
   * - Lock state, 3 copies
     - 57
     - On change
     - under 0.001
   * - Sampled lane enables and good flags, 3 copies
     - 6
     - On change
     - under 0.001
   * - Frame lane-error flag
     - 1
     - Every cycle
     - under 0.001

At offset *o* the aligned word reads only bits *o* - 1 down to 0 of the previous raw word, yet all
of its flops loaded in every cycle. They now sit behind four clock gates, one per byte, and byte
*b* loads only while the offset of the next cycle is above 8 *b*. A lane at offset 0 holds the
whole word, and a lane at offset 20 loads bytes 0 to 2. The gates take the next offset of the lock
group (``offset_d``), so that after a slip the byte that the new offset reads is already current in
its first cycle. The assertion ``a_previous_current`` checks every byte that the offset reads. The
offset is voted before it reaches the gates, as it is before it reaches the shifter, and the bytes
are datapath like the word they replace. The aligned word, the ports and the timing are as before.

The lanes of ``power_shower`` lock at offset 0, so in that run the previous raw word holds
throughout. The table gives ``make power-small`` at the placement start before and after the
change, each on its own ``make synth-small`` netlist.

.. list-table:: Previous raw word by byte, small build, placement start (mW)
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
     - 0.967
     - 0.599
     - 0.368
     - 0.815
     - 0.490
     - 0.324
   * - Whole block
     - 7.619
     - 3.338
     - 4.269
     - 7.469
     - 3.229
     - 4.228

Input capture draws 0.152 mW less, 0.109 mW of it clock power. Its data power falls by 0.044 mW as
well, because the held bytes and the shifter inputs they drive no longer change. The other units
moved by at most 0.001 mW. As synthesized, the block draws 7.463 mW against 7.611 mW. The model
checked both runs bit for bit over 1,100 frames, and the 1,098 frames with a good lane had a
latency of 40 cycles. ``make synth-small`` kept the 466 flops of input capture.

At offsets spread evenly over 0 to 31, a lane would hold 12.2 of the 31 flops on average and keep
2.4 of its 4 gates open, so in a chip whose lanes lock at arbitrary offsets we expect about a third
of the saving measured here. The large build has a receiver per lane, and its three lanes also
lock at offset 0 in ``power_shower``. We therefore expect about three times the small build's
saving there, 0.46 mW, which would take input capture from 2.390 to about 1.93 mW and the block
from 29.926 to about 29.47 mW at the placement start. ``make power-large`` was not run on this
change.

Row form of the MAC array
=========================

Each row of the MAC array, the P products of one dense group and half or the nine taps of one conv
slot, is summed in one ``bae_mac_row``. In the large build a row holds its activations while its
weights step, so the row offsets each weight *w* to the unsigned *u* = *w* + 32 (the sign bit
inverted) and splits *u* into three base-4 digits. Each digit picks 0, *a*, 2\ *a* or 3\ *a* of its
activation *a*, and these multiples change only with the activation. The 36 picks of a dense row
(27 of a conv slot) go into one unsigned sum, and the row then subtracts 32 times the sum of its
activations once. For example, *w* = -3 gives *u* = 29 with the digits 1, 3 and 1, so the picks
*a*, 3\ *a* at weight 4 and *a* at weight 16 add up to 29\ *a*, and the subtraction leaves
-3\ *a*. A weight of -32 gives *u* = 0 and picks nothing.

No pick is sign-extended, so a weight whose sign changes no longer flips the upper bits of its
product and of the tree above it, and a weight adds three picks to the sum where the AND array of a
signed product added six partial products. The offset is removed exactly, so the results and the
latency do not change. A zero activation still gets a zero weight, and its multiples are zero.

The small build keeps the signed products and the balanced tree of ``bae_adder_tree`` in both
layers. Its conv slots read two channels in turn, so their multiples would change in every cycle,
and its dense rows of two products are too short to pay for the subtraction and the 3\ *a* adders.

The late weight register of the dense layer used to reload the same weights at age 23 of every
frame. Its data now come from the bank lines of ``records[2]`` alone, and its gate opens at age 23
only when one of its weights differs from the bank. It is therefore clocked after a bank change,
when the frames alternate between two banks, and after an upset in the copy, which it corrects at
the next frame's load as before.

Estimates for the row forms
---------------------------

We compared the candidate forms on a single row before the change. Each row, with an 18-bit output
register, was synthesized by Yosys as the flow does (``read_slang``, ``synth -noabc``,
``dfflibmap`` and ``abc`` with the typical library), simulated in Icarus on its netlist, and
measured by OpenSTA ``report_power`` with the VCD of the run at a period of 15.625 ns. The operand
streams came from the case ``power_shower`` through the model, 1,000 frames of 8 cycles. A dense
row held the activations of its group for a frame and stepped through the weights of its eight
latents in schedule order, and a conv slot held its nine channels and stepped through the eight
filters. The dense stream moved to the next of the 16 rows with every frame and the conv stream to
the next of the 12 slots, so each figure is an average over the rows of the large build. A zero
activation took a zero weight, as in the RTL. The second figure of a form repeats the run on the
netlist mapped as the placement start is, with the flow's ABC speed script, ``remove_buffers`` and
``repair_design -pre_placement``. The table gives the logic of the row without its register.

.. list-table:: Row forms, large build, estimated logic power per row (uW)
   :header-rows: 1
   :widths: 52 12 12 12 12

   * - Form
     - Dense row
     - Mapped
     - Conv slot
     - Mapped
   * - Signed products, pairwise tree (before)
     - 285
     - 378
     - 254
     - 362
   * - Offset weight, plain products
     - 267
     - 341
     - 260
     -
   * - Sign and magnitude, two unsigned trees, magnitude from the complement
     - 323
     -
     - 301
     -
   * - Sign and magnitude, two unsigned trees, magnitude by negation
     - 307
     -
     - 286
     -
   * - Offset weight, AND rows of the activation bits
     - 255
     -
     - 247
     -
   * - Offset weight, base-8 digits picking 0 to 7\ *a*
     - 289
     -
     - 263
     -
   * - Offset weight, base-4 digits picking 0 to 3\ *a* (chosen)
     - 229
     - 293
     - 212
     - 297

The two sign-and-magnitude forms draw more than the signed products, because a weight whose sign
changes moves its product from one tree to the other and so toggles both. The base-8 digits need an
eight-way multiplexer per digit, which switches more than it saves. Scaled to the large build with
the mapped figures, the 16 dense rows (192 multipliers) save about 1.36 mW and the 12 conv slots
(108 multipliers) about 0.78 mW. The late weight register holds 864 flops, which at about 3.5 uW
for a flop clocked in every cycle and one load in eight cycles come to about 0.38 mW. Together that
is an estimate of about 2.5 mW off the MAC array, which would leave the large build near
27.4 mW and still above its target of 25 mW. ``make power-large`` on this revision has not been run
yet and will give the measured figure.

On the operands of the small build the chosen form draws more. A conv slot whose activation changes
in every cycle draws 429 uW against 387 uW with signed products, and a dense row of two products
112 uW against 101 uW with its register. On the mapped netlists the longest path from the
operands to the register, at the slow corner, is 7.18 ns in a dense row against 6.75 ns with signed
products, and 5.97 ns in a conv slot against 5.91 ns.

The case draws its weights uniformly from -32 to 31. With weights from a normal distribution of
standard deviation 6 instead, closer to a trained network, the chosen form still draws less in a
dense row, 217 uW against 268 uW with signed products.

Small build with the row form
-----------------------------

The table gives ``make power-small`` on the placement start before and after this change, each on
its own ``make synth-small`` netlist with the activity of the Results section. The model checked
both runs bit for bit over 1,100 frames, and the 1,098 frames with a good lane had a latency of 40
cycles.

.. list-table:: Row form and late weight register, small build (mW)
   :header-rows: 1
   :widths: 52 16 16

   * - Unit or figure
     - Before
     - After
   * - MAC array, total
     - 5.090
     - 5.211
   * - MAC array, clock
     - 1.597
     - 1.559
   * - MAC array, data
     - 3.490
     - 3.648
   * - Total
     - 7.619
     - 7.734
   * - Cells as synthesized, dense layer (``make synth-small``)
     - 14,962
     - 17,333
   * - Setup slack after buffering, slow corner (``make synth-small``)
     - 6.570 ns
     - 6.688 ns

The small build keeps its row form, so only the late weight register changed there. Its clock
power fell by 0.038 mW, close to the estimate for its 72 flops, but the dense layer came out of
synthesis with 2,371 cells more and the data power of the MAC array rose by 0.158 mW, so the small
build draws 0.115 mW more and stays under its target of 8 mW. The dense layer alone, synthesized
with the flow's ABC script, has 508 cells more than before, so most of the difference arises in the
synthesis of the whole design. It was not traced further. The large build was not synthesized at
this step.

On this revision, with the other changes of this section's neighbours (the previous raw word by
byte and the stores' shared bank module), ``make power-small`` gives 7.530 mW at the placement
start, of which the MAC array draws 5.157 mW. Split by part (section MAC array by part), the late
weight copy's own share fell from 0.046 to 0.000 mW, while the phase and record lines, which now
also drive the copy's bank multiplexer and compare, rose from 0.468 to 0.542 mW.

Large build with the row form
-----------------------------

``make synth-large`` synthesized the revision before the tree store's group gates, whose changes
to the shared bank module leave the autoencoder's logic as it was, into 809,229 cells (825,638 on
the earlier RTL), with 390 copies kept and setup slack +1.96 ns after buffering. ``make
power-large POWER_NETLISTS=place`` then measured its placement start, and the model checked the run
bit for bit. The netlist as synthesized was not measured on this revision.

The large build draws 26.254 mW at the placement start and misses its target of 25 mW by 1.254 mW.
The placement start has 418,783 cells. The model checked the run over 1,100 frames, and the 1,098
frames with a good lane had a latency of 40 cycles. Every net but ``clk_i`` took its activity from
the run (418,890 of 418,891). The changes of this revision saved 3.672 mW against the earlier RTL,
3.297 mW of it in the MAC array and 0.390 mW in input capture, where the estimates had been about
2.5 mW and 0.46 mW.

.. list-table:: Power per unit at the placement start, large build, earlier RTL and this revision (mW)
   :header-rows: 1
   :widths: 26 12 12 12 12 12

   * - Unit
     - Earlier total
     - Total
     - Clock
     - Data
     - Cells
   * - MAC array
     - 25.594
     - 22.297
     - 5.647
     - 16.625
     - 155,059
   * - Input capture
     - 2.390
     - 2.000
     - 1.272
     - 0.727
     - 5,510
   * - Output framer
     - 0.728
     - 0.743
     - 0.335
     - 0.407
     - 3,167
   * - Sequencer
     - 0.519
     - 0.520
     - 0.467
     - 0.053
     - 588
   * - Weight store
     - 0.376
     - 0.374
     - 0.263
     - 0.051
     - 249,164
   * - Fast-command decoder
     - 0.246
     - 0.246
     - 0.143
     - 0.103
     - 452
   * - Reset synchronizers
     - 0.050
     - 0.050
     - 0.050
     - 0.000
     - 32
   * - I2C target
     - 0.024
     - 0.024
     - 0.023
     - 0.000
     - 4,811
   * - Total
     - 29.926
     - 26.254
     - 8.200
     - 17.967
     - 418,783

The MAC array's data power is still most of the rest. Split by part as in section MAC array by
part, it is spread over the whole array. In the row form a pick of one activation counts as a
multiplier and the sum of a row's picks as a tree, by the rule of that section, so the multiplier
and tree parts are not comparable one by one with the earlier RTL's.

.. list-table:: MAC array by part, large build, placement start (mW)
   :header-rows: 1
   :widths: 30 12 12 12 12 12

   * - Part
     - Earlier RTL
     - Cells
     - Total
     - Clock
     - Data
   * - Conv weight row select
     - 1.581
     - 3,966
     - 1.655
     - 0.000
     - 1.654
   * - Conv multipliers
     - 3.135
     - 22,747
     - 1.458
     - 0.000
     - 1.455
   * - Conv trees
     - 1.113
     - 13,568
     - 1.721
     - 0.000
     - 1.719
   * - Conv sums and requantization
     - 1.508
     - 2,645
     - 1.483
     - 1.027
     - 0.456
   * - Activation registers
     - 0.629
     - 3,250
     - 0.664
     - 0.370
     - 0.293
   * - Dense weight multiplexers
     - 3.253
     - 23,588
     - 2.763
     - 0.000
     - 2.760
   * - Dense multipliers
     - 3.518
     - 29,012
     - 1.213
     - 0.000
     - 1.210
   * - Dense row trees
     - 2.053
     - 35,483
     - 2.942
     - 0.000
     - 2.937
   * - Held row sums
     - 2.746
     - 856
     - 2.747
     - 1.937
     - 0.810
   * - Accumulators and rotation
     - 2.354
     - 5,180
     - 2.341
     - 1.105
     - 1.236
   * - Late weight copy
     - 0.562
     - 2,592
     - 0.001
     - 0.000
     - 0.000
   * - Latent shift copy
     - 0.003
     - 102
     - 0.003
     - 0.002
     - 0.000
   * - Latent requantization
     - 0.457
     - 3,303
     - 0.460
     - 0.060
     - 0.399
   * - Phase and record lines
     - 1.696
     - 5,629
     - 1.894
     - 0.351
     - 1.541
   * - Control copies
     - 0.527
     - 1,427
     - 0.530
     - 0.387
     - 0.142
   * - Clock gates
     - 0.457
     - 1,283
     - 0.422
     - 0.408
     - 0.013
   * - Reset buffers
     - 0.000
     - 428
     - 0.000
     - 0.000
     - 0.000
   * - Unattributed
     - 0.000
     - 0
     - 0.000
     - 0.000
     - 0.000
   * - Total
     - 25.594
     - 155,059
     - 22.297
     - 5.647
     - 16.625

The column *Earlier RTL* is the total of each part on the earlier RTL, from the same script on the
netlist of that RTL's ``make synth-large`` and its own ``make power-large POWER_NETLISTS=place``
run (29.926 mW, as before). The multipliers and trees of both layers went from 9.819 to 7.334 mW
together, the late weight copy from 0.562 to 0.001 mW and the dense weight multiplexers from 3.253
to 2.763 mW, while the conv weight row select and the phase and record lines rose a little. The weight multiplexers and the dense trees now
draw about 2.8 mW each, the held row sums 2.7 mW (1.9 mW of it clock power) and the accumulators
2.3 mW. The held row sums, the accumulators, the phase
and record lines and the weight multiplexers do not change with the row form.
Removing the held row-sum stage changes the schedule and a bank select per layer changes the
control distribution, so each needs a review before it is built.

MAC array by part
=================

The MAC array draws 25.594 mW of the large build's 29.926 mW at the placement start (section Large
build with the issue-cycle sums), so its cells are split further into the parts of its data path and
control. ``make power-large`` and ``make power-small`` write the power of every cell of the
placement start to ``instances.txt``, with each cell's clock part found as for the units, and
``dv/power/mac_split.py`` sums the cells of the MAC array per part into ``mac_split.txt``, both in
``build/power-<build>/place``. The parts add up to the MAC array's figure in ``power.txt``.

Synthesis keeps the names of the flops, the clock gates and the triplicated copies, so each of
them is counted with its register. Every other cell is attributed by its cone, that is by the
registers and array inputs in its fan-in and the registers its output reaches. Logic that loads
the conv sums is the weight row select if no operand is in its fan-in, a multiplier if the weights
of at most one tap are, and a tree if those of two or more taps are. Logic that loads the dense row
sums at issue is a weight multiplexer if no activation bit is in its fan-in, a multiplier if the
bits of exactly one activation are, and a row tree if those of two or more activations are. Logic
fed only by voted copies goes to their lines or controls, logic that reaches nothing but gate
enables goes to the clock gates, and the rest goes to the stage whose register it loads. A buffer
that ``repair_design`` inserted counts with the cell at the root of its buffer tree, and a cell
that no rule fits is listed as unattributed. Some parts therefore hold more than their name says:

Conv multipliers
   The operand isolation of each tap and the buffers that fan the operands out.
Conv sums and requantization
   The sum and requantization registers with their live flags, and the ReLU and rounding logic
   between them.
Activation registers
   The eight groups of the conv layer's results and nonzero flags, with the buffers that carry
   them to the dense multipliers and weight multiplexers.
Dense weight multiplexers
   The select AND-OR of each multiplier with its cut by the nonzero flag, and the buffers of the
   bank's dense weight lines.
Held row sums
   The row sums at issue and a cycle later, with their live flags.
Accumulators and rotation
   The rotating select of the row sums, the adders and the accumulator registers.
Latent requantization
   The rounding of the accumulators and the latent registers.
Phase and record lines
   The dense layer's phase and record copies, their voters and mismatch logic, the AND gates of the
   select lines and the buffers that fan them out.
Control copies
   The conv layer's triplicated selects, result bank and gate enables, with their decode, voters,
   buffers and mismatch logic.
Clock gates
   The gate cells of the pipeline groups and the logic that builds their conditions from live and
   nonzero flags.

.. list-table:: MAC array by part, small build, placement start, earlier RTL (mW)
   :header-rows: 1
   :widths: 34 13 13 13 13

   * - Part
     - Cells
     - Total
     - Clock
     - Data
   * - Conv weight row select
     - 1,327
     - 0.138
     - 0.000
     - 0.137
   * - Conv multipliers
     - 5,342
     - 0.911
     - 0.000
     - 0.910
   * - Conv trees
     - 1,276
     - 0.257
     - 0.000
     - 0.257
   * - Conv sums and requantization
     - 533
     - 0.261
     - 0.173
     - 0.087
   * - Activation registers
     - 329
     - 0.085
     - 0.044
     - 0.041
   * - Dense weight multiplexers
     - 1,962
     - 0.284
     - 0.000
     - 0.284
   * - Dense multipliers
     - 5,671
     - 0.373
     - 0.000
     - 0.372
   * - Dense row trees
     - 634
     - 0.053
     - 0.000
     - 0.052
   * - Held row sums
     - 384
     - 0.702
     - 0.504
     - 0.197
   * - Accumulators and rotation
     - 2,740
     - 0.794
     - 0.331
     - 0.463
   * - Late weight copy
     - 216
     - 0.046
     - 0.035
     - 0.011
   * - Latent shift copy
     - 63
     - 0.004
     - 0.002
     - 0.001
   * - Latent requantization
     - 1,651
     - 0.158
     - 0.030
     - 0.127
   * - Phase and record lines
     - 994
     - 0.468
     - 0.175
     - 0.292
   * - Control copies
     - 445
     - 0.405
     - 0.165
     - 0.239
   * - Clock gates
     - 70
     - 0.153
     - 0.137
     - 0.016
   * - Reset buffers
     - 102
     - 0.000
     - 0.000
     - 0.000
   * - Unattributed
     - 0
     - 0.000
     - 0.000
     - 0.000
   * - Total
     - 23,739
     - 5.090
     - 1.597
     - 3.490

In the small build on the earlier RTL (``make power-small``) the MAC array draws 5.090 mW, and
every cell is attributed. The conv multipliers are its largest part (0.911 mW). Each of the 15 that are built
reads one of two channels in alternate cycles and takes the next filter's weight every second
cycle, so both of its operands move. The dense side draws 2.414 mW, most of it in the accumulators
(0.794 mW) and the held row sums (0.702 mW, 0.504 mW of it clock power), while its multipliers draw
0.373 mW and its weight multiplexers 0.284 mW. The phase and record lines, the control copies and
the clock gates draw 1.026 mW together.

Operand statistics
------------------

``make power-<build>`` also writes ``operand_stats.txt`` (``dv/power/operand_stats.py``). The
script takes the frames of the run from the model that checked it and replays the RTL schedule
over the same window, cycles 400 to 8,399: the conv multiplier of each built slot and tap in every
conv step, and the dense multiplier of each group, half and activation in every latent step. A
multiplier is live in a cycle in which its activation is nonzero in a valid frame, and only then
does it see a weight. A weight sign change is counted over the pairs of consecutive cycles in which
the same multiplier is live in both, and set bits over the live cycles. The small build's figures
are from ``make power-small``. The large build's were taken with the same script from the RTL run
of ``power_shower`` in ``make test``, whose frames start in the same cycles as in the netlist run.
On this revision ``make power-large`` wrote the same figures from its own netlist run.

.. list-table:: Operands of the multipliers, cycles 400 to 8,399
   :header-rows: 1
   :widths: 10 10 14 14 14 18 20

   * - Build
     - Layer
     - Multipliers
     - Live per cycle
     - Zero activations
     - Set bits of a live activation
     - Weight sign changes of a live multiplier
   * - small
     - conv
     - 15
     - 9.09
     - 39.4%
     - 5.43
     - 24.9%
   * - small
     - dense
     - 16
     - 5.64
     - 64.8%
     - 3.45
     - 43.7%
   * - large
     - conv
     - 88
     - 40.11
     - 54.4%
     - 4.55
     - 51.6%
   * - large
     - dense
     - 192
     - 59.38
     - 69.1%
     - 3.06
     - 49.0%

The held activations keep a dense multiplier's activation for eight cycles, but its weight is the
next latent's in every cycle, and in a live multiplier the weight changes sign in 44% (small) and
49% (large) of the cycles, as often as random data would. A sign change of the weight flips the
sign of the product and with it the upper bits of every sum the product enters. In the large build
only 59 of the 192 dense multipliers are live in an average cycle, because 69% of the activations
are zero after ReLU, and a live activation has 3.1 of its 8 bits set. A conv slot of the large
build reads a fixed channel for the whole frame, so its activation holds while its weight follows
the filter, whose sign changes in 52% of the live cycles. In the small build a slot reads two
channels in turn, and the weight changes every second cycle, which gives 25%.

Trigger classifier
==================

The classifier's specification sets its own targets (Baelo-AE trigger classifier, section
Targets), under 1 mW for the small build and under 2 mW for the large one at the typical corner.
``make power-classifier-small`` and ``make power-classifier-large`` measure it the way the
autoencoder is measured (Results). The netlist of ``make synth-classifier-<build>`` is flattened
by OpenROAD as synthesized and at the placement start, each runs in Icarus on the PDK's cell
models, the classifier model checks the run bit for bit, and OpenSTA reports the power of its
activity window. The placement start decides the target. Both netlists have an ideal clock, so
they leave out the clock tree of layout, and neither has extracted wires. ``make power`` runs both
builds after those of the autoencoder, and ``build/classifier/power-<build>/power.txt`` holds the
reports. ``CLASSIFIER_NETLIST_small`` and ``CLASSIFIER_NETLIST_large`` can name another netlist.

Stimulus
--------

On the chip the classifier reads the autoencoder's link, so it is measured on the stream that the
autoencoder's model makes from the case ``power_shower``. The model takes the case's 1,100 frames
and bank 0 weights, and random weights in bank 1 with calibration shifts of 0 to 3. Its register
file takes a swap in cycle 4,400, as a write to ``CONTROL`` would commit it, so the first 548
frames name bank 0 and the other 551 bank 1. The last frame is cut by the end of the case and is
left out. Each classifier bank holds random trees whose node thresholds are drawn from the latents
of the frames that name it, with a decision threshold that triggers about 30% of them. The
testbench loads both banks into the tree copies before the first frame. Triggering is enabled by a
``CONTROL`` write over I2C, which takes about 1,900 cycles at Fast-mode Plus. The classifier
therefore leaves reset 2,048 cycles before the stream starts, and its window is the autoencoder's
(8,000 cycles from cycle 400) moved by the same offset, cycles 2,448 to 10,447. The bus is idle in
the window. The swap's own transfer is not on the classifier's bus, as in the integration bench
(Classifier on the autoencoder's link, section Bench).

Icarus cannot compile the classifier's testbench, so the scenario runs there first on the RTL,
where the model checks it, and the netlist testbench
(``dv/classifier/power/bae_classifier_netlist_tb.sv``) replays the port values of that run cycle by
cycle on the netlist from an X start.
It forces the trees into the tree copies in cycle 3. The model then checks the netlist's own trace,
and a netlist that differs from it gives no figure. Units and cell classes are found as for the
autoencoder.

Results
-------

The RTL column names three states: *first* is the classifier before any power change, *earlier*
the RTL after the first two changes below, and *this* the RTL with the control state in groups and
the path compare but before the tree store's group gates, whose figures are in section All changes
together. Each was synthesized with ``make synth-classifier-small`` and ``make
synth-classifier-large``. On that RTL every flop of the copies is still in the netlist
(15,345 in the small build and 29,553 in the large one, in 234 copies). ``make power-classifier-small`` and ``make
power-classifier-large`` then measured each netlist as synthesized and at the placement start. In
every run the model matched all 1,099 decisions of the netlist, each 5 cycles after word 7, of
which 332 triggered in the small build and 331 in the large one, and every net but ``clk_i`` took
its activity from the run. Power is in mW, split into clock and data as for the autoencoder. The
figures of the later two states are given to three decimals, as OpenSTA's power per unit gives
them.

.. list-table:: Totals, ``make power-classifier-small`` and ``make power-classifier-large`` (mW)
   :header-rows: 1
   :widths: 10 10 20 12 10 10 10 10

   * - Build
     - RTL
     - Netlist
     - Cells
     - Total
     - Clock
     - Data
     - Target
   * - small
     - first
     - placement start
     - 94,226
     - 2.13
     - 1.31
     - 0.80
     - 1
   * - small
     - first
     - as synthesized
     - 164,003
     - 2.21
     - 1.31
     - 0.86
     - 1
   * - small
     - earlier
     - placement start
     - 93,936
     - 1.839
     - 1.016
     - 0.802
     - 1
   * - small
     - earlier
     - as synthesized
     - 165,093
     - 1.909
     - 1.016
     - 0.859
     - 1
   * - small
     - this
     - placement start
     - 88,360
     - 1.180
     - 0.600
     - 0.560
     - 1
   * - small
     - this
     - as synthesized
     - 157,894
     - 1.257
     - 0.600
     - 0.626
     - 1
   * - large
     - first
     - placement start
     - 185,666
     - 3.50
     - 1.43
     - 2.02
     - 2
   * - large
     - first
     - as synthesized
     - 374,038
     - 5.35
     - 1.43
     - 3.84
     - 2
   * - large
     - earlier
     - placement start
     - 183,666
     - 3.175
     - 1.134
     - 1.997
     - 2
   * - large
     - earlier
     - as synthesized
     - 369,311
     - 5.029
     - 1.134
     - 3.820
     - 2
   * - large
     - this
     - placement start
     - 170,036
     - 2.073
     - 0.710
     - 1.323
     - 2
   * - large
     - this
     - as synthesized
     - 333,228
     - 2.384
     - 0.710
     - 1.605
     - 2

Both builds miss their targets on that RTL. At the placement start the small build draws 1.180 mW
against 1 mW, and the large build draws 2.073 mW against 2 mW. The changes below took the small
build down from 2.13 mW and the large build from 3.50 mW, and with the tree store's group gates
both builds meet their targets (section All changes together).

The netlist as synthesized still holds the buffers that synthesis inserted (79,382 of the small
build's 157,894 cells and 182,101 of the large build's 333,228). OpenROAD removes them before it
repairs the design for the placement start, which therefore has 69,534 cells fewer in the small
build and 163,192 fewer in the large one, and draws 0.077 mW and 0.311 mW less.

Budget per unit, small build
----------------------------

.. list-table:: Power per unit at the placement start, small build, this revision (mW)
   :header-rows: 1
   :widths: 24 10 10 10 10 12

   * - Unit
     - Cells
     - Total
     - Clock
     - Data
     - Share
   * - Tree evaluator
     - 6,601
     - 0.377
     - 0.051
     - 0.324
     - 32%
   * - Tree store
     - 73,131
     - 0.303
     - 0.246
     - 0.041
     - 26%
   * - Link receiver
     - 422
     - 0.235
     - 0.132
     - 0.103
     - 20%
   * - Score unit
     - 1,763
     - 0.107
     - 0.041
     - 0.066
     - 9%
   * - I2C target and registers
     - 5,429
     - 0.069
     - 0.058
     - 0.010
     - 6%
   * - Decision sequencer
     - 996
     - 0.065
     - 0.049
     - 0.017
     - 6%
   * - Reset synchronizer
     - 18
     - 0.025
     - 0.025
     - 0.000
     - 2%
   * - Total
     - 88,360
     - 1.180
     - 0.600
     - 0.560
     - 100%

Budget per unit, large build
----------------------------

.. list-table:: Power per unit at the placement start, large build, this revision (mW)
   :header-rows: 1
   :widths: 24 10 10 10 10 12

   * - Unit
     - Cells
     - Total
     - Clock
     - Data
     - Share
   * - Tree evaluator
     - 17,157
     - 1.129
     - 0.099
     - 1.024
     - 54%
   * - Tree store
     - 143,715
     - 0.330
     - 0.254
     - 0.044
     - 16%
   * - Link receiver
     - 502
     - 0.298
     - 0.164
     - 0.133
     - 14%
   * - Score unit
     - 2,215
     - 0.158
     - 0.061
     - 0.096
     - 8%
   * - I2C target and registers
     - 5,430
     - 0.068
     - 0.058
     - 0.009
     - 3%
   * - Decision sequencer
     - 999
     - 0.066
     - 0.049
     - 0.017
     - 3%
   * - Reset synchronizer
     - 18
     - 0.025
     - 0.025
     - 0.000
     - 1%
   * - Total
     - 170,036
     - 2.073
     - 0.710
     - 1.323
     - 100%

Budget per cell class, small build
----------------------------------

.. list-table:: Power per cell class at the placement start, small build, this revision (mW)
   :header-rows: 1
   :widths: 24 10 10 10 10 12

   * - Class
     - Cells
     - Total
     - Clock
     - Data
     - Share
   * - Combinational logic
     - 56,925
     - 0.288
     - 0.000
     - 0.279
     - 24%
   * - Clock gates
     - 221
     - 0.252
     - 0.245
     - 0.007
     - 21%
   * - Flops of the triplicated copies
     - 15,345
     - 0.243
     - 0.194
     - 0.041
     - 21%
   * - Flops outside the copies
     - 263
     - 0.226
     - 0.161
     - 0.065
     - 19%
   * - Buffers and inverters
     - 11,570
     - 0.171
     - 0.000
     - 0.167
     - 14%
   * - Tie cells
     - 4,036
     - 0.000
     - 0.000
     - 0.000
     - 0%
   * - Total
     - 88,360
     - 1.180
     - 0.600
     - 0.560
     - 100%

Budget per cell class, large build
----------------------------------

.. list-table:: Power per cell class at the placement start, large build, this revision (mW)
   :header-rows: 1
   :widths: 24 10 10 10 10 12

   * - Class
     - Cells
     - Total
     - Clock
     - Data
     - Share
   * - Combinational logic
     - 108,835
     - 0.709
     - 0.000
     - 0.693
     - 34%
   * - Buffers and inverters
     - 24,234
     - 0.471
     - 0.000
     - 0.463
     - 23%
   * - Flops outside the copies
     - 463
     - 0.373
     - 0.256
     - 0.117
     - 18%
   * - Clock gates
     - 227
     - 0.265
     - 0.258
     - 0.007
     - 13%
   * - Flops of the triplicated copies
     - 29,553
     - 0.254
     - 0.196
     - 0.043
     - 12%
   * - Tie cells
     - 6,724
     - 0.001
     - 0.000
     - 0.000
     - 0%
   * - Total
     - 170,036
     - 2.073
     - 0.710
     - 1.323
     - 100%

Changes
-------

Four changes cut the power at the placement start. The first two took the small build from 2.13
to 1.839 mW and the large build from 3.50 to 3.175 mW, and the control state in groups and the path
compare then took them to 1.180 and 2.073 mW. Every decision stays bit-exact, the latency
stays at 5 cycles after word 7, and every register that changed is still triplicated and corrected
at the next edge after a flip.

The decision sequencer's state (``u_state``, 51 bits) is now clocked on change. Its delay line
moves in every cycle in which a token is in flight, so a frame of eight words changes it in five
cycles and leaves it alone in three, even in back-to-back traffic. The sequencer drew 0.548 mW in
the small build and 0.55 mW in the large one, and draws 0.394 mW and 0.393 mW. Its recovery proof
turns the copies' gates into enables, as it does for the receiver's word registers.

The decision counters ``FRAMES`` and ``TRIGGERS`` shared one group clocked on change with their
snapshots, so every decision clocked all 112 bits of each copy. Their lowest bytes now have a group
of their own (``u_decision_counters``, 16 bits), and the upper bytes and snapshots another
(``u_decision_high``, 96 bits), which is clocked only when a lowest byte wraps or is read. The
register file drew 0.200 mW in the small build and 0.20 mW in the large one, and draws 0.068 mW
and 0.069 mW. The other units moved by at most 0.04 mW between the netlists of a build.

.. list-table:: Power per unit at the placement start, first and earlier RTL (mW)
   :header-rows: 1
   :widths: 32 17 17 17 17

   * - Unit
     - Small, before
     - Small, after
     - Large, before
     - Large, after
   * - Tree evaluator
     - 0.604
     - 0.600
     - 1.79
     - 1.759
   * - Decision sequencer
     - 0.548
     - 0.394
     - 0.55
     - 0.393
   * - Link receiver
     - 0.337
     - 0.337
     - 0.41
     - 0.405
   * - Tree store
     - 0.304
     - 0.301
     - 0.33
     - 0.330
   * - I2C target and registers
     - 0.200
     - 0.068
     - 0.20
     - 0.069
   * - Score unit
     - 0.115
     - 0.115
     - 0.20
     - 0.195
   * - Reset synchronizer
     - 0.025
     - 0.025
     - 0.03
     - 0.025
   * - Total
     - 2.132
     - 1.839
     - 3.50
     - 3.175

Control state in groups
-----------------------

The receiver's and the sequencer's triplicated state is now held in groups by how often each part
changes, and only the parts that change in most cycles keep plain copies.

.. list-table:: Groups of the receiver and sequencer state
   :header-rows: 1
   :widths: 30 12 18 40

   * - Register
     - Bits
     - Copies
     - Content
   * - ``u_link_receiver.u_control``
     - 4
     - plain
     - Next-word count and the frame-end record's valid bit
   * - ``u_link_receiver.u_frame``
     - 9
     - clocked on change
     - The frame's bank and sync flag, the rest of the frame-end record, the stray flag
   * - ``u_decision_sequencer.u_state``
     - 4
     - plain
     - Valid bits of slots 0 to 2 and of the decision token
   * - ``u_decision_sequencer.u_fields``
     - 16
     - clocked on change
     - Bank and fault flags of slots 0 to 2 and of the decision token
   * - ``u_decision_sequencer.u_far``
     - 31
     - clocked on change
     - Slots 3 to 8, which only cut frames enter, and the latest bank

Two encoding rules keep the gated groups still. The frame-end record's fields other than its valid
bit take new values only when a frame ends, where they used to follow the next-word count in every
cycle. An empty token slot keeps the fields of the last token that passed it, where it used to
read 0. Every reader of a record, token or slot looks at its fields only with its valid bit set,
so neither rule changes a decision. The second rule also keeps the stage banks, which the
evaluator and score unit decode their multiplexers with, at the bank of the last frame instead of
dropping to 0 between frames, so frames of bank 1 no longer switch those multiplexers between the
banks around every frame. The lane-error flag moved onto the clock gate of word 0, which has the
same enable.

Measured with ``make synth-classifier-small`` and ``make power-classifier-small`` on the small
build, the placement start went from 1.839 to 1.248 mW and the netlist as synthesized from 1.909 to
1.349 mW. The model matched all 1,099 decisions (332 triggers). Per unit at the placement start:

.. list-table:: Power per unit at the placement start, small build, before and after the groups (mW)
   :header-rows: 1
   :widths: 40 20 20 20

   * - Unit
     - Before
     - After
     - Clock after
   * - Tree evaluator
     - 0.600
     - 0.467
     - 0.058
   * - Tree store
     - 0.301
     - 0.301
     - 0.246
   * - Link receiver
     - 0.337
     - 0.234
     - 0.132
   * - Score unit
     - 0.115
     - 0.088
     - 0.042
   * - I2C target and registers
     - 0.068
     - 0.069
     - 0.058
   * - Decision sequencer
     - 0.394
     - 0.065
     - 0.049
   * - Reset synchronizer
     - 0.025
     - 0.025
     - 0.025
   * - Total
     - 1.839
     - 1.248
     - 0.608

The sequencer's copy flops are now clocked in few cycles, and its clock power fell from 0.361 to
0.049 mW. The evaluator and score unit lost data power only through the held stage banks, because
their logic did not change.

Path compare
------------

Each tree now compares only the three nodes on its path, one level per cycle, as the Path compare
document describes. A feature bit reaches three multiplexers per tree instead of seven, and the
evaluator holds 96 flops in the small build (192 large) where it held 112 (224). The change was
measured on top of the control state in groups, with ``make synth-classifier-small`` and ``make
power-classifier-small``, and with ``make synth-classifier-large`` and ``make
power-classifier-large``.

.. list-table:: Power at the placement start before and after the path compare (mW)
   :header-rows: 1
   :widths: 32 17 17 17 17

   * - Unit
     - Small, before
     - Small, after
     - Large, before
     - Large, after
   * - Tree evaluator
     - 0.467
     - 0.377
     - 1.759
     - 1.129
   * - Tree store
     - 0.301
     - 0.303
     - 0.330
     - 0.330
   * - Link receiver
     - 0.234
     - 0.235
     - 0.405
     - 0.298
   * - Score unit
     - 0.088
     - 0.107
     - 0.195
     - 0.158
   * - I2C target and registers
     - 0.069
     - 0.069
     - 0.069
     - 0.068
   * - Decision sequencer
     - 0.065
     - 0.065
     - 0.393
     - 0.066
   * - Reset synchronizer
     - 0.025
     - 0.025
     - 0.025
     - 0.025
   * - Total
     - 1.248
     - 1.180
     - 3.175
     - 2.073

The large build was not measured between the two changes, so its column *before* is the earlier
RTL, without the control state in groups.

The evaluator's data power fell, and the score unit's rose a little, because its first adder
levels now follow the level-2 compare, whose result can change twice per frame. The longest path
of the small build is now the level-2 compare through the leaf into the group sums, from the bank
field of a token slot. It has 7.29 ns of setup slack at the slow corner after buffering (8.11 ns
before), and the large build has 6.31 ns (6.88 ns before).

Where the rest goes
-------------------

The small build draws 1.180 mW at the placement start, 0.600 mW of it clock power. The clock gates
of the whole classifier take 0.252 mW, most of it in the tree store's 180 copy gates, which take
the clock in every cycle although their segments are clocked only by a write or a repair. With its
scrub pointer, which counts in every cycle, the store draws 0.246 mW of clock power. The link
receiver draws 0.235 mW: its count and CRC flops and its nine clock gates take the clock in every
cycle of back-to-back traffic, and every link word fans out to the word registers and the CRC.

The evaluator's data power (0.324 mW small, 1.024 mW large) was not split by level. The
root level's multiplexers read the receiver's word registers, which change while the next frame
arrives, and the multiplexers of the two lower levels change with the path bits and the held
features once or twice per frame.

Tree store group gates
----------------------

Each copy index of each bank of the tree store now has a group gate in front of its copy gates,
which opens only for a write to the bank or a repair in it (Tree store group gates document). The
small build was synthesized with ``make synth-classifier-small`` and measured with ``make
power-classifier-small`` before and after the change, and the model matched all 1,099 decisions
of every netlist.

.. list-table:: Small build, before and after the group gates (mW)
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Netlist
     - Total before
     - Total after
     - Tree store before
     - Tree store after
   * - placement start
     - 1.844
     - 1.659
     - 0.302
     - 0.120
   * - as synthesized
     - 1.920
     - 1.735
     - 0.406
     - 0.225

The tree store's clock power went from 0.246 to 0.065 mW, and the other units moved by at most
0.004 mW. The *before* figures differ from the totals above (1.839 and 1.909 mW) because the bank
module shared by both stores changed the netlist's cell count, not its flops. The large build was
not measured with the group gates.

All changes together
--------------------

This revision holds all of the changes above together with the tree store's group gates. Both
builds were synthesized from it with ``make synth-classifier-small`` and ``make
synth-classifier-large`` (234 copies and 6 group gates kept in each, as the copy check counts) and
measured with ``make power-classifier-small`` and ``make power-classifier-large``. The model
matched all 1,099 decisions of every run. Both builds meet their targets at the placement start,
the small one by 0.001 mW. The placement start leaves out the clock tree, which a layout adds.

.. list-table:: Totals, this revision (mW)
   :header-rows: 1
   :widths: 12 22 12 12 12 12 12

   * - Build
     - Netlist
     - Cells
     - Total
     - Clock
     - Data
     - Target
   * - small
     - placement start
     - 87,886
     - 0.999
     - 0.419
     - 0.559
     - 1
   * - small
     - as synthesized
     - 157,351
     - 1.088
     -
     -
     - 1
   * - large
     - placement start
     - 166,377
     - 1.876
     - 0.523
     - 1.313
     - 2
   * - large
     - as synthesized
     - 327,336
     - 2.197
     -
     -
     - 2

.. list-table:: Power per unit at the placement start, this revision (mW)
   :header-rows: 1
   :widths: 28 12 12 12 12 12

   * - Unit
     - Small total
     - Small clock
     - Small data
     - Large total
     - Large data
   * - Tree evaluator
     - 0.378
     - 0.051
     - 0.326
     - 1.117
     - 1.012
   * - Link receiver
     - 0.235
     - 0.132
     - 0.103
     - 0.298
     - 0.133
   * - Score unit
     - 0.107
     - 0.041
     - 0.066
     - 0.158
     - 0.096
   * - Tree store
     - 0.121
     - 0.065
     - 0.039
     - 0.145
     - 0.046
   * - Register file
     - 0.069
     - 0.058
     - 0.010
     - 0.068
     - 0.009
   * - Decision sequencer
     - 0.065
     - 0.049
     - 0.017
     - 0.066
     - 0.017
   * - Reset synchronizer
     - 0.025
     - 0.025
     - 0.000
     - 0.025
     - 0.000
   * - Total
     - 0.999
     - 0.419
     - 0.559
     - 1.876
     - 1.313

The group gates took the tree store from 0.302 to 0.121 mW in the small build, as measured on
their own, and the evaluator's data power is now the largest share in both builds.

==============
Dense schedule
==============

The dense layer multiplies the ``CONV_OUTPUTS`` activations of a frame with the weights of every
latent. Like the conv layer, it holds its activations for a whole frame slot and steps only its
weights, so a multiplier changes one operand per cycle instead of two. Activation group *g* (the P
conv outputs of conv cycle *g*, *g* = 0 to 7) is loaded into a register of its own when it leaves
the conv layer and held there for eight cycles, one frame slot. The P multipliers of a group each
keep their activation and step through the eight latents of a half, one latent per cycle. The large
build has two halves (latents 0 to 7 and 8 to 15) and so two sets of P multipliers per group, the
small build one. A multiplier whose activation is zero stays still for the whole frame. The large
build has 192 (small: 16) multipliers. The P products of one group and half, which we call a
*row*, are summed in one ``bae_mac_row``. In the large build it takes each weight as the base-4
digits of *w* + 32, which pick multiples of the held activation, and subtracts the offset once per
row (Power document, section Row form of the MAC array). The small build's rows of two add signed
products in a balanced tree.

The schedule is invisible at the ports and in the registers. The output framer assembles the
frame at age 30, when every latent is held, and keeps it in its buffer until the send decision, so
the latency is exactly 40 cycles.

Schedule
========

Times below are *ages*, cycles after the frame's phase 0, as in the schedule constants of
``bae_pkg``. The conv layer issues group *g* at age 9 + *g* and its activations are held from age
12 + *g*. In *step* *k* (*k* = 0 to 7), at age 12 + *g* + *k*, group *g* works on latent *k* of
each half. We call *q* = *g* + *k* the *position*, so a group works at age 12 + *q* and position *q*
runs from 0 to 14. In every cycle the eight groups cover each latent of a half exactly once, and
when a group finishes a frame, the next frame's activations of that group arrive in the next cycle.

The example below is the small build with frames *F* and *F* + 1 in flight. An entry is the latent
that a group works on, primed for frame *F* + 1.

.. list-table:: Latent per group, small build
   :header-rows: 1
   :widths: 12 11 11 11 11 11 11 11 11

   * - Age of *F*
     - *g* = 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - 12
     - 0
     -
     -
     -
     -
     -
     -
     -
   * - 13
     - 1
     - 0
     -
     -
     -
     -
     -
     -
   * - 19
     - 7
     - 6
     - 5
     - 4
     - 3
     - 2
     - 1
     - 0
   * - 20
     - 0'
     - 7
     - 6
     - 5
     - 4
     - 3
     - 2
     - 1
   * - 23
     - 3'
     - 2'
     - 1'
     - 0'
     - 7
     - 6
     - 5
     - 4
   * - 26
     - 6'
     - 5'
     - 4'
     - 3'
     - 2'
     - 1'
     - 0'
     - 7

The sum of a row is formed in the cycle its weights arrive and goes into a register (age
13 + *q*). It is held there for one more cycle as the row sum (age 14 + *q*) and then goes into the
accumulator of the latent it belongs to. Latent *k* of a half receives the sum of group *g*
at age 14 + *k* + *g*, so its accumulator takes one row sum per cycle for eight cycles, from groups
0 to 7 in turn. A rotating one-hot select, one line per phase, picks the row for each accumulator.
The accumulator of latent *k* restarts when it takes group 0, at age 14 + *k*, and holds the
complete sum in age 22 + *k*, when it is rounded and loaded into the latent register. Latent *k*
is therefore ready at age 23 + *k*, and latent 7 at age 30.

The latent register of latent *k* holds from age 23 + *k* to age 30 + *k*, so age 30 is the one
cycle in which every latent of the frame is held. The framer assembles the frame in that cycle.

.. list-table:: Schedule constants
   :header-rows: 1
   :widths: 30 15 55

   * - Constant
     - Age
     - Meaning
   * - ``DENSE_ISSUE_START``
     - 12
     - Step 0 of group 0
   * - ``DENSE_ACC_START``
     - 15
     - First accumulated value of latent 0
   * - ``LATENT_READY``
     - 30
     - Every latent of the frame held
   * - ``FRAME_READY``
     - 31
     - One cycle after the framer's assembly
   * - ``IN_USE_CYCLES``
     - 24
     - Cycles a bank stays in use from a frame's phase 0

Frame records and banks
=======================

Every stage takes the record of its frame from the sequencer's view, as the Stage control document
describes, and reads the bank that the record names. A stage with start *S* switches to the next
frame at phase *S* mod 8. ``records[n]`` is the frame whose phase 0 was *n* slots ago.

.. list-table::
   :header-rows: 1
   :widths: 28 18 22 32

   * - Stage
     - Age
     - Record
     - Bank fields read
   * - Requantization of group *g* (conv layer)
     - 10 + *g*
     - ``records[1]``, ``records[2]`` for *g* ≥ 6
     - Conv shift
   * - Activation register of group *g* (conv layer)
     - 11 + *g*, loaded once
     - None
     - None
   * - Weights of position *q* ≤ 11
     - 12 + *q*
     - ``records[1]`` for *q* < 4, ``records[2]``
     - Dense weights of latent *k* and group *g*
   * - Late weight register
     - 23, loaded when a weight differs
     - ``records[2]``
     - The six weight sets of positions 12 to 14
   * - Weights of position *q* ≥ 12
     - 24 to 26
     - ``records[3]``, valid bit only
     - None, read from the late weight register
   * - Issue and tree gates
     - 12 + *q*, 13 + *q*
     - As the groups they clock
     - None
   * - Accumulator of latent *k*
     - 14 + *k* to 21 + *k*
     - ``records[1]`` to ``records[3]``, valid bit only
     - None
   * - Latent shift register
     - 21, loaded once
     - ``records[2]``
     - Dense shift
   * - Latent register of latent *k*
     - 22 + *k*, loaded once
     - ``records[2]`` for *k* < 2, ``records[3]``, valid bit only
     - None, the shift comes from the latent shift register
   * - Framer's assembly
     - 30
     - ``records[3]``, valid, bank and frame-zero
     - None
   * - Framer's send decision
     - 44
     - ``records[5]``, valid bit only
     - None

A bank is in use from a frame's phase 0 to 23 cycles later, and a write to it is refused in that
window. The groups of positions 12 to 14 (group 5 in step 7, group 6 in steps 6 and 7, group 7 in
steps 5 to 7) and latents 2 to 7 work after that window. At age 23, in the last cycle of the
window, the dense layer therefore copies the six weight sets those positions need (P weights per
half each) into the late weight register, and at age 21 it copies the dense shift into the latent
shift register. No stage reads a bank after age 23, so a write to the old bank that is accepted 16
cycles after a swap's phase 0 cannot reach the last frame of the old bank.

Zero skip
=========

The activation register of a group is loaded at age 11 + *g* with the frame's activations and
their nonzero flags. The select lines of a multiplier whose activation is zero are cut by its flag,
so it gets a zero weight and its weight multiplexer stays still as well, and both of its operands
hold for the whole frame. A position without a valid frame selects no weight, which
zeroes every product of that group.

Every gate and live flag of the pipeline registers serves one group of rows or one latent step. The
frame boundary moves through the groups, so in most cycles some groups hold frame *F* and the others
frame *F* + 1, and a gate or flag shared between groups would hold two frames at once. The two rows
of a group in the large build multiply the same activations and always belong to the same frame, so
they share their gate and their flag.

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - Register
     - Loaded when
     - Read by the next stage as
   * - Activations of group *g*, per group
     - Age 11 + *g* of every frame slot, zeros for a frame that is not valid
     - The multiplicands of the group for eight cycles
   * - Row sums at issue, per group
     - A select line of the group is set and an activation of the group is nonzero
     - Zero if the group's live flag is clear
   * - Row sums, per group
     - The group's row sums at issue are live
     - Zero for the accumulator if the group's live flag is clear
   * - Accumulators, per latent step
     - The step restarts or the row sum it takes is live
     - The latent requantization
   * - Late weights, per group of rows
     - Age 23 of a valid frame, when a weight differs from the bank
     - The weights of positions 12 to 14
   * - Latent shift
     - Age 21 of a valid frame
     - The requantization of all eight latent steps
   * - Latents, per latent step *k*
     - Age 22 + *k* of every frame slot
     - The framer's assembly at age 30

The gates of the row sums at issue, the held row sums and the accumulators open on a condition built
from voted controls and live flags: the group's select lines and nonzero flags, the group's issue
live flag, and the step's restart line and the live flag of the row sum it takes. Every live flag
therefore belongs to one frame in every cycle, and the accumulator of step *k* reads the flag of
the group its rotation line selects.

A restart always loads the accumulator, because it still holds the previous frame's sum, also when
no frame is valid. A latent of a frame that is not valid is loaded with whatever its accumulator
holds, and the framer never sends it.

Control groups
==============

Every control is decoded from the sequencer's next view and registered in a triplicated group
beside its loads, as in the Stage control document. The dense layer needs only two kinds of group.
A phase group holds the current phase as eight one-hot lines, and a record group holds a line per
bank for each of ``records[1]`` to ``records[3]``, set when that record is valid. Every control of
the layer is the AND of one voted phase line and one voted record line, or a phase line alone:

* the weight select line of position *q* and bank *b* is phase line (12 + *q*) mod 8 AND the line
  of bank *b* of ``records[(12 + q) / 8]``, and a late position takes either bank line,
* rotation line *i* is phase line (*i* + 14) mod 8, and line *k* is the restart of latent step *k*
  and also the load of its latent register, one cycle after the accumulator is complete,
* the late weight copy loads on phase line 7 AND a bank line of ``records[2]`` when one of its
  weights differs from that bank, and its data take the bank lines of ``records[2]`` alone, so
  they hold still between loads,
* the latent shift copy loads on phase line 5 AND a bank line of ``records[2]``,
* the activation register of group *g* in the conv layer loads on phase line (11 + *g*) mod 8.

The activation and latent registers therefore load in every frame slot, also for a frame that is
not valid. Such a frame's activations are zeros, because its conv tree was skipped, and its latents
are never sent. The AND gates sit after the voters, so a flipped copy is still outvoted before it
can reach a load. The paths below are inside ``u_mac_array.u_dense_layer``, and the loads are those
of one bit.

.. list-table::
   :header-rows: 1
   :widths: 30 18 26 26

   * - Group
     - Bits, groups (small / large)
     - Decoded from the view
     - Loads of one bit (small / large)
   * - ``g_phase[n].u_phase``
     - 8, 2 / 4
     - Phase, one-hot
     - Row sum multiplexers and restarts of 4 accumulators, select AND gates of its rows, the copy
       and latent gates, about 90 / 100
   * - ``g_record[n].u_record``
     - 6, 1 / 2
     - Bank lines of ``records[1]`` to ``records[3]``, if valid, clocked on change
     - Select AND gates of up to 8 rows, 64 / 64

A gated register group (``bae_gated_group``) holds its clock gate, its flops and, where the next
stage needs one, its live flag. In the MAC array's dense side its gate opens on a condition built
from the lines above and from live flags, so it has no enable register of its own. The conv layer's
pipeline groups keep theirs (``g_issue_gate[n].u_issue`` and ``u_tree``, each with
``g_enable.u_enable``), and the conv layer keeps ``u_issue_select``, ``g_slot[j].u_issue_operand``
and ``u_result_bank``, which holds the bank of the requantization at age 10 + *g*.

The dense layer holds 22 control bits in the small build and 44 in the large build. A weight
multiplexer line is an AND gate that drives the multiplexers of its row (12 / 72 loads). The groups
reload in every cycle.

Latency
=======

*T* is the cycle in which the latest lane's last raw word of the frame is at the port, which is
age 5.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Step
     - Age
     - Cycle
   * - Word 7 in the aligned register
     - 7
     - *T* + 2
   * - Operands loaded
     - 9
     - *T* + 4
   * - Group 7 issued in the conv layer
     - 16
     - *T* + 11
   * - Activations of group 7 held
     - 19
     - *T* + 14
   * - Last dense product (group 7, latent 7)
     - 26
     - *T* + 21
   * - Last row sum
     - 28
     - *T* + 23
   * - Last accumulator complete
     - 29
     - *T* + 24
   * - Every latent held, frame assembled
     - 30
     - *T* + 25
   * - Send decision
     - 44
     - *T* + 39
   * - First output word
     - 45
     - *T* + 40

The frame waits 14 cycles in the framer's buffer.

Framer
======

The framer takes the stage constants from ``bae_pkg``, so its assembly is at age 30
(``FRAME_READY`` - 1) and reads the bank and frame-zero flag of ``records[3]``. Two of its rules
depend on the gap between capture, assembly and send.

Lane-error flag
   Input capture holds the frame's lane-error flag from age 9 to 16, and the framer's flag flop
   takes it at age 16 and holds it from 17 to 24, when the next frame's flag replaces it. That is
   before the assembly at age 30, so a second flop takes the flag at age 24 (strobe
   ``u_flag_hold_strobe``, the frame at age 24 valid) and holds it from 25 to 32. The header reads
   the second flop.

Buffer entry at the send decision
   The pointer moves at every assembly slot, written or not, and a frame is written into the entry
   the pointer names in its assembly cycle. Between the assembly at age 30 and the send decision at
   age 44 the pointer moves twice (``SEND_LAG``, the number of assembly slots from age 30 up to age
   43), so the send decision loads the entry two behind the pointer, which is the one written at
   age 30. The buffer keeps three entries, although two would do.


RESYNC, re-phase and fast RESET
===============================

At a RESYNC effect and at a re-phase the view shows no valid record for the frames in flight. Every
position then selects no weight, so the groups of those frames multiply by zero, and no issue, tree,
late weight or shift register loads for them. Their latent registers are loaded with whatever the
accumulators hold, and the framer drops those frames. Some activation registers still hold the
dropped frame's values until their group is loaded again, but with no weight selected they only keep
their multipliers still. The accumulators keep their partial sums until the restart of the next
valid frame, which always loads.

A re-phase moves the phase, and with it the position lines and the rotation, in the same cycle as
the records, so the frame that starts at the re-phase begins every stage at step 0 and has no
earlier frame to mix with. After a RESYNC the first frame starts at the next marker.

A fast RESET clears every group to the decode of the reset view: phase 0 and no valid record, so no
select line and no copy load is set. The phase groups come out of reset on the line of phase 0.
The datapath registers are cleared by the same reset.

Bank swap
=========

Each group and half reads the bank of its own frame. At a swap, groups of frame *F* still read the
old bank through their position lines while groups of frame *F* + 1 already read the new one, in the
same cycle, and the late weight register and the latent shift register hold *F*'s values. A frame
never mixes banks, because each of its positions and the two copied fields take the record of that
frame.

Upsets
======

Both kinds of group are triplicated and reloaded every cycle from the decode of the sequencer's
next view, so a flipped copy is outvoted in the cycle it is wrong and overwritten at the next edge,
and the mismatch counts in ``UPSETS``. The AND gates behind the voters hold no state. An illegal
sequencer encoding behaves as the Stage control document describes.

The activation registers, the late weight register and the latent shift register are datapath.
Each holds values of one frame only and is loaded again for the next, so an upset in one of them
damages at most that frame. The late weight register loads only when a weight differs from the
bank, and a flipped bit is such a difference, so the next frame's load corrects it. The weights and the dense shift stay protected in the banks, and the
Upsets section of the interface specification names these per-frame copies with the MAC pipeline.

The live flags are datapath too. Each belongs to one group or one latent step and so to one frame in
every cycle. A flipped flag drops one row sum or lets a stale one through into the accumulator of
one latent of that frame. A missed or extra edge of a gate of one group or step does the same to
that frame. A missed edge of the row sum gate in step 0 leaves the sum of the previous step in
place, which reaches only the new frame, because the old frame had already taken it.

Verification
============

The MAC unit testbench (``make unit-mac``) checks every latent of every frame against its own model
in the cycles the latent is held, in both builds. Its weights include the ends of the range (-32 and
+31) and signs that alternate from one latent, filter and input to the next, and its frames include
all-zero and full-scale ones. Its frames alternate between the banks, the bank contents change at
age 24 of the last frame that reads them, drops like those of a RESYNC clear the records of the
frames in flight, a reset hits traffic, and single copies of every kind of group are flipped. It
also flips live flags, forces a missed or an extra edge on the gates of one group or step at ages 20
to 26, and flips bits of the late weight and latent shift copies while they are read, and then
requires that at most one frame differs from the model and every later frame is exact. The top-level
cases check the link output against the model, and the cases ``lane_error_flag``,
``lane_error_hold``, ``buffer_order`` and ``frame_order_resync`` aim at the framer's lane-error flag
and buffer order.

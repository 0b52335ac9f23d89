=====================
Stage control
=====================

Every stage of the frame path (input capture, the conv and dense layers and the output framer)
needs a few control values in every cycle: whether it holds a valid frame, which weight bank that
frame uses, which of its eight steps it is in, and the enables of its clock gates. In the large
build some of these values drive thousands of loads. The dense layer's group select alone reaches
about 4,800 multiplexer inputs, and a single layer clock gate drives up to 800 flops. Decoding them
combinationally from the sequencer's voted phase and frame records put the whole decode, the voter
and an unbuffered net of that size in one cycle, and the large build missed 64 MHz by far.

We therefore decode every stage control one cycle early and register it beside its loads. The
values a stage sees in each cycle are the same as before, so nothing changes at the ports or in the
registers. This page describes how the controls are produced, how they are protected, and how they
behave at the edges of normal operation.

Next view of the sequencer
==========================

The sequencer's *view* of a cycle is what every stage reads in that cycle: the RUN flag, the phase
and the seven frame records (valid, bank, frame-zero). The sequencer already computes the next
cycle's phase, state and records from the lane status of the next cycle. It now also presents the
complete view of the next cycle (``seq_next``), with every adjustment that used to be applied in
the cycle itself:

* A RESYNC whose effect cycle is the next cycle. The view then shows ACQUIRE, no valid record, and
  the phase counted on without the marker's load, exactly as the specification gives for the
  effect cycle.
* A FRAME_ZERO whose effect cycle is the next cycle and whose phase there is 0. The view then
  shows the frame-zero flag on the newest record.
* Records are valid only in RUN.
* A swap request committed over I2C in the current cycle. The newest record of the next view
  already takes its bank from the pending swap including that request, as the records always
  have, so a ``CONTROL.SWAP`` write that commits in the cycle before phase 0 moves the frame that
  starts at that phase 0 to the new bank in every stage.

The fast-command decoder knows a command's effect cycle several cycles ahead, so it hands the
sequencer the effects due in the next cycle as well as those due now. The effect cycles in the
specification do not move.

Stage control registers
=======================

Each stage decodes its controls for cycle *t* + 1 from ``seq_next`` in cycle *t* and registers
them. A stage that starts *S* cycles after its frame's phase 0 takes the record of that frame and
its step within the frame, (phase - *S*) mod 8, as before. What is registered is already in the
form the loads want:

* the valid bit and the bank of the stage's frame,
* the step as a one-hot select, combined with the bank where a multiplexer picks a weight row
  (16 lines for the large dense layer: 2 banks by 8 groups),
* single strobes such as the accumulator restart (step 0), the latent load and the operand load,
* the enable of each clock gate.

These registers are control, so each is triplicated like the rest of control. A *load group* is
one register with three copies in kept hierarchies and one voter, loaded in every cycle from the
decode of ``seq_next``. A group drives at most about a hundred loads, and a control that reaches
more loads is split into several groups with the same input, each placed beside its own loads. For
example, the dense layer has one group per latent row, each driving the 72 weight multiplexers of
that row, and the conv layer has one group per set of about a dozen multiplier slots for the
operand isolation. A clock gate drives at most 256 flops, and each gate's enable comes from a
voter of its own.

Because a group is reloaded every cycle from the sequencer's next view and not from its own voted
output, a flipped copy is overwritten at the next clock edge. Its voter masks the flip in the cycle
it is wrong, and the mismatch counts in ``UPSETS`` like that of any other self-correcting
register. The decode that feeds the groups reads the sequencer's voted next state, so a flip in a
sequencer copy never reaches a stage control either.

Reset
=====

The stage control registers sit in the frame path's reset domain, so ``rst_ni`` and the fast RESET
clear them. Their reset value is the decode of the sequencer's reset view: phase 0, ACQUIRE and no
valid record. In the first cycle after a reset every stage therefore sees exactly what it saw
before this change.

Clock gates no longer open while their reset is asserted. The asynchronous reset alone clears the
gated flops. In simulation from a random initial state the internal resets may already start low
and then never fall, so a testbench holds ``rst_ni`` high for a few cycles after time zero, until
the reset synchronizers have released, and only then asserts it. Every internal reset then has a
falling edge and clears every flop. Flops whose value must be known as soon as reset ends, such as
the link output, are reset directly.

Cases at the edges
==================

Layer transition
   At step 7 of the dense layer for frame *F* and step 0 for frame *F* + 1 the registered bank
   select and the accumulator restart change together, one cycle after they were decoded. A flip
   in one copy of either group in that cycle is outvoted and does not change which frame's bank
   the row reads.

Bank swap
   A swap at phase 0 changes the bank of the newest record in the next view, so the stage that
   starts at that phase 0 sees the new bank in its first step, as before. A frame never mixes
   banks, because every group of a stage takes the same decode.

RESYNC and re-phase
   The next view shows the RESYNC effect cycle and a re-phase at a marker one cycle ahead, so the
   stages drop the frames in flight in the same cycle as before.

Fast RESET
   The registers are cleared with the rest of the frame path and come out of reset with the
   decode of the reset view.

Illegal sequencer encoding
   An illegal encoding of a voted sequencer register, which needs two flipped copies or an
   arbitrary start state, is not visible in the next view that was decoded one cycle earlier. The
   inner stages therefore work on the frames in flight for one cycle more, but none of that work
   reaches the link: the framer starts a frame only while the sequencer's current view is in RUN,
   a single load taken from the voted state in the same cycle. An illegal encoding therefore drops
   the frame due next, exactly as the specification gives. From an arbitrary start state the stage
   controls are themselves arbitrary in cycle 0 and follow the sequencer's next view from cycle 1,
   so the 16-cycle recovery bound is unchanged.

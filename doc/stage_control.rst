=====================
Stage control
=====================

Every stage of the frame path (input capture, the conv and dense layers and the output framer)
needs a few control values in every cycle: whether it holds a valid frame, which weight bank that
frame uses, which of its eight steps it is in, and the enables of its clock gates. In the large
build some of these values drive thousands of loads. The dense layer's group select alone reaches
about 4,800 multiplexer inputs, and a single clock gate per layer would drive up to 800 flops.
Decoding them
combinationally from the sequencer's voted phase and frame records would put the whole decode, the
voter and an unbuffered net of that size in one cycle, which the large build cannot meet at 64 MHz.

We therefore decode every stage control one cycle early and register it beside its loads. A stage
sees in each cycle the values that a decode of the sequencer's current view would give, so the
early decode is invisible at the ports and in the registers.

Next view of the sequencer
==========================

The sequencer's *view* of a cycle is what every stage reads in that cycle: the RUN flag, the phase
and the seven frame records (valid, bank, frame-zero). The sequencer already computes the next
cycle's phase, state and records from the lane status of the next cycle. It also presents the
complete view of the next cycle (``seq_next``), with every adjustment that a decode in the cycle
itself would apply:

* A RESYNC whose effect cycle is the next cycle. The view then shows ACQUIRE, no valid record, and
  the phase counted on without the marker's load, exactly as the specification gives for the
  effect cycle.
* A FRAME_ZERO whose effect cycle is the next cycle and whose phase there is 0. The view then
  shows the frame-zero flag on the newest record.
* Records are valid only in RUN.
* A swap request committed over I2C in the current cycle. The newest record of the next view
  already takes its bank from the pending swap including that request, as the records do, so a
  ``CONTROL.SWAP`` write that commits in the cycle before phase 0 moves the frame that
  starts at that phase 0 to the new bank in every stage.

The fast-command decoder knows a command's effect cycle several cycles ahead, so it hands the
sequencer the effects due in the next cycle as well as those due now. The effect cycles in the
specification do not move.

Stage control registers
=======================

Each stage decodes its controls for cycle *t* + 1 from ``seq_next`` in cycle *t* and registers
them. A stage that starts *S* cycles after its frame's phase 0 takes the record of that frame and
its step within the frame, (phase - *S*) mod 8. What is registered is already in the
form the loads want:

* the valid bit and the bank of the stage's frame,
* the step as a one-hot select, combined with the bank where a multiplexer picks a weight row,
* single strobes such as the accumulator restart (step 0), the latent load and the operand load,
* the enable of each clock gate.

These registers are control, so each is triplicated like the rest of control. A *load group* is
one register with three copies in kept hierarchies and one voter, loaded in every cycle from the
decode of ``seq_next``. A group drives at most about a hundred loads, and a control that reaches
more loads is split into several groups with the same input, each placed beside its own loads. For
example, the conv layer has one group per set of about a dozen multiplier slots for the operand
isolation. A clock gate drives at most 256 flops. In the conv layer each gate's enable comes from
a voter of its own. The dense layer needs only voted phase and record lines and builds its weight
selects and gate enables from them with AND gates after the voters (Dense schedule document).
Input capture and the framer decode their few gate enables from the voted value of a stage group
(next section).

Because a group is reloaded every cycle from the sequencer's next view and not from its own voted
output, a flipped copy is overwritten at the next clock edge. Its voter masks the flip in the cycle
it is wrong, and the mismatch counts in ``UPSETS`` like that of any other self-correcting
register. The decode that feeds the groups reads the sequencer's voted next state, so a flip in a
sequencer copy never reaches a stage control either.

Groups of input capture and framer
==================================

The groups below sit in ``bae_input_capture`` and ``bae_framer``, next to the logic they drive.
Each is one ``bae_tmr_reg``, and its instance path names the unit and the stage (for example
``u_input_capture.u_word_stage``). These units have few clock gates and small selects, so a group
holds the stage's valid bit, bank and step or a strobe, and the select lines and gate enables are
decoded from its voted value. A flipped copy is outvoted before the decode, as in any other group.
The start of a stage is given in cycles after its frame's phase 0.

.. list-table:: Input capture
   :header-rows: 1
   :widths: 24 8 34 34

   * - Group
     - Bits
     - Decoded from the view
     - Drives, after the voter
   * - ``u_word_stage``
     - 6
     - Valid bit, bank and step of the word stage (start 0), and step 0 of the operand load
       (start 8) with its frame valid
     - The 16 select lines of the calibration shifts (bank and step), the first-word flag of the
       header check, the clock gates of the eight capture slots (valid and step), and the operand
       strobe, which enables the clock gate of each lane's operands, the lane-error events and the
       frame's lane-error flag

.. list-table:: Output framer
   :header-rows: 1
   :widths: 24 8 34 34

   * - Group
     - Bits
     - Decoded from the view
     - Drives, after the voter
   * - ``u_flag_strobe``
     - 1
     - Step 0 of the lane-error flag capture (start 16), frame valid
     - Enable of the flag flop
   * - ``u_flag_hold_strobe``
     - 1
     - Step 0 of the flag hold (start 24), frame valid
     - Enable of the second flag flop, which the header reads
   * - ``u_assembly``
     - 4
     - Slot (step 0), write (step 0 and valid), bank and frame-zero flag of the assembly (start 30,
       ``records[3]``)
     - Buffer pointer, the clock gates of the three buffer entries (write and the voted pointer),
       the 16 multiplexers of the frame counter for write and for frame-zero, header bank bit
   * - ``u_send_strobe``
     - 1
     - Step 0 of the send decision (start 44), frame valid
     - Start of the word counter, together with ``seq.run``, and the clock gate of the output
       register

Input capture holds one group of 6 bits, and the framer three groups of 1 bit and one of 4 bits, in
both builds. No gate of these units drives more than 160 flops: a capture slot has 48 / 16 flops
(large / small), the operands of a lane 128, and a buffer entry and the output register 160 / 96
each.

The deskew delay of each lane in input capture has a clock gate as well, but its enable is not a
stage control. It is taken straight from the sequencer's voted deskew of the lane and the phase of
its next view: the delay loads while the lane is deskewed and in the cycle before every phase 0.
A deskew changes only at phase 0, so the delay always holds the previous aligned word when the
deskew selects it.

The send decision loads the buffer entry ``SEND_LAG`` assembly slots behind the pointer, two with
the assembly at start 30, which is the entry the frame was written into. The Dense schedule
document gives the reasons for the second flag flop and the lag.

The framer starts a frame when the send strobe is set, ``seq.run`` of the current view is 1, and
the previous frame is in its last word or done. ``seq.run`` comes from the sequencer's voted state
in the same cycle and drives this one gate only. The output register's gate does not wait for it.
At a send decision that ``seq.run`` stops, the register loads the entry, but no frame is started
and the link stays idle. While a frame is sent, the voted word count picks the word of the output
register that goes to the link.

Reset
=====

The stage control registers sit in the frame path's reset domain, so ``rst_ni`` and the fast RESET
clear them. Their reset value is the decode of the sequencer's reset view: phase 0, ACQUIRE and no
valid record. In the first cycle after a reset every stage therefore sees what a decode of the
reset view gives.

Clock gates do not open while their reset is asserted, and the asynchronous reset alone clears the
gated flops. In simulation from a random initial state the internal resets may already start low
and then never fall, so a testbench holds ``rst_ni`` high for a few cycles after time zero, until
the reset synchronizers have released, and only then asserts it. Every internal reset then has a
falling edge and clears every flop. The unit testbenches of the sequencer, input capture and
fast-command decoder and the formal simulations do this, with the RTL assertions switched off
until the reset is asserted. Flops whose value must be known as soon as reset ends are reset
directly and sit behind no gate. The link output is the idle word while the framer's voted
``sending_q`` is 0, so ``link_word_o``, ``link_sof_o`` and ``link_valid_o`` are known from the
first cycle after reset, whatever the output register, which has no reset, holds.

Cases at the edges
==================

Layer transition
   The dense layer has no single transition between frames. Group *g* moves from frame *F* to
   *F* + 1 at age 12 + *g* of *F* + 1, and the accumulator of latent step *k* restarts at age 14 +
   *k*, so in most cycles some groups work on *F* and the others on *F* + 1. Each group reads the
   position lines of its own frame, and a flip in one copy of a select or rotation group is
   outvoted in the cycle it occurs. The Dense schedule document gives the groups of the MAC array.

Bank swap
   A swap at phase 0 changes the bank of the newest record in the next view, so the stage that
   starts at that phase 0 sees the new bank in its first step. A frame never mixes
   banks, because every group of a stage takes the same decode.

RESYNC and re-phase
   The next view shows the RESYNC effect cycle and a re-phase at a marker one cycle ahead, so the
   stages drop the frames in flight in the effect cycle that the specification gives.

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
   controls are arbitrary in the first cycle, like the sequencer's own registers, and equal the
   decode of the sequencer's view from the next cycle on, so the 16-cycle recovery bound is
   unchanged.

Verification
============

The stage controls are checked against a decode of the current view:

* The latency proof (``latency.frames`` in ``make formal``) asserts in every cycle from reset that
  every group of input capture and framer equals that decode and that no frame starts outside
  RUN. The top level runs with free lanes, fast commands and ``rst_ni``.
* The recovery proof (``recovery.small_prove`` and ``recovery.large_prove``) starts input
  capture and framer beside the sequencer with every copy free. It asserts that no frame starts
  outside RUN in any cycle, and that every group equals the decode from the second cycle on.
* The sequencer voter proof compares ``seq_next_o`` too, so a flipped sequencer copy never
  reaches the next view.
* The input capture unit test flips single copies of its groups in traffic and checks the
  operands and the ``upset_o`` flag.

The same properties run as concurrent assertions in the Verilator simulations of the latency and
recovery harnesses.

==================
Upset protection
==================

Every flop of Baelo-AE falls in one of three classes. Control and configuration flops are
triplicated through ``bae_tmr_reg``: three copies in kept hierarchies, a majority voter and a
mismatch flag. Every copy loads the voted next state at each edge, or holds it already, so a flipped
copy is overwritten at the next edge. Registers that hold for long stretches are clocked on change
(section Clocked on change below). The weight items are held in scrub segments of three
``bae_weight_copy`` instances each and repaired by the scrubber. Everything else is datapath. An
upset there damages at most the frame that passes through the flop, and the specification says so.

The stage control registers are triplicated the same way but take no feedback from their own
output. They reload every cycle from the decode of the sequencer's view of the next cycle, which
overwrites a flipped copy just as well. Their groups are listed in the Stage control document.

The table below was made by reading each unit's RTL for its registers. Registers clocked on
change are marked (g). ``make synth`` counts the triplicated copies and their clock gates in the
netlist and fails if any group is short.

.. list-table::
   :header-rows: 1
   :widths: 16 42 14 28

   * - Unit
     - Triplicated, self-correcting
     - Scrubbed
     - Datapath
   * - Resets
     - Both reset synchronizers (three two-flop chains each, voted by a fixed-cell majority)
     -
     -
   * - Input capture
     - Per lane: word count, and lock state, offset, hunt run, skip flag, bad-header and
       bad-frame counts and frame-bad flag as one group (g). Per frame: sampled lane enables and
       good flags as one group (g). Stage controls: valid bit, bank and step of the word stage and
       the operand load strobe, as one group.
     -
     - Raw and previous raw word, aligned word, deskew delay word, capture slots, operand register,
       frame lane-error flag
   * - Layer sequencer
     - State, phase, phase-counted flag, miss count, frame records, deskews and their history,
       drift flags, frame-zero pending, re-phase flag, active bank, swap pending
     -
     - None. Two history registers feed assertions only and are removed in synthesis.
   * - Weight store
     - Scrub pointer
     - Every item of both banks, each copy of each segment behind its own clock gate
     -
   * - MAC array
     - Stage controls of both layers: weight-row and operand selects, issue valid, clock-gate
       enables, accumulator restart, latent load, requantization banks
     -
     - All pipeline registers of both layers and the latents, and the live flag beside every
       zero-skipped register group (conv issue gates and adder tree, dense adder tree and
       accumulator gates). A register that holds the sequencer's current view for the assertions
       is built only with assertions on.
   * - Output framer
     - Buffer pointer, sending flag, word count, frame counter (g). Stage controls: lane-error flag
       strobe, assembly slot, write, bank and frame-zero flag, send strobe.
     -
     - Frame lane-error flag, frame buffer, output register
   * - I2C target
     - Filtered line state (g), bit and byte state (state, shift register, bit count, pointer,
       ACK) (g), register file (lane enables, sticky flags, counters and snapshots) (g)
     -
     - The first two synchronizer flops, whose single upsets the glitch filter removes
   * - Fast-command decoder
     - Sampling flop, shift register, bit position. Lock, word count and reset count as one
       group (g). Pending effects, effects and invalid flag as one group (g).
     -
     -

Weight store
============

Each bank is built from 32 instances of ``bae_weight_segment``. A segment holds its three
``bae_weight_copy`` instances, the voter, the mismatch detector, the write select and the
segment's clock enable. Every copy has its own clock gate, which opens only when the segment is
written or when the scrubber visits it with a mismatch, so an upset in one gate leaves at most one
copy stale. The segments of both banks, the scrub pointer and ``bae_store_access`` (the address
decode and the readback) are placed in ``bae_store_banks`` (instance ``u_banks``), which the
classifier's tree store uses as well. The store itself keeps only the item masks and the bank
layout.

A flip of a copy gate's latch in a clock-high phase gives its copy an extra edge in mid-cycle. The
copy then loads its segment's next value early, the written item or the voted value, so no item
goes wrong, but ``UPSETS`` can be one off. A repair made early is not counted, because the copies
agree at the next edge, and a write that follows an early load meets copies that disagree and is
counted. In the classifier's tree store the copy gates sit behind group gates (Tree store group
gates), whose latch flips have the same effect.

A segment is parameterized by ``ITEM_MASK``, the bits that each of its items stores, and not by
its position. Segments with the same kind of items are therefore the same module. The small build
has five kinds and the large build three, and every segment of the large build from 1 to 30, for
example, holds 52 weights. The voter proof takes each kind once (Formal verification, section
Weight store).

The gates stay closed during reset, and the asynchronous reset alone clears the copies. Verilator
applies an asynchronous reset only at its falling edge, and an idle segment gets no clock, so a
simulation must give the store's reset a falling edge after time zero. The store's unit test and
its formal simulation start with ``rst_ni`` high and drive it low, and the top-level testbench
holds the configuration reset released until its power-up reset.

Clocked on change
=================

A ``bae_tmr_reg`` with ``CLOCK_ON_CHANGE`` set puts each copy behind its own clock gate, inside the
copy's kept hierarchy. The gate enable is ``q_q != d_i``, computed from that copy alone, so a copy
is clocked exactly when its next value differs from what it holds. After every edge it holds
``d_i`` of the cycle before, as a plain copy does. The voter, the mismatch flag and the reset are
the same, and the enable has no reset term.

A flipped copy differs from ``d_i`` at once, so its gate opens and the next edge corrects it. An
upset in one copy's gate latch or comparator gives that copy an extra edge, which at worst loads a
``d_i`` that is still settling, or a missed edge, which leaves it one value behind. Either way the
other two copies outvote it, the mismatch is counted in ``UPSETS``, and the copy is corrected at
the next edge because its own enable then sees the difference. A gate shared by the three copies
would be a single point of failure (one missed edge at a frame counter increment would leave all
three behind), so the copy check of ``make synth`` requires exactly one gate in each gated copy,
clocked by the core clock and clocking every flop of that copy. The unit test ``unit-tmr`` forces
extra and missed edges and flips in both clock phases, and the proofs ``tmr_reg.gated_copy0`` to
``2`` and ``tmr_reg.gate0`` to ``2`` of ``make formal`` cover a free copy and a free gate enable.

The gated registers clear through their asynchronous reset alone, like the weight copies, so the
reset must fall after time zero in simulation as well. The unit testbenches of the I2C target,
the fast-command decoder and input capture check the gated copies right after the first reset
(input capture through the lane status it compares in every cycle), and the I2C testbench
and the top-level case ``reset_values`` then read every register, ``UPSETS`` included.

Upset injection
===============

The upset-injection case (``upset_injection`` in ``make test``) flips random copies from the full
list of ``bae_tmr_copy`` and ``bae_weight_copy`` instances, which a generator takes from the
elaborated hierarchy, and checks that each flip is corrected within 64 cycles, that every frame
still matches the model, and that ``UPSETS`` counts the corrections.

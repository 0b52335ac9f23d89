==================
Upset protection
==================

Every flop of Baelo-AE falls in one of three classes. Control and configuration flops are
triplicated through ``bae_tmr_reg``: three copies in kept hierarchies, a majority voter and a
mismatch flag, and every copy reloads the voted next state each cycle, so a flipped copy is
overwritten at the next edge. The weight items are held in scrub segments of three
``bae_weight_copy`` instances each and repaired by the scrubber. Everything else is datapath. An upset there damages at most the frame
that passes through the flop, and the specification says so.

The stage control registers are triplicated the same way but take no feedback from their own
output. They reload every cycle from the decode of the sequencer's view of the next cycle, which
overwrites a flipped copy just as well. Their groups are listed in the Stage control document.

The table below was made by reading each unit's RTL for its registers. ``make synth`` counts the
triplicated copies in the netlist and fails if any group is short.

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
     - Per lane: lock state, offset, hunt run, word count, skip flag, bad-header and bad-frame
       counts, frame-bad flag. Per frame: sampled lane enables and good flags. Stage controls:
       calibration shift select, first-word strobe, operand load strobe, and the gate enable of
       every capture slot and of every lane's operand register.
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
     - All pipeline registers of both layers and the latents. A register that holds the
       sequencer's current view for the assertions is built only with assertions on.
   * - Output framer
     - Buffer pointer, sending flag, word count, frame counter. Stage controls: lane-error flag
       strobe, assembly slot, write, bank and frame-zero flag, send strobe, shift register load
       selects, and the gate enable of every buffer entry and of the shift register.
     -
     - Frame lane-error flag, frame buffer, output shift register
   * - I2C target
     - Filtered line state, bit and byte state (state, shift register, bit count, pointer, ACK),
       register file (lane enables, sticky flags, counters and snapshots)
     -
     - The first two synchronizer flops, whose single upsets the glitch filter removes
   * - Fast-command decoder
     - Sampling flop, shift register, bit position, lock, word count, reset count, pending
       effects, invalid flag
     -
     -

Weight store
============

Each bank is built from 32 instances of ``bae_weight_segment``. A segment holds its three
``bae_weight_copy`` instances, the voter, the mismatch detector, the write select and the
segment's clock enable. Every copy has its own clock gate, which opens only when the segment is
written or when the scrubber visits it with a mismatch, so an upset in one gate leaves at most one
copy stale. The store keeps the address decode, the scrub pointer, the readback and the bank
layout.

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

Upset injection
===============

The upset-injection case (``upset_injection`` in ``make test``) flips random copies from the full
list of ``bae_tmr_copy`` and ``bae_weight_copy`` instances, which a generator takes from the
elaborated hierarchy, and checks that each flip is corrected within 64 cycles, that every frame
still matches the model, and that ``UPSETS`` counts the corrections.

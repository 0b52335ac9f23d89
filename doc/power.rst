=====
Power
=====

Most of the power of Baelo-AE goes into flops that are clocked in every cycle. With shower-like
input most channels are zero, and the multipliers see isolated operands whenever their activation
is zero. The MAC array therefore also skips the pipeline registers of a stage in the cycles in
which that stage can only receive zeros, and the dense layer shares its weight select registers
between latent rows wherever the load limit allows it. The triplicated control registers are
still reloaded in every cycle, which is where most of the remaining power goes.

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
   * - Dense products
     - The frame is valid and one of the P activations of the cycle is nonzero
     - The partial sums
   * - Dense adder tree, per clock gate
     - The frame is valid and the products were loaded
     - The tree sum, or zero for the accumulator if the gate's live flag is clear
   * - Dense accumulators, per clock gate
     - The frame is valid, and the accumulator restarts or a tree row of the gate was live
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
per row (72 loads).

Results
=======

The figures below come from ``make power POWER_BUILDS=small`` on the small build, with activity
from the Icarus run of the synthesized netlist over 1,000 frame slots of shower traffic, which the
model checked bit for bit. *Before* is the same target on the RTL without zero skip and select
groups. Clock is the dynamic power that remains when every data net is held still. The split of
the earlier run into cell classes was summed from OpenSTA's power per instance with the same class
rules.

.. list-table:: Power per unit, small build (mW)
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Unit
     - Before
     - After
     - Clock after
     - Data after
   * - MAC array
     - 8.058
     - 5.823
     - 2.014
     - 3.806
   * - Input capture
     - 1.522
     - 1.522
     - 1.126
     - 0.395
   * - I2C target
     - 1.465
     - 1.465
     - 1.464
     - 0.001
   * - Output framer
     - 0.973
     - 0.973
     - 0.788
     - 0.185
   * - Sequencer
     - 0.458
     - 0.458
     - 0.406
     - 0.052
   * - Fast-command decoder
     - 0.394
     - 0.394
     - 0.272
     - 0.121
   * - Weight store
     - 0.331
     - 0.333
     - 0.251
     - 0.074
   * - Reset synchronizers
     - 0.050
     - 0.050
     - 0.050
     - 0.000
   * - Total
     - 13.250
     - 11.017
     - 6.370
     - 4.634

.. list-table:: Power per cell class, small build (mW)
   :header-rows: 1
   :widths: 40 20 20 20

   * - Cell class
     - Cells after
     - Before
     - After
   * - Flops of triplicated copies
     - 7,260
     - 5.076
     - 3.815
   * - Other flops
     - 1,422
     - 3.917
     - 3.080
   * - Logic
     - 44,174
     - 2.321
     - 2.252
   * - Buffers
     - 16,896
     - 1.503
     - 1.500
   * - Clock gates
     - 206
     - 0.433
     - 0.370

The small build draws 11.0 mW and still misses its target of 8 mW. ``make synth`` for the small
build gives 69,958 cells and 8,682 flops, against 71,529 cells and 9,014 flops before. The large
build was neither synthesized nor measured with these changes.

Where the rest goes
===================

Most of what remains is the clock power of triplicated registers that hold still. The I2C target
alone has 427 flops, all of them triplicated and reloaded in every cycle, and they toggle only
while the bus is active. The sequencer's frame records, the framer's frame counter, the lane lock
state and most of the fast-command decoder behave the same way. Clocking those copies only when
they change is a change to the protection scheme and is described below for review. It has not
been built.

Proposal: clock held triplicated registers on change
====================================================

Today every copy of a ``bae_tmr_reg`` loads ``d_i`` at every edge. We would give the register a
parameter that puts each copy behind its own clock gate, inside the copy's kept hierarchy, with
the enable ``copy_q != d_i`` computed from that copy alone. A copy is then clocked exactly when
its next value differs from what it holds, so after every edge it holds ``d_i`` of the previous
cycle, as it does now. The voter, the mismatch flag and the reset are unchanged, and the enable
has no reset term. The weight store's segments already work this way, with a gate per copy that
opens on a write or a mismatch.

The parameter would be set only where a register holds for long stretches: the I2C target's
line, byte and register state, the sequencer's records, deskews and bank state, the framer's
frame counter, the lane lock state and the fast-command decoder's counters. The stage control
groups change in most cycles and stay as they are. A gate costs about as much clock power as
one flop, so registers narrower than a few bits are better grouped or left alone. From the power
per instance of the run above, the flops of these registers draw about 2.3 mW of clock power in
the small build, 1.46 mW of it in the I2C target, and we expect about 2 mW of that to go. The
small build would then still be near 9 mW.

The change must survive the following upsets:

* A copy flips while its register holds. That copy now differs from ``d_i``, so its gate opens
  and the next edge corrects it, one cycle after the flip as today. The voter masks it in the
  meantime and the mismatch flag counts it.
* A copy flips in the cycle the register is written. Every copy that differs from the new value
  is clocked, and a copy that happens to hold it already needs no edge.
* A gate latch or comparator of one copy is upset. An extra edge reloads a value the copy already
  holds. A missed edge leaves that copy one value behind, where the voter masks it and the next
  cycle corrects it, and the mismatch is counted as an upset.
* A flip in the cycle that a fast RESET or ``rst_ni`` is released. The asynchronous reset clears
  every copy whatever its gate does, and the first edge after the release behaves as above.
* A flip while the copies hold for a long time. The comparator is combinational and sees the flip
  at once, so the flip is still corrected at the next edge, well inside the 64 cycles that the
  specification allows.

The first two cases are what the unit and top-level upset tests inject today.
The gate upset needs a new unit test of ``bae_tmr_reg`` that holds one copy's enable low for a
cycle. The voter proof of ``bae_tmr_reg`` would be rerun on the gated form, with a property that
each gated copy equals an ungated one whenever its gate logic is intact, and the netlist copy check
would count one gate per copy. The netlist upset test flips the synthesized copies and would show a
merged or shared gate as a lost correction.

=======================
Tree store group gates
=======================

Every copy of every segment of the tree store sits behind a clock gate of its own (the gate in
``bae_weight_copy``). A segment is clocked only when one of its items is written or when the
scrubber visits it while its copies disagree, yet each of these gates takes the core clock in every
cycle. The small classifier has 180 of them (the two empty segments at the end of each bank have
no flops and lose their gates in synthesis) and the large classifier 186. Before this change the
tree store drew 0.246 mW of clock power in the small build, most of it in the clock pins of these
gates.

We put a second gate in front of them. Each group gate stays closed unless its group is written or
repaired, so in steady traffic the copy gates behind it see no clock at all.

Arrangement
===========

A group is one copy index of one bank. Group gate (*b*, *c*) takes the core clock and drives the
clock input of copy *c* of every segment of bank *b*, so each build has six group gates, and in
the small build each drives 30 copy gates (31 in the large build). A segment then takes the clock of
each of its copies as an input. The copy gates, their enables and the copies themselves do not
change.

.. list-table:: Enable of group gate (*b*, *c*)
   :header-rows: 1
   :widths: 40 60

   * - Term
     - Set when
   * - ``write_valid_i`` and ``write_bank_i`` equal to *b*
     - an item of bank *b* is written in this cycle, mapped or not
   * - ``upset_o`` of any segment of bank *b*
     - a segment of bank *b* is clocked while its copies disagree, which includes every scrub
       repair

The group enable is the OR of the two terms. It is set in every cycle in which any segment of the
bank has its own clock enable set: a write decoded to a segment is a write to its bank, and a
repair is a visit with a mismatch, which sets the segment's ``upset_o``. A copy gate therefore sees
a clock edge in every cycle in which it would have opened before, and the copies are clocked in
exactly the same cycles. A write to an address past the last item opens the group for a cycle
and loads nothing. The copies clear through their asynchronous reset whatever the gates do, as
before.

Each group gate is a kept hierarchy (``bae_group_gate``) that holds its own bank compare, its own
OR of the 32 segment flags and its own ``bae_clock_gate``. Synthesis can then merge neither the
three gates of a bank nor their enable logic. The parameter ``GROUP_GATES`` of ``bae_store_banks``
builds them, and only the tree store sets it. The weight store keeps its copy gates on the core
clock.

Why one group per copy index
============================

A group gate in front of all three copies of a segment, or of a group of segments, would put one
latch in the clock path of every copy of those items. If that latch flipped while a write was due,
all three copies would keep the old value. The write would be lost, the copies would agree, and
the scrubber would never see it. With one group per copy index, a group gate reaches copy *c*
alone, and every item keeps two copies that a fault in the gate cannot touch.

Failing cases
=============

We went through a single upset in every part of a group gate, and in the parts around it whose
role changes. A flip of a gate latch while the core clock is low does nothing in any of them,
because the latch is transparent then and follows its enable again before the rising edge.

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - Upset
     - What the copies see
     - Outcome
   * - Group latch flips to 1 in a clock-high phase with the group closed
     - The group output rises in mid-cycle. The copy gates behind it were transparent, because
       their clock input stayed low, so each closes with the enable it has at that moment. Copy
       *c* of a segment that is written or repaired at the coming edge already has its enable set
       and is clocked half a cycle early, with the written or the voted value. The other copy
       gates close with their enables low.
     - Copy *c* alone loads, and with the value it would take at the edge. ``UPSETS`` can be one
       off: a repair made early is not counted, because the copies agree at the edge, and a write
       after an early load of copy *c* meets copies that disagree and is counted.
   * - Group latch flips to 0 in a clock-high phase with the group open
     - Copy *c* of the segments clocked in that cycle gets a shortened pulse. The rising edge had
       already passed, so the copy has normally loaded, and at worst a marginal pulse leaves it
       with a wrong value.
     - At most copy *c* of those items is wrong. It is outvoted, counted in ``UPSETS`` and
       repaired at the next visit, within 32 cycles.
   * - Enable of group (*b*, *c*) glitches high
     - The group opens while every copy gate behind it is closed
     - No copy loads
   * - Enable of group (*b*, *c*) glitches low in a write cycle
     - Copy *c* of the written item misses the edge and keeps its old value
     - As with a stuck copy gate: copy *c* stale, outvoted, repaired at the next visit within 32
       cycles and counted once
   * - Enable of group (*b*, *c*) glitches low in a repair cycle
     - Copy *c* misses the repair and keeps its flip past the visit
     - The visit is counted, and the next visit repairs the copy and counts it again. One flip
       gives two counts and lives up to 64 cycles, as with a stuck copy gate.
   * - Bank compare in group (*b*, *c*) gives the wrong answer
     - Either group (*b*, *c*) opens for a write to the other bank, with its copy gates closed, or
       it stays closed for a write to its own bank
     - No load, or copy *c* stale as in the write row above
   * - A copy flop flips
     - Unchanged. The next visit sees the mismatch and sets the segment's ``upset_o``, which opens
       the group for that cycle.
     - Repaired at the next visit, as without the group gates
   * - Copy gate latch flips while its group is closed
     - The copy gate sees no clock, so its latch stays transparent and follows its enable
     - No effect. Without the group gate such a flip in a clock-high phase gives its copy an
       extra edge.
   * - Mismatch compare of a segment gives the wrong answer in a visit
     - Unchanged. The compare is shared by the segment's three copy gates, and the group gates
       only OR its result.
     - Reads 1: the three copies reload the voted value. Reads 0: the repair waits one scrub
       round.
   * - A group gate fails to open for several cycles
     - Copy *c* of every segment of the bank that is written or repaired in those cycles stays
       behind
     - One copy per item, each repaired at its next visit once the gate opens again

A flip of a copy gate's latch in a clock-high phase gives the early edge of the first row as well,
with or without group gates, because it leaves that latch opaque and open for the rest of the
phase. The Upset protection document (section Weight store) gives the same caveat on ``UPSETS``.

The gate in front of all three copies of a segment was the arrangement we rejected (see Why one
group per copy index). We also looked at three group gates, one per copy index over both banks.
A fault would still reach one copy per item, but it would reach the copies of both banks, a write
to either bank would open the gates of both, and the saving over six gates is three idle clock
pins.

Timing and clock tree
=====================

The copy flops are now clocked through two gates in series. The copy gate's latch is transparent
while its input, the group gate's output, is low, and it closes at the rising edge of that output,
one gate delay after the core clock. Its enable must therefore be held past that edge, a hold check
on a gate enable that clock tree synthesis and hold repair see like any other. The group enable
adds one OR level over the segment enables before the group gate's setup check. The netlists of
``make synth-classifier-small`` are timed with an ideal clock, so neither figure shows up before
layout. The group gate's output drives 30 gate clock pins, which clock tree synthesis buffers.

Checks
======

* The copy check of ``make synth-classifier-small`` (``syn/check_copies.py``) also finds the group
  gates in the netlist. Every group gate must hold one gate cell clocked by the core clock, and the
  clock input of every weight copy under it must be driven by the group gate of its own bank and
  copy index. The count of copies stays 225.
* The tree store unit test (``unit-tree_store``, both builds) already counts the gated clock edges
  of every copy against its model in every cycle, so the copies must see exactly the edges they
  saw before. Four tests drive the group gates of every copy index.

  .. list-table::
     :header-rows: 1
     :widths: 26 74

     * - Test
       - Fault and expected outcome
     * - ``group_closed_write``
       - Enable held low through a write. Copy *c* stale, repaired at the next visit, counted once.
     * - ``group_closed_repair``
       - Enable held low in the repair visit of a flipped copy *c*. Repaired at the next visit,
         counted twice, within 64 cycles of the flip.
     * - ``group_latch_flip``
       - Latch set to 1 in the clock-high phase of a repair visit, then of a cycle whose write
         arrives after the rising edge. Copy *c* takes the voted or the written value at once, and
         ``UPSETS`` advances by 0 and by 1.
     * - ``group_open``
       - Enable held high for two scrub rounds with a write and a flip. No extra copy edge, and
         the write and the repair as before.

* The segment proofs (``tree_voter`` tasks of ``make formal``) already let one copy hold any value
  in any cycle, which covers everything a group gate fault can do to a copy. That the fault stays
  within one copy index is a property of the wiring, which the copy check checks in the netlist.
* The classifier's upset cases (``flips_in_flight``, ``random_mix_upsets``, ``write_meets_flip``)
  and the integration case ``upset_injection`` run on the new store.

Results
=======

The small classifier was synthesized with ``make synth-classifier-small`` and measured with ``make
power-classifier-small``, once on the revision before the group gates and once with them. The
copy check found 225 copies and 15,345 copy flops in both netlists, and 6 group gates with every
weight copy clocked by its own. In both runs the model matched all 1,099 decisions of both
netlists, 332 of them triggers. Power is in mW at the typical corner.

.. list-table:: ``make power-classifier-small``, before and after the group gates (mW)
   :header-rows: 1
   :widths: 34 16 16 17 17

   * - Figure
     - Before
     - After
     - Before, as synthesized
     - After, as synthesized
   * - Total (placement start decides the target)
     - 1.844
     - 1.659
     - 1.920
     - 1.735
   * - Tree store
     - 0.302
     - 0.120
     - 0.406
     - 0.225
   * - Tree store, clock
     - 0.246
     - 0.065
     - 0.246
     - 0.065
   * - Clock gates of the classifier
     - 0.277
     - 0.097
     - 0.277
     - 0.097

The group gates save 0.185 mW at the placement start, and the classifier still misses its target
of 1 mW. The other units moved by at most 0.004 mW between the netlists. The netlists have 216
and 222 clock gates, and the 6 new ones take the clock in every cycle. The large build was not
synthesized or measured with the group gates.

============
Path compare
============

The tree evaluator compares only the three nodes on each tree's path, one level per cycle. In the
cycle after word 7 every tree compares its root, in the next cycle the child that the root chose,
and in the cycle after that the grandchild that the first two decisions chose, whose decision picks
the leaf. A tree therefore has three feature multiplexers and three comparators where it had seven,
and a feature bit fans out to 3 ``TREES`` multiplexers instead of 7 ``TREES``. The decision still
leaves exactly ``LATENCY`` = 5 cycles after word 7. Nothing changes at the ports, in the register
map or in the sequencer's tokens, and every decision field stays bit-exact to the model.

The change is internal to the evaluator and the score unit. The sequencer gives the same four
strobes in the same cycles as before, decoded from the same voted state, and only their consumers
move. The adder tree, which had two stages of its own, is folded into the cycles that the path
leaves free.

Schedule
========

Cycles are those of the classifier specification (section Timing), with *W* the cycle of word 7 at
the port and *D* = *W* + 5 the decision cycle. The table gives what each cycle computes and what is
registered at its end.

.. list-table::
   :header-rows: 1
   :widths: 10 22 38 30

   * - Cycle
     - Strobe and bank
     - Computed in the cycle
     - Registered at the end
   * - *W* + 1
     - ``level_load[0]``, ``level_bank[0]``
     - Root of every tree, on the features in the receiver's word registers
     - Path bit *d0* of every tree, the held features, counter and lane-error flag
   * - *W* + 2
     - ``level_load[1]``, ``level_bank[1]``
     - Node 1 + *d0* of every tree, on the held features
     - Path bit *d1* of every tree
   * - *W* + 3
     - ``level_load[2]``, ``level_bank[2]``
     - Node 3 + 2 *d0* + *d1*, its decision *d2*, leaf 4 *d0* + 2 *d1* + *d2* of every tree, and
       the sums of groups of four leaves
     - Group sums
   * - *W* + 4
     - ``score_load``, ``score_bank``
     - Remaining adder levels, bias, saturation, threshold compare with the trigger enable of the
       cycle
     - Score and trigger
   * - *W* + 5
     - none
     - Decision from the token, score, trigger, counter and lane-error flag
     - 

The four strobes are the old ``node_load``, ``sum_load``, ``score_load`` and ``result_load`` with
their banks, in the same cycles. ``bae_stage_t`` renames them to ``level_load[0]`` to
``level_load[2]`` and ``score_load``, with a bank field each, so that a name says what it loads.

Example, tree 0 of a frame in the small build with the root testing feature 7 (the last latent,
received with word 7): the root compares in *W* + 1 and goes right, so *d0* = 1. In *W* + 2 the
tree compares node 2 and goes left, *d1* = 0. In *W* + 3 it compares node 5 and goes right, so
*d2* = 1 and leaf 5 enters the group sum of trees 0 to 3.

Selecting the node of a level
-----------------------------

Level 0 reads the root of the bank ``level_bank[0]``. Its feature multiplexer has a static select,
which changes only with the bank, as every node's did before.

Level 1 selects node 1 or node 2 of bank ``level_bank[1]`` with the registered *d0* of its tree,
index and threshold together (a 12-bit 2:1 multiplexer per tree), and its feature multiplexer takes
the selected index. Level 2 selects one of nodes 3 to 6 of bank ``level_bank[2]`` with the
registered {*d0*, *d1*} (a 12-bit 4:1 multiplexer). The same two path bits select a pair of leaves,
and *d2* picks one of the pair, so the leaf is ready a 2:1 multiplexer after the level-2 compare.

The path bits that drive these selects are registered, so the select of level 1 changes once per
frame and that of level 2 twice, at the ends of *W* + 1 and *W* + 2. The bank fields come from the
token slots, and an empty slot keeps the fields of the last token that passed it (Power document,
section Control state in groups). Between frames the level banks therefore stay at the bank of the
last frame, and the node multiplexers switch banks only at a swap. If an empty slot read bank 0
instead, every frame of bank 1 would switch levels 1 and 2, the leaf and the adder levels behind
them from bank 0 to bank 1 and back, up to three times per frame.

An index past the last feature selects 0 at every level, below the root as well as at it. In the
small build a node below the root with index 9 therefore compares 0 with its threshold, not
feature 1.

Partial path and held features
------------------------------

The evaluator holds the partial path and the frame's features in datapath registers. None of them
is triplicated, like the node decisions they replace.

.. list-table::
   :header-rows: 1
   :widths: 22 14 20 44

   * - Register
     - Bits (small, large)
     - Loaded at the end of
     - Read in
   * - ``path_q[t][0]``, *d0*
     - 16, 32
     - *W* + 1, ``level_load[0]``
     - *W* + 2 and *W* + 3
   * - ``path_q[t][1]``, *d1*
     - 16, 32
     - *W* + 2, ``level_load[1]``
     - *W* + 3
   * - ``feature_q``
     - 64, 128
     - *W* + 1, ``level_load[0]``
     - *W* + 2 and *W* + 3
   * - ``group_sum_q`` (score unit)
     - 40, 80
     - *W* + 3, ``level_load[2]``
     - *W* + 4
   * - ``score_q``, ``trigger_q`` (score unit)
     - 17, 17
     - *W* + 4, ``score_load``
     - *W* + 5

Each group of registers has one clock gate, enabled by its strobe. *d2* is not registered. The
path registers replace the 112 (large build 224) node decision flops, and the result stage's gate
goes away, because the score and trigger share one.

Levels 1 and 2 read ``feature_q`` rather than the receiver for two reasons. The receiver's word
register *k* takes word *k* of the next frame, which can start in *W* + 1, at the end of *W* + 1 +
*k*. In the large build word 1 carries features 0 and 1, which the next frame therefore replaces
from *W* + 3, the cycle of level 2. And while the next frame arrives its words change the
receiver's feature bits in most cycles. If level 2 read them, *d2* and with it the leaf and the
group sums would toggle in those cycles. With ``feature_q``, the inputs of levels 1 and 2 change
only at the ends of *W* + 1 and *W* + 2, so the leaf and the group sums change at most twice per
frame. In *W* + 2 level 2 already sees the new *d0* with the previous frame's *d1*, and its result
is ready in *W* + 3. Level 0
must read the receiver, because the features are there only from *W* + 1.

Score and trigger in one cycle
------------------------------

The score unit adds the group sums, the bias and saturates in *W* + 4, as its score stage did in
*W* + 3. The trigger is computed in the same cycle. To keep the threshold compare off the end of
the saturation, it compares the unsaturated total with the threshold of ``score_bank``: the frame
triggers when the enable of *W* + 4 is 1 and either the threshold is -32768 or the total is greater
than or equal to the threshold. This equals the compare of the saturated score, because saturation
keeps the order of any total against a 16-bit threshold except at -32768, which every score meets.
The trigger therefore still uses the enable of *W* + 4, as the specification asks.

The longest paths become the level-2 compare followed by the leaf and two adder levels in *W* + 3,
and the adder tree with the bias and the threshold compare in *W* + 4. Both are about the sum of
two old stages. ``make synth-classifier-small`` and ``make synth-classifier-large`` report the
setup slack at the slow corner, and the change is kept only with no negative slack in either
build. After buffering the small build has 7.29 ns and the large build 6.31 ns. In the small build
the longest path is the level-2 path in *W* + 3, from a token slot's bank field into the group
sums.

Banks
=====

Each level reads the bank of its own strobe. ``level_bank[0]`` is the bank of the receiver's voted
frame-end record in *W* + 1, and ``level_bank[1]``, ``level_bank[2]`` and ``score_bank`` are the
bank fields of the sequencer's voted token slots 2, 1 and 0, which hold the frame's token in *W* +
2, *W* + 3 and *W* + 4. These are the banks that the node, sum, score and result stages read
before. The last read of a bank is the bias and threshold in *W* + 4 = *S* + 11, the last cycle in
which the frame is in flight, so a write to the frame's bank is refused in every cycle a level
reads it.

Bank swap between frames. Frame *F* names bank 0 and frame *F* + 1, starting in *W* + 1, names
bank 1. *F* + 1 reaches its level 0 in *W* + 9, after *F* has left its score stage in *W* + 4, so no
cycle reads two banks for one frame. The held features and path bits of *F* are not overwritten
before *W* + 9 either.

Sequences of frames
===================

Back-to-back frames
-------------------

Complete frames end at least 8 cycles apart, so their strobes never meet. With frame *F* + 1
starting in *W* + 1:

.. list-table::
   :header-rows: 1
   :widths: 16 21 21 21 21

   * - Cycle
     - *W* + 1
     - *W* + 2
     - *W* + 3
     - *W* + 4
   * - Frame *F*
     - level 0
     - level 1
     - level 2
     - score
   * - Frame *F* + 1
     - word 0
     - word 1
     - word 2
     - word 3
   * - Receiver word register replaced
     - none
     - 0
     - 1
     - 2

*F* + 1 replaces word register 0 at the end of *W* + 1 and word register 1 at the end of *W* + 2.
*F* read the receiver only in *W* + 1 and from then on reads ``feature_q``, which holds until the
end of *W* + 9. The register that each stage writes is read by the following stages of the same
frame and next written by the next complete frame, at least 8 cycles later. The score, trigger,
counter and lane-error flag are read by the decision in *W* + 5 and next written in *W* + 12 and
*W* + 9.

Cut and error frames
--------------------

A cut frame gives no strobe, as before. The evaluator's and score unit's registers keep the values
of the previous complete frame, and the cut frame's decision has ``error`` set, so its datapath
fields are forced to 0. A cut frame that arrives while a complete frame is in its levels only
changes the receiver's word registers, which that frame no longer reads after *W* + 1.

A frame of eight words with a bad sync pattern or CRC is evaluated like a good one, and its
decision's datapath fields are forced to 0 by its token.

Reset
-----

Every new register resets asynchronously to 0 and is clocked only by its strobe, and the
sequencer gives no strobe before the first frame's *W* + 1. The first frame after reset is
decided in *R* + 14 as before.

Recovery and upsets
===================

The change adds no control register and changes no triplicated one. The strobes and banks are
decoded from the same voted registers in the same cycles as before: the receiver's frame-end
record (``u_control``) for level 0, and the sequencer's token slots (``u_state``) for the other
three. A flip in one copy of either is outvoted in its cycle and corrected at the next edge, so the
strobes and banks never see it. The recovery rule of the specification (section Recovery) holds
unchanged, because every strobe and bank follows the voted state as before. After an arbitrary
state, a strobe that belongs to no frame with *S* >= 0 comes before the first such frame's own
strobe of the same register, because its token was in a slot or its frame in the receiver before
that frame started. Every register of such a frame is therefore loaded by the frame before it is
read, as the node decisions and sums were.

A flip in a datapath register spoils at most the one decision that reads it.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Flipped register
     - Effect
   * - ``path_q[t][0]`` in *W* + 2 or *W* + 3
     - Tree *t* goes down the other subtree, so its leaf and the score and trigger of that frame
       may be wrong
   * - ``path_q[t][1]`` in *W* + 3
     - Tree *t* compares the other node of level 2, with the same effect
   * - ``feature_q`` in *W* + 2 or *W* + 3
     - Levels 1 and 2 may take another branch in any tree that tests the feature
   * - ``group_sum_q`` in *W* + 4, ``score_q`` or ``trigger_q`` in *W* + 5
     - Score or trigger of that frame
   * - Any of them in other cycles
     - None, because it is loaded again before it is next read

The decision's ``valid``, ``error`` and ``bank`` come from the voted token in every case, so no
flip adds, removes or moves a decision.

Verification
============

The results are bit-exact, so every case of ``make test-classifier`` runs on the change with the
model unchanged. Two tests changed with the stage record. The receiver and sequencer unit test
(``unit-classifier_control``) checks the renamed strobes in their cycles, and it now also holds
the evaluator and the score unit, so that their assertions run through its scrambled states. The
recovery proof (``classifier_recovery``) compares the renamed strobes.

The evaluator's unit test (``unit-tree_evaluator``) drives the three level strobes of a frame in
consecutive cycles with random banks and trees, changes the features and the banks of the other
levels in every cycle after the root, and checks ``leaf_o`` in the cycle of the level-2 strobe
against a tree walk. It checks that every tree takes each of the four paths to level 2, and in the
small build that indices past the last feature occur below the root.

Every assertion in the units holds from any voted state of the receiver and sequencer, because
the recovery rule lets an arbitrary state give strobes that no frame would. Each level strobe is
followed by the next level's strobe with the same bank, the score strobe follows the last level
and is followed by a valid token, and the features held in ``feature_q`` equal the receiver's of
the cycle before, one cycle after each root strobe. The spacing of at least eight cycles between
root strobes does not hold from an arbitrary state. The recovery proof therefore checks it for the
frames it covers, those with *S* >= 0, on the pair that starts from reset, and the other pair's
strobes equal these from cycle 12 on. The score unit also checks in every score stage that the
trigger compare on the total equals the compare of the saturated score.

Classifier cases cover the rules of this page:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Case
     - Content
   * - ``held_features``
     - Back-to-back frames whose latents all change from frame to frame, with every node testing
       feature 0 or 1, which word 1 carries in the large build
   * - ``every_path``
     - Every tree reaches each of its eight leaves in both banks, in back-to-back frames that
       switch banks every three frames
   * - ``index_past_levels``
     - Small build, indices 8 to 15 at the nodes below the root while feature 1 is not 0
   * - ``threshold_saturated``
     - Decision thresholds of -32768, -32767, 32766 and 32767 against scores saturated at both
       ends

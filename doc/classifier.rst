===========================
Baelo-AE trigger classifier
===========================

The trigger classifier sits on the same chip as the autoencoder and listens to its link word
stream. For every frame it evaluates an ensemble of boosted decision trees on the frame's latents
and gives a trigger decision exactly ``LATENCY`` = 5 cycles after the frame's last word. It runs on
the same 64 MHz clock, has no backpressure and never stalls the link. Its trees live in two banks
that follow the autoencoder's banks. Every frame is scored with the classifier bank named by the
bank bit of its own header. When the autoencoder swaps, the first frame encoded with the new
weights is therefore also the first one scored with the matching trees.

Control and configuration are triplicated and voted, so any single upset there is masked and
repaired. The datapath (the received words, the CRC, the node comparisons, the sums and the
score) is not triplicated. An upset there can spoil the trigger, score, counter or lane-error field
of at most one decision, and never adds, removes or moves a decision.

The classifier is a block of its own, with its top ``bae_classifier``, its own I2C address on the
same bus as the autoencoder, and its own register space. It reuses the autoencoder's shared
primitives (triplicated register, reset synchronizer, clock gate, vote cell and the I2C bus
engine).

Builds
======

Each classifier build reads the stream of the autoencoder build of the same name, and the build
is selected by the same ``BAE_SMALL`` define (``rtl/bae_classifier_large.f`` or
``rtl/bae_classifier_small.f``).

.. list-table::
   :header-rows: 1

   * - Quantity
     - Large build
     - Small build
   * - Features (latents per frame, 8-bit signed), ``FEATURES``
     - 16
     - 8
   * - Link word width, ``LINK_W``
     - 20
     - 12
   * - Trees, ``TREES``
     - 32
     - 16
   * - Depth, nodes and leaves per tree
     - 3, 7, 8
     - 3, 7, 8
   * - Items per bank, ``ITEMS``
     - 708
     - 356
   * - Stored bits per bank
     - 4,768
     - 2,400

The cycle conventions are those of the Baelo-AE interface specification (section Conventions).
An input at the port in cycle *n* is sampled at edge *n* + 1, and an output in cycle *n* changes
just after edge *n*.

Ports
=====

.. list-table::
   :header-rows: 1
   :widths: 20 8 18 54

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - Core clock, 64 MHz, the autoencoder's clock.
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous reset, active low. Released synchronously inside the block.
   * - ``link_word_i``
     - in
     - ``LINK_W``
     - The autoencoder's ``link_word_o``.
   * - ``link_sof_i``
     - in
     - 1
     - The autoencoder's ``link_sof_o``.
   * - ``link_valid_i``
     - in
     - 1
     - The autoencoder's ``link_valid_o``.
   * - ``decision_o``
     - out
     - 37
     - Decision, a ``bae_decision_t`` (below). All zero in a cycle without a decision.
   * - ``scl_i``
     - in
     - 1
     - I2C clock, asynchronous. The block never drives SCL.
   * - ``sda_i``
     - in
     - 1
     - I2C data as seen on the bus, asynchronous.
   * - ``sda_oe_o``
     - out
     - 1
     - I2C data pull-down. 1 pulls SDA low.
   * - ``i2c_address_i``
     - in
     - 7
     - I2C target address from strap pins. Must be static and differ from the autoencoder's.

The link tap is taken straight from the autoencoder's output flops on the same clock, so it needs
no synchronizer.

Decision
========

.. list-table::
   :header-rows: 1
   :widths: 14 18 68

   * - Bits
     - Field
     - Content
   * - 36
     - ``valid``
     - 1 in the decision cycle of a frame, 0 otherwise
   * - 35
     - ``trigger``
     - The frame triggers
   * - 34
     - ``error``
     - The frame had a bad sync pattern or CRC, or was cut
   * - 33
     - ``lane_error``
     - The lane-error flag of the frame's header
   * - 32
     - ``bank``
     - The bank bit of the frame's header, the bank that scored it
   * - 31:16
     - ``score``
     - Score, 16-bit two's complement
   * - 15:0
     - ``counter``
     - Frame counter from the frame's header

A decision with ``error`` set has every other field except ``valid`` at 0. Every other field is 0
while ``valid`` is 0.

Timing
------

Let *S* be the cycle in which a frame's start of frame is at the port, so that its word *k* is at
the port in cycle *S* + *k* and its last word in *W* = *S* + 7. Its decision is at the port in
cycle *D* = *W* + 5 = *S* + 12, for every frame, including frames in error and cut frames. Frames
can follow each other with no gap, so a decision can leave every 8 cycles, and cut frames can make
decisions closer together. Two frames never share a decision cycle, because their starts differ.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Registered at the start of the cycle
   * - *S* + *k*
     - Word *k* at the port, sampled at the end of the cycle
   * - *W* + 1
     - Every word of the frame, the CRC residue and the frame-end record of the receiver
   * - *W* + 2
     - The root decision of every tree, and the frame's features held in the evaluator
   * - *W* + 3
     - The second decision on every tree's path
   * - *W* + 4
     - The leaf of every tree, summed in groups of four (the first two adder levels)
   * - *W* + 5
     - The score (bias plus the sum of the leaves, saturated to 16 bits), the threshold compare
       and the sequencer's decision token, at ``decision_o``

Each tree compares only the three nodes on its path, one level per cycle. The root compares in
*W* + 1, node 1 + *d0* in *W* + 2 and node 3 + 2 *d0* + *d1* in *W* + 3, where *d0* and *d1* are the
decisions registered before. The Path compare document gives the schedule in detail.

Trees and score
===============

Node *n* of a tree (breadth first, root 0, children 2 *n* + 1 on the left and 2 *n* + 2 on the
right) holds a 4-bit feature index and an 8-bit signed threshold. A frame goes right at a node when
the feature named by the index is greater than the threshold, and left otherwise, so a feature equal
to its threshold goes left. An index past the last feature (8 to 15 in the small build) selects the
value 0.

The three decisions on the path, root first, form the leaf number *d0* · 4 + *d1* · 2 + *d2*, with
*d* = 1 for right. For example, right at the root, left at node 2 and right at node 5 gives leaf 5.
Each leaf holds an 8-bit signed value.

The score is the 16-bit signed bias plus the leaf reached in every tree, summed exactly and then
saturated to -32768..32767. The frame triggers when ``CONTROL.TRIGGER_ENABLE`` is 1 and the score is
greater than or equal to the 16-bit signed decision threshold. Trees, bias and threshold all come
from the bank named by the frame's header, so they change together.

A frame uses the trigger enable of its cycle *W* + 4. While it is 0 every decision still leaves,
with its score, and its trigger is 0. The enable resets to 0, because a cleared bank scores 0
against a threshold of 0 and would trigger every frame.

Link frames
===========

The frame format is the autoencoder's (Baelo-AE interface specification, section Output frame):
eight words of ``LINK_W`` bits, the frame string's first bit in the most significant bit of word 0,
the sync pattern ``1010`` in string bits 0 to 3, the bank in bit 4, the lane-error flag in bit 5,
the frame counter in bits 8 to 23, latent *j* in bits 24 + 8 *j* to 31 + 8 *j*, and the CRC-8
in the last eight bits. Feature *j* of the classifier is latent *j*.

Receiving a frame
-----------------

A start of frame is a cycle with ``link_sof_i`` and ``link_valid_i`` both 1. It starts a frame
whatever the receiver was doing. The frame then takes one word in each following cycle in which
``link_valid_i`` is 1 and ``link_sof_i`` is 0, and ends with its word 7. ``link_sof_i`` in a cycle
with ``link_valid_i`` at 0 is ignored.

The sync pattern is checked on word 0 and the CRC-8 over the whole frame (x^8 + x^2 + x + 1, initial
value 0, no reflection or final inversion). The two reserved header bits are not checked.

Errors
------

A frame in error still gets a decision in its cycle *S* + 12, with ``error`` set.

.. list-table::
   :header-rows: 1
   :widths: 24 42 34

   * - Case
     - What happens
     - Sticky flag
   * - Bad sync: the top four bits of word 0 are not ``1010``
     - The frame is received as usual and decided with ``error`` set
     - ``SYNC_ERROR``
   * - Bad CRC on a frame of eight words
     - Decided with ``error`` set
     - ``CRC_ERROR``
   * - Cut by valid: ``link_valid_i`` is 0 in cycle *S* + *k*, *k* = 1 to 7
     - The frame ends. Valid words that follow without a start of frame are stray
     - ``CUT_FRAME``
   * - Cut by an early start of frame in cycle *S* + *k*, *k* = 1 to 7
     - The frame ends, and the new frame starts in *S* + *k* and is received as usual
     - ``CUT_FRAME``
   * - Stray word: ``link_valid_i`` is 1 and ``link_sof_i`` is 0 outside a frame
     - Ignored, no decision
     - none, ``STRAY_WORDS`` counts it

Each check sets its own flag, so a cut frame with a bad sync pattern sets both, and a cut frame has
no CRC check. Such a frame still counts once in ``ERROR_FRAMES``. The lane-error flag is not an
error. It is passed to the decision and does not block the trigger.

Tree banks
==========

Items
-----

A bank is a string of byte items. Tree *t* takes ``TREE_ITEMS`` = 22 items from 22 *t*, and the
bias and the decision threshold follow the last tree, low byte first.

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - Item
     - Content
     - Stored
   * - 22 *t* + 2 *n*, *n* = 0 to 6
     - Feature index of node *n* of tree *t*
     - Low 4 bits of the byte
   * - 22 *t* + 2 *n* + 1
     - Threshold of node *n* of tree *t*
     - 8-bit two's complement
   * - 22 *t* + 14 + *l*, *l* = 0 to 7
     - Leaf *l* of tree *t*
     - 8-bit two's complement
   * - 22 ``TREES``, 22 ``TREES`` + 1
     - Bias, low and high byte
     - 16-bit two's complement
   * - 22 ``TREES`` + 2, 22 ``TREES`` + 3
     - Decision threshold, low and high byte
     - 16-bit two's complement

The bias is item 704 in the large build and 352 in the small one, and ``ITEMS`` is 708 and 356. A
write stores the bits of its item, and a read returns them, an index zero-extended to 8 bits. Both
banks clear to 0 in reset.

Bank in use and refused writes
------------------------------

The latest bank is the bank of the latest complete frame with a good sync pattern and CRC. It is 0
after reset and takes the new value in cycle *W* + 2 of that frame. A frame is in flight in the
cycles *S* + 1 to *S* + 11 with the bank of its header, whether it is in error or not. A bank is in
use in cycle *C* while it is the latest bank or a frame that names it is in flight.

A write to an item of a bank in use, committed in cycle *C*, is refused: the data byte is not
acknowledged, nothing is written, and ``STICKY.WRITE_REFUSED`` is set. A write committed in a
frame's cycle *S* is not refused on that frame's account and takes effect before the frame reads its
bank, so the frame uses the new value throughout.

After reset the latest bank is 0, so bank 0 is refused while bank 1 can be loaded. To load trees,
we load bank 1 of both blocks, set ``TRIGGER_ENABLE`` and swap the autoencoder. From cycle *W* + 2 of
the first good frame that names bank 1, and once the frames that name bank 0 have left, bank 0 can be
written. To change the trees alone, the same encoder weights go into both autoencoder banks.

Scrubbing
---------

Every item bit is held three times and read through a majority voter. Each bank is cut into 32
segments of ``ceil(ITEMS / 32)`` consecutive items (23 large, 12 small). A background scrubber
visits segment *i* of both banks in the cycles *c* with (*c* - *R* - 2) mod 32 = *i*, counted from
the release of ``rst_ni`` in cycle *R*. A visited segment in which any copy disagrees is rewritten
with the voted value, so a flipped copy is repaired within 32 cycles. Each copy of each segment has
its own clock gate, and the copy gates of one copy index of a bank sit behind a group gate that
opens only for a write to that bank or a repair in it (Tree store group gates).

I2C target and registers
========================

The target answers its own address from ``i2c_address_i`` on the autoencoder's bus. Bus timing,
transfers, acknowledges, the 16-bit register address with its increment, the commit cycle of a
write and the fetch cycle of a read are exactly those of the autoencoder's target (Baelo-AE
interface specification, sections Bus and Transfers under I2C target). The register space of the
classifier is its own and starts at ``0x0000``.

Register map
------------

Unmapped addresses read ``0x00``, writes to them and to read-only registers are acknowledged and
ignored, and bits not listed read 0.

.. list-table::
   :header-rows: 1
   :widths: 14 20 8 10 48

   * - Address
     - Name
     - Access
     - Reset
     - Description
   * - ``0x0000``
     - ``ID``
     - RO
     - ``0xBC``
     - Block identification
   * - ``0x0001``
     - ``VERSION``
     - RO
     - ``0x10``
     - Major number in bits 7:4, minor in bits 3:0
   * - ``0x0002``
     - ``BUILD_FEATURES``
     - RO
     - 16 or 8
     - Features of this build
   * - ``0x0003``
     - ``BUILD_TREES``
     - RO
     - 32 or 16
     - Trees of this build
   * - ``0x0004``
     - ``BUILD_DEPTH``
     - RO
     - 3
     - Decisions per path
   * - ``0x0005``
     - ``BUILD_LATENCY``
     - RO
     - 5
     - Cycles from a frame's last word to its decision
   * - ``0x0010``
     - ``CONTROL``
     - RW
     - ``0x00``
     - Bit 0 ``TRIGGER_ENABLE``
   * - ``0x0011``
     - ``STATUS``
     - RO
     - ``0x00``
     - Bit 0 latest bank. Bit 1 bank 0 in use. Bit 2 bank 1 in use.
   * - ``0x0012``
     - ``STICKY``
     - W1C
     - ``0x00``
     - Bit 0 ``WRITE_REFUSED``. Bit 1 ``SYNC_ERROR``. Bit 2 ``CRC_ERROR``. Bit 3 ``CUT_FRAME``.
       Writing 1 clears a bit.
   * - ``0x0013``
     - ``CLEAR``
     - WO
     - ``0x00``
     - Bit 0 ``CLEAR_COUNTERS``: clear ``FRAMES``, ``TRIGGERS``, ``ERROR_FRAMES``,
       ``STRAY_WORDS`` and their snapshots. Bit 1 ``CLEAR_UPSETS``: clear ``UPSETS`` and its
       snapshot. Writing 0 has no effect. Reads as 0.
   * - ``0x0020`` + *i*
     - ``FRAMES``
     - RO
     - ``0x00``
     - Byte *i* of the decision counter, *i* = 0 to 3. Reading byte 0 snapshots bytes 1 to 3.
   * - ``0x0024`` + *i*
     - ``TRIGGERS``
     - RO
     - ``0x00``
     - Byte *i* of the trigger counter. Reading byte 0 snapshots bytes 1 to 3.
   * - ``0x0030``, ``0x0031``
     - ``ERROR_FRAMES``
     - RO
     - ``0x00``
     - Error decision counter, low byte and high-byte snapshot
   * - ``0x0032``, ``0x0033``
     - ``STRAY_WORDS``
     - RO
     - ``0x00``
     - Stray word counter, low byte and high-byte snapshot
   * - ``0x0034``, ``0x0035``
     - ``UPSETS``
     - RO
     - ``0x00``
     - Upset counter, low byte and high-byte snapshot
   * - ``0x1000`` + *n*
     - ``BANK0[n]``
     - RW
     - ``0x00``
     - Item *n* of bank 0, *n* < ``ITEMS``
   * - ``0x2000`` + *n*
     - ``BANK1[n]``
     - RW
     - ``0x00``
     - Item *n* of bank 1, *n* < ``ITEMS``

``CONTROL`` reads back from the cycle after the write's commit. Window addresses from ``ITEMS`` to
``0xFFF`` are acknowledged and ignored, even while the bank is in use. ``STATUS`` shows the latest
bank and the banks in use of the fetch cycle. The C header ``sw/bae_classifier_regs.h`` carries the
same map.

Counters and flags
------------------

``FRAMES`` and ``TRIGGERS`` are 32 bits and wrap. ``ERROR_FRAMES``, ``STRAY_WORDS`` and ``UPSETS``
are 16 bits and saturate at ``0xFFFF``. Reading the lowest byte of a counter returns it and copies
the counter's other bytes into snapshot registers, which the other addresses of the counter return,
so an incrementing read of all its bytes gives one value. Snapshots are 0 after reset and after the
clear of their counter.

Each counter and flag is updated at the edge that ends its event cycle *E*. A byte fetched in *E*
returns the old value and one fetched in *E* + 1 the new value.

.. list-table::
   :header-rows: 1
   :widths: 30 44 26

   * - Counter or flag
     - Event
     - Event cycle *E*
   * - ``FRAMES``
     - A decision
     - *D*
   * - ``TRIGGERS``
     - A decision with ``trigger`` set
     - *D*
   * - ``ERROR_FRAMES``
     - A decision with ``error`` set
     - *D*
   * - ``STICKY.SYNC_ERROR``, ``CRC_ERROR``, ``CUT_FRAME``
     - A decision for a frame with that fault
     - *D*
   * - ``STRAY_WORDS``
     - A stray word at the port in cycle *X*
     - *X* + 1
   * - ``STICKY.WRITE_REFUSED``
     - A refused item write
     - The write's commit cycle
   * - ``UPSETS``
     - Voted state corrected: a self-correcting register whose copies disagree, or a tree segment
       clocked by the scrubber or by a write while one of its copies disagrees
     - The cycle that ends with the correcting edge

``UPSETS`` advances by one per cycle, however many registers and segments are corrected in it.

Meeting requests
================

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Requests in the same cycle
     - Outcome
   * - Item write and scrub of the same segment
     - Both take effect. The item gets the written value, the rest of the segment the voted value.
   * - Item write to a segment with a flipped copy
     - The write takes effect and ``UPSETS`` advances.
   * - Write to bank *b* committed in cycle *S* of a frame that names *b*
     - Accepted, if *b* is not otherwise in use. The frame uses the written value.
   * - Write to bank *b* committed in cycle *W* + 1 of the good frame that makes *b* the latest bank
     - Refused, because the frame is in flight.
   * - ``CONTROL`` write committed in cycle *C* and a frame
     - The frame uses the new enable if its cycle *W* + 4 is *C* + 1 or later.
   * - Clear committed in cycle *C* and an event of that counter in *C*
     - The counter is 0 from cycle *C* + 1.
   * - Event of a counter in the cycle its lowest byte is fetched
     - The read and the snapshot show the old value, and the counter the new one from the next
       cycle.
   * - Write-1-to-clear committed in cycle *C* and an event of that flag in *C*
     - The flag stays set.
   * - Start of frame while a frame is being received
     - The old frame is cut and decided at its own *S* + 12, the new one at its own.
   * - ``rst_ni`` and anything
     - Reset wins.

Reset
=====

``rst_ni`` clears the whole block: both banks, ``CONTROL`` (so triggering is disabled), all
counters, snapshots and sticky flags, the latest bank (to 0) and the receiver and sequencer. It
passes through the triplicated reset synchronizer. Assertion is immediate. In reset ``decision_o``
is 0 and ``sda_oe_o`` is 0, and a frame in progress when reset asserts gets no decision.

If ``rst_ni`` is high in cycle *R* for the first time after an assertion, the first link word
accepted is the one at the port in cycle *R* + 2. A start of frame in that cycle is received and
decided in *R* + 14, and a valid word without start of frame there is stray. The I2C target ignores
the bus until cycle *R* + 2, and a transfer begins only with a START seen after that.

Protection
==========

Every flop is in one of three classes. Triplicated, self-correcting registers use ``bae_tmr_reg``:
three copies in kept hierarchies, a majority voter and a mismatch flag, with every copy loading the
voted next state. Tree items are held three times in scrub segments. Everything else is datapath.

.. list-table::
   :header-rows: 1
   :widths: 18 46 12 24

   * - Unit
     - Triplicated, self-correcting
     - Scrubbed
     - Datapath
   * - Reset
     - Reset synchronizer (three two-flop chains, voted by a fixed-cell majority)
     -
     -
   * - Link receiver
     - Next-word count (which also encodes being in a frame), the frame's bank and sync flag, the
       frame-end record, the stray flag
     -
     - Word registers, CRC register
   * - Decision sequencer
     - Token slots, decision token, latest bank
     -
     - None
   * - Tree store
     - Scrub pointer
     - Every item of both banks
     -
   * - Tree evaluator
     -
     -
     - Path decisions, held features
   * - Score unit
     -
     -
     - Partial sums, score, trigger, and the frame counter and lane-error flag of the frame
   * - I2C target and registers
     - Filter and line history, byte FSM, shift register and pointer, ``CONTROL``, sticky flags,
       counters and snapshots
     -
     -

The ``valid``, ``error`` and ``bank`` fields of a decision come from the sequencer's voted decision
token, and the datapath fields are forced to 0 unless the token is valid and without error. A flip in
a self-correcting register is corrected at the next edge, and in a tree copy when the scrubber next
visits its segment. A flip in a reset synchronizer copy is outvoted and gone after at most two
cycles, and is not counted.

Recovery
--------

The receiver and sequencer return from any state of their voted registers. Every encoding of them is
legal, and the token slots empty in 10 cycles. Counting from cycle 0, the first cycle after the
arbitrary state, every frame whose start of frame is at the port in cycle 0 or later is decided as
after reset in its *S* + 12. Decisions in cycles 0 to 11 may come from the arbitrary state, and none
after that. An arbitrary latest bank only changes which writes are refused until the next good frame.

Targets
=======

The classifier must meet the figures below in both builds.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Target
     - Figure
   * - Clock
     - 64 MHz, with no negative setup slack at the slow corner and no negative hold slack at the
       fast corner
   * - Throughput
     - One frame every 8 cycles with no gaps, no frame lost
   * - Latency
     - Exactly ``LATENCY`` cycles (at most 8) from word 7, for every frame, cut frames and frames
       after reset included
   * - Accuracy
     - Every decision field bit-exact to the model
   * - Upset tolerance
     - With one flip every 200 cycles into the triplicated flops, no wrong decision, and every
       flip corrected within 64 cycles. The same holds on the synthesized netlist.
   * - Power
     - Under 2 mW in the large build and 1 mW in the small build, from OpenSTA at the typical
       corner with the activity of 1,000 frames of the autoencoder's shower-like latent stream
   * - Layout
     - The stock OpenROAD flow, whole if under 40,000 cells and otherwise by unit, with every net
       routed, no router DRC violation and no negative slack at the slow and fast corners

Unit interfaces
===============

The types are in ``rtl/bae_classifier_pkg.sv``. The link constants (``LINK_W``, ``FRAME_BITS``,
``FRAME_SYNC``, ``LATENTS`` and ``crc8_update``) come from ``bae_pkg``, which the classifier units
reference by its package name rather than import, because some names exist in both packages.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - Interface
   * - ``bae_link_receiver``
     - Takes the link tap. Gives ``frame_end_o`` (``bae_frame_end_t``) in the cycle after a frame's
       last cycle, ``frame_data_o`` (``bae_frame_data_t``, features, counter, lane-error flag and
       CRC result) valid in cycle *W* + 1, ``receiving_o`` (in a frame, and its bank) from cycle
       *S* + 1, ``stray_o`` in *X* + 1, ``upset_o``.
   * - ``bae_decision_sequencer``
     - Takes ``frame_end_i`` and the CRC result. Gives ``stage_o`` (``bae_stage_t``: a load strobe
       and bank for each tree level, the root in *W* + 1, level 1 in *W* + 2 and level 2 in *W* +
       3, and for the score stage in *W* + 4, for frames of eight words only), ``token_o``
       (``bae_token_t``, the decision token in *D*), ``latest_bank_o``, ``bank_in_use_o``,
       ``upset_o``.
   * - ``bae_tree_store``
     - Takes ``tree_write_i`` (``bae_tree_write_t``) and a read bank and item. Gives the read byte
       combinationally, ``bank_o`` (the voted contents of both banks as ``bae_tree_bank_t``) and
       ``upset_o``.
   * - ``bae_tree_evaluator``
     - Takes ``stage_i``, the features and both banks. Registers the root decision of every tree
       and the features at the end of *W* + 1 and the second decision at the end of *W* + 2, each
       level with its own stage's bank, and gives ``leaf_o``, the leaf of every tree from the level-2
       stage's bank, combinationally in *W* + 3. ``leaf_o`` is valid only in that cycle.
   * - ``bae_score_unit``
     - Takes ``stage_i``, ``leaf_i``, the frame counter and lane-error flag (captured with the
       root), both banks, the trigger enable and ``token_i``. Registers the group sums at the end
       of *W* + 3 and the score and trigger at the end of *W* + 4, and gives ``decision_o``.
   * - ``bae_classifier_regs``
     - The I2C bus engine ``bae_i2c_bus`` and the register file. Takes the status, the events
       (``bae_classifier_events_t``) and the banks in use. Gives ``tree_write_o``, the read bank and
       item, the configuration (``bae_classifier_config_t``) and ``upset_o``.

The events are assembled in the top: ``decided``, ``trigger`` and ``error_frame`` from
``decision_o``, ``sync_error``, ``crc_error`` and ``cut`` from the decision token, ``stray`` from
the receiver and ``upset`` as the OR of every unit's ``upset_o``.

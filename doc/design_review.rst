=============
Design review
=============

The architecture was reviewed twice before the RTL was written, by reviewers who had only the
requirements and the plan. Each finding below is a case that failed on the plan, the change made to
the plan, and the test or run that shows the design handles it. The rows marked R come from the
first review and the rows marked S from the second. The rows marked C come from a code review of the
first RTL. The rows marked T come from the review of a later change, the stage control
registers described in the Stage control document, which a reviewer who had no part in it checked
against the specification before it was built. The rows marked U come from the same kind of review
of the held registers clocked on change, described in the Power document. The rows marked D come
from the review of the dense schedule described in the Dense schedule document, made on that page
and the specification before the change was built. The rows marked K come from the review of the
trigger classifier's plan, by a reviewer who had the requirements and both plans and no part in
them, before its RTL was written. The rows marked P come from the review of the classifier's path
compare, described in the Path compare document, and the rows marked G from the review of the tree
store's group gates, described in the Tree store group gates document. Each was made on its page
and the specification by a reviewer who had no part in the change, before the change was built. The
rows marked E are faults found in both laid-out blocks after their layouts, each fixed with a test
that fails on the design before the fix. A row whose covering test does not pass yet, or whose
case is not fixed, is also listed under known issues in the README.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Two lanes a bit apart on either side of a raw-word boundary lock one cycle apart. The later
       lane is never good, and if it is the reference the sequencer re-phases and loses the others.
     - critical
     - One-word deskew per lane (triplicated). Phase 0 follows the latest enabled, locked lane.
       Deskews are set at acquisition and re-phase and adjusted after two frames one word off. A
       lane more than one word off is misaligned and never moves the phase.
     - Top-level cases ``lane_skew`` and ``lane_two_words_off`` (large build)
   * - R2
     - Header, counter and CRC at T+19 followed by three frame slots of delay gives T+43 or T+44,
       and three rotating entries let frame F+3 overwrite F while F is still being sent.
     - critical
     - The framer's delay derives from one latency constant. Frames wait in a buffer and leave
       through an output register, word 0 at phase 5.
     - Latency measured on every frame by the link monitor and the model in every top-level case;
       cases ``latency_offsets``, ``resync``, ``fast_reset``, ``buffer_order`` (re-phase) and
       ``latest_lane_drops`` (large build); assertions ``a_word0_at_output_start`` and
       ``a_fixed_latency`` in the framer; proofs ``latency.frames`` and ``latency.lane`` in
       ``make formal``
   * - R3
     - Fast-command codes four bits apart can be rotations of IDLE. A line slipped by four bits
       then reads RESET every word and never drops lock.
     - major
     - Codes fixed in the specification and comma-free with margin, checked by enumeration.
     - Unit test ``unit-fcmd`` (every pair and offset, slips 1 to 7 during commands); top-level
       case ``fcmd_slip``
   * - R4
     - A Fast-mode Plus master changes SDA right after SCL falls. With equal filters the filtered
       SDA can move while the filtered SCL is still high, which looks like STOP or repeated START.
     - major
     - START and STOP are taken from SDA delayed by 125 ns. Data bits use the undelayed SDA.
     - Unit test ``unit-i2c`` (zero hold, skew of 1 to 3 cycles both ways, minimum START and STOP
       timing); top-level case ``i2c_timing``
   * - R5
     - Loading weights over I2C in every top-level test puts CI far past ten minutes.
     - major
     - Tests preload the banks through signal paths into all three copies. Real bus loads stay in
       the I2C tests. Most top-level cases and the mutants run on the small build.
     - Run time of every step of ``make ci`` reported in the README, where the time over the aim
       is a known issue; the large-bank load runs in ``make test-long``
   * - R6
     - A lane disabled because its link is dead flags every frame and runs its error counter.
     - minor
     - A disabled lane is zeroed silently. Flags and counters report enabled lanes only.
     - Top-level case ``lane_disabled``
   * - R7
     - A re-phase that goes through ACQUIRE aligns only at cycle 23 in the worst case, missing the
       16-cycle bound.
     - minor
     - The second consecutive miss loads phase 0 at that marker directly.
     - Unit test ``unit-sequencer`` (recovery from every state with the first marker at cycles 0
       to 7); proofs ``recovery.small_prove`` and ``recovery.large_prove`` in ``make formal``, and
       the worst case reached by ``recovery.small_cover``
   * - R8
     - A flip in a segment is cleared by an I2C write to another item of the segment before the
       scrubber comes, so the upset counter misses it.
     - minor
     - The counter advances whenever a segment is clocked while it has a mismatch.
     - Unit test ``unit-store`` (flip cleared by a write is counted); top-level case
       ``upset_control`` (a flip next to an I2C weight write before the scrubber's visit, with
       ``UPSETS`` read back)
   * - S1
     - With START and STOP taken from delayed SDA, a legal data change 60 ns before SCL rises
       reaches the delayed SDA while SCL is high and reads as START or STOP.
     - major
     - START and STOP count only if SCL was high at the undelayed SDA edge and is still high at
       the delayed edge.
     - Unit test ``unit-i2c`` (data changes 1 to 4 cycles before SCL rises); top-level case
       ``i2c_data_setup``
   * - S2
     - Steady channel data such as ``0xA28`` in every channel makes every header read ``1010`` at
       one offset and ``0101`` one bit away, so a lane locks falsely or hunts forever.
     - major
     - Exactly one frame start in any eight consecutive headers, in HUNT and, over four frames,
       in LOCKED.
     - Unit test ``unit-capture`` (steady data), top-level case ``steady_data``
   * - S3
     - When the latest lane drops out, the remaining lanes stay at deskew 1 and the latency becomes
       41 cycles with no rule acting.
     - major
     - The marker follows the latest remaining lane, so the remaining lanes make two misses and
       re-phase one cycle earlier with their deskews cleared.
     - Unit test ``unit-sequencer``, top-level case ``latest_lane_drops``
   * - S4
     - The voter of the triplicated reset synchronizer, if restructured by synthesis, can pulse
       low on a single upset and clear the whole block through the asynchronous resets.
     - major
     - The voter is built from fixed cells as the consensus form ab + bc + ca, kept through
       synthesis.
     - ``bae_vote_cell`` instantiates the cells; ``make synth`` fails if any of the four cells of
       either reset voter is missing from the netlist
   * - S5
     - One clock gate per segment clocks all three copies, so an upset in its latch during a write
       loses the write in every copy with no mismatch to see.
     - major
     - Each copy of each segment has its own clock gate.
     - Unit test ``unit-store`` (a copy's gate enable forced low during a write)
   * - T1
     - A ``CONTROL.SWAP`` write that commits in the cycle before phase 0 is missing from a next
       view built only from the lane status and the fast commands, so the frame starting at that
       phase 0 would run on the old bank.
     - critical
     - The newest record of the next view takes its bank from the pending swap including a
       request committed in the same cycle, as the records always did. The stage control page
       says so.
     - Top-level case ``swap_commit_phase`` (a commit at every phase)
   * - T2
     - With controls decoded a cycle early, an illegal sequencer encoding is not seen by the
       framer in the cycle it appears, so a frame due next would still start.
     - major
     - The framer starts a frame only while the sequencer's current view is in RUN.
     - Top-level cases ``sequencer_illegal_state`` and ``sequencer_illegal_sending``; assertion
       ``a_start_in_run``; proofs
       ``latency.frames``, ``recovery.small_prove`` and ``recovery.large_prove`` with the stage
       controls free in the start state
   * - T3
     - With clock gates closed during reset, a simulation from a random initial state whose
       internal resets start low never clears the gated flops.
     - minor
     - The testbench holds ``rst_ni`` high until the reset synchronizers have released, then
       asserts it, and fails if an internal reset is still low at that point. The specification
       defines the state only after a first assertion.
     - Every top-level case (reset rule in ``bae_tb``); runs from several random-init seeds
   * - T4
     - The specification's list of triplicated state does not name the stage control registers,
       so an upset test or an ``UPSETS`` model written from it would leave them out.
     - minor
     - The Upsets section of the interface specification names them as self-correcting registers
       counted in ``UPSETS``.
     - Top-level cases ``upset_stage_control``, ``upset_layer_transition`` and
       ``upset_injection``
   * - C1
     - Stage controls decoded combinationally from the voted sequencer state reach about 4,800
       loads in the large build, and the large build misses 64 MHz by 228 ns before buffering.
     - major
     - Every stage control is registered one cycle ahead from the sequencer's next view, as
       triplicated groups of about a hundred loads, and no clock gate drives more than 256 flops.
     - Timing in ``make synth`` after buffering; unit tests ``unit-mac`` and ``unit-capture``
       (views and flipped group copies); proof ``latency.frames``
   * - C2
     - The multipliers widen both operands to 14 bits before the multiply.
     - minor
     - An 8-bit activation, zero-extended to 9 bits signed, times the 6-bit signed weight.
     - Unit test ``unit-mac`` (bit-exact products); per-unit figures of ``make synth``
   * - C3
     - Clock-gate enables carry a reset term that exists only for simulations starting in reset.
     - minor
     - The term is removed. Gated flops clear through their asynchronous reset, and every
       testbench gives the reset a falling edge.
     - Every unit and top-level test (reset rules of the testbenches)
   * - U1
     - Gates stay closed while their reset is asserted, and Verilator applies an asynchronous reset
       only at its falling edge. A testbench whose reset starts low and never falls leaves a gated
       copy that already equals ``d_i`` at its random value (``LANE_ENABLE`` 0 or ``UPSETS`` 1 out
       of reset). Simulation only.
     - minor
     - No reset term in the enable (C3 kept). Every testbench that holds a gated register gives
       the reset a falling edge after time zero and reads every register after the first reset.
     - Unit tests ``unit-i2c`` (copies and all registers after reset, ``UPSETS`` 0), ``unit-fcmd``
       and ``unit-tmr``; top-level case ``reset_values``
   * - U2
     - An upset gate latch while the clock is high gives one copy an extra edge mid-cycle, which
       samples a ``d_i`` that may be changing. A missed edge at a write leaves one copy behind.
     - minor
     - None needed. The other two copies outvote it, the mismatch is counted, and the copy's own
       enable corrects it at the next edge.
     - Unit test ``unit-tmr`` (latch forced high mid-cycle while ``d_i`` changes, enable held low
       over a write, flips in both clock phases)
   * - U3
     - A gate shared by the three copies (the OR of their enables) passes the netlist upset test
       but is a single point of failure. One missed edge at a frame counter increment leaves all
       three copies behind.
     - major
     - Gate and comparator sit inside each copy's kept hierarchy. The copy check requires exactly
       one gate in each gated copy, fed by the core clock and clocking every flop of the copy.
     - Copy check in ``make synth``
   * - U4
     - The voter proof of ``bae_tmr_reg`` covers only the plain form.
     - major
     - The proof also runs on the gated form, with one copy free or one copy's gate enable free in
       every cycle, and proves that a gated copy equals a plain one and holds the previous
       ``d_i`` from any state.
     - Proofs ``tmr_reg.gated_copy0`` to ``2`` and ``tmr_reg.gate0`` to ``2`` in ``make formal``
   * - U5
     - The sequencer recovery proof would need the gate latches modelled if the sequencer were
       gated.
     - minor
     - None needed. The sequencer is not clocked on change.
     - Proofs ``recovery.small_prove`` and ``recovery.large_prove`` (sequencer unchanged)
   * - D1
     - With the assembly at age 30, the framer's lane-error flag, loaded at age 16 and replaced at
       age 24 by the next frame's, gives every frame the flag of the frame after it.
     - critical
     - A second flag flop takes the flag at age 24 and holds it to age 32, and the header reads it.
       The Stage control document lists the new strobe ``u_flag_hold_strobe``.
     - Top-level cases ``lane_error_flag`` and ``lane_error_hold`` (one bad frame, two in a row, the
       last frame sent before a RESYNC, with ``LANE_ERRORS`` and ``STICKY`` read back)
   * - D2
     - Live flags and clock gates shared by rows of several groups hold two frames in one cycle,
       because the frame boundary moves through the groups, so one upset spoils two frames.
     - major
     - One gate and one live flag per group for the first adder levels and the row sums, and one
       gate per latent step for the accumulators, which reads the flag of the group it selects.
       The two rows of a group share activations and frame, so they share gate and flag.
     - Unit test ``unit-mac`` (live flags flipped, missed and extra gate edges at ages 20 to 26,
       at most one frame differing and every later frame exact)
   * - D3
     - The page does not say which buffer entry the send decision reads now that only one later
       frame is written before it, and the Stage control tables still give the assembly at age 23.
     - minor
     - The send decision reads the entry ``SEND_LAG`` (two) assembly slots behind the pointer. The
       page and the Stage control tables give the new ages and records.
     - Top-level cases ``buffer_order`` and ``frame_order_resync`` (re-phase one cycle early,
       RESYNC over the buffer, swap, FRAME_ZERO); the framer's assertion ``a_buffer_depth``
   * - D4
     - The late weight and latent shift registers hold copies of bank items outside the banks'
       triplication, which the specification's datapath list does not name.
     - minor
     - None in the RTL. Each copy serves one frame and is reloaded for the next, while the banks
       stay triplicated and scrubbed. The Upsets section of the specification now names these
       copies with the MAC pipeline.
     - Unit test ``unit-mac`` (bits of both copies flipped while they are read, at most one frame
       differing)
   * - K1
     - A reset alone clears both tree banks, so bias, leaves and threshold are 0 and every good
       frame scores 0 against a threshold of 0 and triggers until a loaded bank is in use.
     - major
     - ``CONTROL.TRIGGER_ENABLE`` resets to 0. Decisions still leave with their score, and their
       trigger stays low until software sets the enable.
     - Classifier cases ``trigger_disabled`` and ``reset_mid_traffic``
   * - K2
     - With a swap request of its own, the classifier scored the latents of new encoder weights
       with the old trees for hundreds of frames after an autoencoder swap, with a good CRC and no
       flag.
     - major
     - Each frame is scored with the bank named by its own header's bank bit, the classifier has
       no swap, and the decision reports the bank.
     - Classifier integration case ``autoencoder_swap``
   * - K3
     - Comparators shared over the frame slot cannot meet a latency of at most 8 cycles, because
       every node may test the last latent, which arrives with word 7.
     - major
     - Every node of every tree is evaluated in parallel with static feature selects, in the stages
       of the classifier specification's Timing section.
     - Proofs ``classifier_latency.small_prove`` and ``classifier_latency.large_prove``, and the
       latency of every decision in ``make test-classifier``
   * - K4
     - A 16-bit saturating frame counter saturates after 8.2 ms of traffic.
     - minor
     - ``FRAMES`` and ``TRIGGERS`` count in 32 bits and wrap, with a snapshot of all upper bytes on
       the read of the lowest. The error counters stay 16-bit and saturate.
     - Classifier cases ``counter_wrap`` and ``counters_saturate``
   * - K5
     - Index items are bytes but only 4 bits are stored, so an index past the last feature could
       not read zero as the plan stated it.
     - minor
     - An index item keeps its low 4 bits, readback returns what is stored, and indices 8 to 15
       select the value 0 in the small build.
     - Classifier cases ``index_past_features`` and ``i2c_bank_load``
   * - P1
     - The planned check that the held features equal the receiver's in *W* + 1 fires on correct
       RTL, because ``feature_q`` loads at the end of *W* + 1 and still holds the previous frame's
       features in that cycle.
     - minor
     - The check is made one cycle after the root strobe, against the receiver's features of the
       cycle before (``a_features_held``).
     - Classifier case ``held_features`` with assertions on, and every case of
       ``make test-classifier``
   * - P2
     - The planned strobe checks fail after an arbitrary voted state, which the recovery rule
       allows: a junk frame-end record and a completing count give root strobes in two
       consecutive cycles, and a junk token in slot 3 gives a level-1 strobe with no root strobe
       before it.
     - minor
     - The unit assertions are stated forward only (each strobe implies the next stage's), which
       holds from any voted state. The spacing of root strobes is checked by the recovery proof for
       frames with *S* >= 0 (``a_root_spaced``).
     - Proofs ``classifier_recovery.small_prove`` and ``classifier_recovery.large_prove``, and
       ``unit-classifier_control``, which now holds the evaluator and score unit through its
       scrambled states
   * - P3
     - The specification still gave the old evaluator timing (every node registered in *W* + 1,
       the leaf in *W* + 2) and had no place for the path and feature registers, so a unit test
       written from it would fail on the change.
     - minor
     - The specification's Timing, Unit interfaces and Protection sections describe the path
       compare, and the tests that read the stage record are listed as changed.
     - ``unit-tree_evaluator`` (the leaf checked in the level-2 cycle only, every tree on all four
       paths) and classifier case ``every_path``
   * - P4
     - Empty token slots read bank 0, so in frames of bank 1 the levels, the leaf and the adder
       levels would switch banks up to three times per frame.
     - minor
     - An empty slot keeps the fields of the last token that passed it, so the level banks stay at
       the last frame's bank between frames.
     - ``make power-classifier-small`` and ``make power-classifier-large`` (Power document, section
       Trigger classifier)
   * - P5
     - No case covered an index past the last feature at a node below the root, where the feature
       multiplexer's select now changes with the path.
     - minor
     - A directed case with index 9 at the lower nodes and feature 1 not 0.
     - Classifier case ``index_past_levels``
   * - G1
     - A group gate latch flips to 1 in the clock-high phase of a cycle whose write or repair of
       copy *c* is due at the next edge. The copy gates behind the closed group are transparent and
       pass their set enable, so copy *c* loads early. An early repair goes uncounted in
       ``UPSETS``, and a write after an early load is counted although no copy flipped.
     - minor
     - No RTL change. The failing-case table and the Upset protection document give both
       ``UPSETS`` outcomes, which a flip of a copy gate latch already had.
     - Unit test ``unit-tree_store``, test ``group_latch_flip``
   * - G2
     - A group gate enable held low in the repair visit of a flipped copy leaves the flip to the
       next visit, which counts it a second time and repairs it up to 64 cycles after the flip.
     - minor
     - No RTL change. The table gives the write case (one count, repaired within 32 cycles) and
       the repair case (two counts) apart.
     - Unit test ``unit-tree_store``, test ``group_closed_repair``
   * - E1
     - A lane that is one word early is disabled and takes no part at the marker that enters RUN,
       so it gets deskew 0. The off rule looked only at enabled lanes, so its deskew was never
       corrected, and when it was enabled again its first frame was zeroed, flagged and counted as
       a lane error. A disabled lane relocking one word late, or every lane relocking one word early
       with none enabled, kept its old deskew the same way.
     - major
     - The off rule takes the lane's lock alone, enabled or not. The deskew assigned at the RUN
       entry and at a re-phase still counts enabled lanes only.
     - Top-level cases ``disabled_lane_deskew`` (large) and ``disabled_lane_relock``, unit test
       ``unit-sequencer``, test ``test_disabled_deskew`` (large)
   * - E2
     - An SCL low pulse of 47.9 ns while SCL is high, starting 1 ns before a clock edge, spans four
       edges and passed the four-sample filter. The target counted an extra SCL clock and did not
       acknowledge its own address, and an SDA pulse of the same width made a false START or STOP.
       Fast mode and Fast-mode Plus inputs must suppress spikes up to 50 ns.
     - major
     - The filter takes a new level after five equal samples, so every pulse of up to four cycles
       (62.5 ns) is suppressed. The pin-to-filter delay becomes seven cycles.
     - Unit test ``unit-i2c``, run ``spikes`` (large)
   * - E3
     - The framer's link outputs were constrained for the link serializer only (settled by about
       11.3 ns), while the classifier takes the same nets with a 5.0 ns input delay. A framer
       layout could pass and the classifier then capture late words as errors.
     - major
     - One budget for the link nets in the SDC: the framer settles them by 4.3 ns, leaving 0.7 ns
       of wire to the tap, holds them until 0.3 ns and drives a load for both receivers.
     - ``make pnr`` (framer layout, link ports at both corners) and ``make synth``
   * - E4
     - A frame sent while the latest lane is lost and every remaining good lane is at deskew 1
       leaves 41 cycles after the last word of the lanes that remain, until the re-phase.
     - minor
     - None. The specification states the 41 cycles, the model measures them, and the README lists
       the missed latency target under known issues.
     - Top-level cases ``frame_order_resync`` and ``swap_rephase_resync`` (large), one such frame
       each, reported in the latency lines of the model's summary

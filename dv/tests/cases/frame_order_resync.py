"""A re-phase one cycle early, then RESYNCs while frames wait in the framer's buffer, each followed by FRAME_ZERO."""

from types import SimpleNamespace

import bae_model

SEED = 6212

CONTROL = 0x0010
SWAP = 0x01
EFFECT_DELAY = 4
COMMAND_BITS = 8

# Ages of the youngest frame at least 31 cycles past its phase 0 in the cycle
# of the RESYNC effect. The next older frame is then 39 to 46 cycles old, so
# the ages 31 to 44 of a waiting frame, the completing frame at 45 and a frame
# being sent are all met.
WAITING_AGES = range(31, 39)


def raw_word(case, lane, cycle, delay):
    if cycle < 2:
        return 0
    first_bit = (cycle - 2) * 32 - delay
    index, shift = divmod(first_bit, 32)
    pair = (case.stream_word(lane, index) << 32) | case.stream_word(lane, index + 1)
    return (pair >> (32 - shift)) & bae_model.WORD_MASK


def predict(case, changes, last):
    """Runs the model on the lane streams alone and returns what it saw.

    changes maps a lane to its (cycle, delay) changes. The command line stays
    low and the bus idle, so no command or transfer acts."""
    scenario = SimpleNamespace(build=case.build, frames=case.frames, preloads=[], flips={},
                               register_flips=set(), illegal_states=set(),
                               delay_changes={lane: [cycle for cycle, _ in steps] for lane, steps in changes.items()})
    block = bae_model.Block(scenario)
    block.apply_reset(-1)
    for cycle in range(-1, last):
        words = []
        for lane in range(case.build.lanes):
            delay = case.delays[lane]
            for change, bits in changes.get(lane, []):
                if change <= cycle:
                    delay = bits
            words.append(raw_word(case, lane, cycle, delay))
        block.advance(SimpleNamespace(lane_words=words, fcmd=0, scl=1, sda=1, address=0))
    return block.seen


def first_after(cycle, phase_zero):
    return cycle + 1 + (phase_zero - cycle - 1) % 8


def build(case):
    lanes = case.build.lanes
    case.add_frames(case.uniform_frames(600))
    case.random_bank(0)
    case.random_bank(1)

    # The lane moves one word earlier. In the large build it is the latest lane,
    # and the other two sit at deskew 1 until the re-phase clears them.
    case.delays = [8] if lanes == 1 else [40, 8, 8]
    change = case.frame_cycle(60) + 3
    changes = {0: [(change, 0 if lanes == 1 else 8)]}
    case.lane_delay(change, 0, changes[0][0][1])
    seen = predict(case, changes, change + 400)
    rephase = min(cycle for cycle, kind, _ in seen if kind == "rephase" and cycle > change)
    assert (rephase - case.phase_zero(0)) % 8 == 7, "the re-phase is not one cycle early"
    case.expect(rephase, "rephase")
    phase_zero = rephase % 8

    # Command words aimed at the first age
    effect = case.fcmd_boundary(0) + COMMAND_BITS - 1 + EFFECT_DELAY
    case.fcmd_phase = (case.fcmd_phase + phase_zero + WAITING_AGES[0] - effect) % 8

    # A bank swap lands among the RESYNCs, so that the bank bit changes too
    ready = rephase + 200
    case.write_transfer(ready, CONTROL, SWAP)

    # RESYNC at each age, FRAME_ZERO in the next command word, and a one-bit
    # slip of the command line between them
    for age in WAITING_AGES:
        effect = case.fcmd(ready, "RESYNC") + EFFECT_DELAY
        assert (effect - phase_zero - age) % 8 == 0, "RESYNC off its phase"
        case.expect(first_after(effect, phase_zero), "phase0")
        case.fcmd(ready, "FRAME_ZERO")
        ready = case.fcmd_realign(effect + 100, 1)

    case.extend_frames(case.uniform_frames, ready + 300)

"""Shower frames back to back through bank swaps and RESYNCs, with zero frames where stale sums would show."""

import numpy as np

SEED = 7505
LEAD_FRAMES = 8
CONTROL = 0x0010
STATUS = 0x0011
EFFECT_DELAY = 4
RESYNCS = 8
ZERO_BEFORE_SWAP = 10

# Frames around a RESYNC effect: busy frames whose phase 0 is up to this many
# cycles before it, then zero frames up to this many cycles after it
BUSY_BEFORE = 48
ZERO_AFTER = 32


def nonzero_shower(case):
    while True:
        frame = case.shower_frames(1)[0]
        if np.any(frame):
            return frame


def index_at(case, cycle):
    """Frame whose phase 0 is the first at or after cycle."""
    return -(-(cycle - case.phase_zero(0)) // 8)


def build(case):
    build = case.build
    case.random_bank(0, calib_range=(0, 3), frames=case.shower_frames(64))
    case.random_bank(1, calib_range=(0, 3), frames=case.shower_frames(64))
    for item in (build.conv_shift_item, build.dense_shift_item):
        if case.items.get((0, item), 0) == case.items.get((1, item), 0):
            case.set_item(1, item, case.items.get((1, item), 0) + 1)
    kinds = {}

    # Swap to bank 1 in the cycle before the phase 0 of the first nonzero
    # frame after a run of zero frames
    first = index_at(case, case.commit_delay(0) + 8)
    swap = case.write_at(case.phase_zero(first) - 1, CONTROL, 0x01)
    case.expect(case.phase_zero(first) - 1, "commit", CONTROL)
    case.expect(case.phase_zero(first), "phase0")
    for index in range(first - ZERO_BEFORE_SWAP, first):
        kinds[index] = "zero"
    kinds[first] = "shower"

    # RESYNC effects at every offset from phase 0, with busy frames in flight
    # and zero frames after each. A one-bit slip of the command line moves the
    # next effect one cycle later against the frames.
    ready = case.phase_zero(first) + 100
    effects = []
    for _ in range(RESYNCS):
        effect = case.fcmd(ready, "RESYNC") + EFFECT_DELAY
        effects.append(effect)
        for index in range(index_at(case, effect - BUSY_BEFORE), index_at(case, effect)):
            kinds[index] = "busy"
        for index in range(index_at(case, effect), index_at(case, effect + ZERO_AFTER)):
            kinds[index] = "zero"
        ready = case.fcmd_realign(effect + 100, 1)
    if len({(effect - case.phase_zero(0)) % 8 for effect in effects}) != RESYNCS:
        case.error("the RESYNC effects do not cover every phase")

    # Swap back, committed two cycles after a RESYNC effect while the
    # sequencer acquires, then read the status
    effect = min(effect for effect in effects if effect - 2 - case.commit_delay(0) >= swap.end)
    free = case.write_at(effect + 2, CONTROL, 0x01).end
    case.expect(effect + 2, "commit", CONTROL)
    free = case.read_transfer(max(free, ready), STATUS).end

    count = index_at(case, free + 200) + 1
    frames = []
    for index in range(count):
        kind = "lead" if index < LEAD_FRAMES else kinds.get(index, "shower")
        if kind == "lead" or kind == "busy":
            frames += case.uniform_frames(1)
        elif kind == "zero":
            frames += case.constant_frames(1, 0)
        else:
            frames.append(nonzero_shower(case) if index - 1 in kinds else case.shower_frames(1)[0])
    case.add_frames(frames)

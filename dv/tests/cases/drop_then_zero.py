"""Busy frames cut by fast RESETs at several phases and by rst_ni, then zero frames and single channels."""

import numpy as np

SEED = 7909
LEAD_FRAMES = 8
EFFECT_DELAY = 4
RESETS = 4
SLIP_BITS = 3

# Busy frames whose phase 0 is up to this many cycles before the cut, zero
# frames up to this many cycles after it, then single channels
BUSY_BEFORE = 48
ZERO_AFTER = 160
SINGLES = 6


def index_at(case, cycle):
    """Frame whose phase 0 is the first at or after cycle."""
    return -(-(cycle - case.phase_zero(0)) // 8)


def mark(kinds, case, cut):
    for index in range(index_at(case, cut - BUSY_BEFORE), index_at(case, cut)):
        kinds[index] = "busy"
    after = index_at(case, cut + ZERO_AFTER)
    for index in range(index_at(case, cut), after):
        kinds[index] = "zero"
    for index in range(after, after + SINGLES):
        kinds[index] = "single"


def build(case):
    build = case.build
    case.random_bank(0, calib_range=(0, 2))
    kinds = {}

    # Fast RESETs at different offsets from phase 0; a slip of the command
    # line moves the next one against the frames
    ready = 300
    offsets = set()
    for _ in range(RESETS):
        effect = case.fcmd(ready, "RESET") + EFFECT_DELAY
        offsets.add((effect - case.phase_zero(0)) % 8)
        mark(kinds, case, effect)
        ready = case.fcmd_realign(effect + ZERO_AFTER + 100, SLIP_BITS)
    if len(offsets) != RESETS:
        case.error("the RESETs do not fall at different phases")

    # rst_ni for ten cycles
    start = ready + 100
    case.reset(start, 10)
    mark(kinds, case, start)

    count = index_at(case, start + ZERO_AFTER + 8 * SINGLES + 200) + 1
    frames = []
    for index in range(count):
        kind = "busy" if index < LEAD_FRAMES else kinds.get(index, "shower")
        if kind == "busy":
            frames += case.constant_frames(1, 0xFFF) if index % 3 == 0 else case.uniform_frames(1)
        elif kind == "zero":
            frames += case.constant_frames(1, 0)
        elif kind == "single":
            frame = np.zeros(build.channels, dtype=np.int64)
            frame[case.random.integers(0, build.channels)] = case.random.integers(256, 4096)
            frames.append(frame)
        else:
            frames += case.shower_frames(1)
    case.add_frames(frames)

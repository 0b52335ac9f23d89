"""LANE_DESKEW fetched in the phase 0 at which a lane's deskew changes and in the cycle before."""

import bae_model

BUILDS = ("large",)
SEED = 6108

LANE_DESKEW = 0x0015
WORD_DELAY = 32
FIRST_WORD = 2
SEARCH = 600

# Lane 0 moves one word early and back. Each move is followed by a fetch in
# the cycle before the deskew changes (-1) or in its cycle (0).
ROUNDS = ((0, -1), (WORD_DELAY, -1), (0, 0), (WORD_DELAY, 0))


def lock_after(case, lane, changes, cycle):
    """First lock of lane after cycle, with the delay changes given as (cycle, bits)."""
    receiver = bae_model.Lane()
    base = case.delays[lane]
    lock = None
    for now in range(FIRST_WORD, cycle + SEARCH):
        delay = base
        for at, bits in changes:
            if at <= now:
                delay = bits
        case.delays[lane] = delay
        event = receiver.advance(case.raw_word(lane, now))
        if event == "lock" and now >= cycle:
            lock = now
            break
    case.delays[lane] = base
    if lock is None:
        case.error(f"lane {lane} does not lock again within {SEARCH} cycles of cycle {cycle}")
    return lock


def build(case):
    case.delays = [WORD_DELAY] * case.build.lanes
    case.add_frames(case.uniform_frames(1800))
    case.random_bank(0)
    changes = []
    free = 300

    # A relocked lane a word off is off at two phase 0s, and its deskew
    # changes at the second
    for bits, offset in ROUNDS:
        change = free + case.fetch_delay(0)
        changes.append((change, bits))
        case.lane_delay(change, 0, bits)
        lock = lock_after(case, 0, changes, change)
        case.expect(lock, "lock", 0)
        first = next(index for index in range(len(case.frames)) if case.phase_zero(index) > lock)
        second = case.phase_zero(first + 1)
        case.expect(second + offset, "fetch", LANE_DESKEW)
        free = case.read_at(second + offset, LANE_DESKEW).end

    case.extend_frames(case.uniform_frames, free + 400)

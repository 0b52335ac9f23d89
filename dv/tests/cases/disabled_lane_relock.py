"""Disabled lanes that relock one word off get their deskew corrected while the sequencer keeps its phase."""

import bae_model

SEED = 2219

STICKY = 0x0012
LANE_DESKEW = 0x0015
LANE_ERRORS = 0x0020
SEARCH = 600

# With the latest lane at a delay of 1 to 31 bits phase 0 falls on cycles 5
# modulo 8, and a lane at delay 0 ends its frames one raw word earlier
PHASE_ZERO = 5
FIRST_WORD = 2


def lock_after(case, lane, start, changes, cycle):
    """First lock of lane at or after cycle, for a receiver that takes its first word in cycle start
    and follows the delay changes given as (cycle, bits)."""
    case.extend_frames(case.uniform_frames, cycle + SEARCH)
    receiver = bae_model.Lane()
    for now in range(start, cycle + SEARCH):
        delay = case.delays[lane]
        for at, bits in changes:
            if at <= now:
                delay = bits
        if receiver.advance(case.raw_word(lane, now, delay)) == "lock" and now >= cycle:
            return now
    case.error(f"lane {lane} does not lock within {SEARCH} cycles of cycle {cycle}")


def check_errors(case, free):
    """Status cleared and every lane enabled, then the status and the lane counters read back."""
    lanes = case.build.lanes
    free = case.write_transfer(free, STICKY, 0x1F).end
    write = case.lane_enable_transfer(free, (1 << lanes) - 1)
    free = case.read_transfer(write.end, STICKY, 4).end
    return write, case.read_transfer(free, LANE_ERRORS, 4 * lanes - 1).end


def relock_early(case, start, changes, free):
    """Every lane disabled and moved one bit earlier, so each relocks one word early at deskew 0.
    No lane takes part, so the phase stays and every deskew changes at the second phase 0 after
    the lock."""
    lanes = case.build.lanes
    free = case.read_transfer(free, STICKY, 4).end
    free = case.lane_enable_transfer(free, 0x0).end
    move = free + case.fetch_delay(0) + 100
    for lane in range(lanes):
        changes[lane].append((move, 0))
        case.lane_delay(move, lane, 0)
    locks = [lock_after(case, lane, start, changes[lane], move) for lane in range(lanes)]
    for lane, lock in enumerate(locks):
        case.expect(lock, "lock", lane)
    second = case.first_after(max(locks), PHASE_ZERO) + 8
    case.expect(second, "phase0")
    case.expect(second, "fetch", LANE_DESKEW)
    free = case.read_at(second, LANE_DESKEW).end
    free = case.read_transfer(max(free, move + 400), STICKY, 4).end

    # Enabled again, the lanes make markers one cycle before phase 0 and
    # re-phase the sequencer at the second
    write, free = check_errors(case, free)
    case.expect(case.first_after(write.commits[0] + 1, PHASE_ZERO - 1) + 8, "rephase")
    return free


def build(case):
    lanes = case.build.lanes
    case.add_frames(case.uniform_frames(200))
    case.random_bank(0)
    changes = [[] for _ in range(lanes)]
    start = FIRST_WORD
    free = 200

    if lanes > 1:
        # Lane 0 disabled while a word early at deskew 1, then one bit later,
        # so that it relocks in line with lane 1. It keeps deskew 1 through
        # the loss and changes to 0 at the second phase 0 after the lock.
        case.delays = [0, 7, 0]
        free = case.read_transfer(free, LANE_DESKEW).end
        free = case.lane_enable_transfer(free, 0x6).end
        move = free + case.fetch_delay(0) + 100
        changes[0].append((move, 1))
        case.lane_delay(move, 0, 1)
        lock = lock_after(case, 0, start, changes[0], move)
        case.expect(lock, "lock", 0)
        second = case.first_after(lock, PHASE_ZERO) + 8
        case.expect(second, "phase0")
        case.expect(second - 1, "fetch", LANE_DESKEW)
        free = case.read_at(second - 1, LANE_DESKEW).end
        free = case.read_transfer(max(free, move + 400), STICKY, 4).end
        _, free = check_errors(case, free)

        # Every lane one bit late after a fast RESET, so all sit at deskew 0
        reset = case.fcmd(free + 100, "RESET")
        for lane in range(lanes):
            changes[lane].append((reset + 8, 1))
            case.lane_delay(reset + 8, lane, 1)
        start = reset + bae_model.FCMD_EFFECT_DELAY + bae_model.FAST_RESET_CYCLES
        free = reset + 400
    else:
        case.delays = [1]

    free = relock_early(case, start, changes, free)
    case.extend_frames(case.uniform_frames, free + 200)

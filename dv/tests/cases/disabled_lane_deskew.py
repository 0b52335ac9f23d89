"""A disabled lane one word early gets its deskew corrected after a RESYNC, a re-phase and a fast RESET."""

import bae_model

SEED = 2218
BUILDS = ("large",)

STICKY = 0x0012
LANE_DESKEW = 0x0015
LANE_ERRORS = 0x0020
SEARCH = 600

# Lanes 0 and 2 end each frame one raw word before lane 1, so in RUN they
# sit at deskew 1 and phase 0 falls on cycles 5 modulo 8
DELAYS = [0, 7, 0]
PHASE_ZERO = 5


def lock_after(case, lane, start, cycle):
    """First lock of lane at or after cycle, for a receiver that takes its first word in cycle start."""
    case.extend_frames(case.uniform_frames, cycle + SEARCH)
    receiver = bae_model.Lane()
    for now in range(start, cycle + SEARCH):
        if receiver.advance(case.raw_word(lane, now)) == "lock" and now >= cycle:
            return now
    case.error(f"lane {lane} does not lock within {SEARCH} cycles of cycle {cycle}")


def enable_all(case, free):
    """Status cleared, lane 0 enabled again, then its frames must be clean."""
    free = case.write_transfer(free, STICKY, 0x1F).end
    free = case.read_transfer(free, STICKY, 4).end
    free = case.lane_enable_transfer(free, 0x7).end
    free = case.read_transfer(free, STICKY, 4).end
    return case.read_transfer(free, LANE_ERRORS, 3).end


def build(case):
    case.delays = list(DELAYS)
    case.add_frames(case.uniform_frames(200))
    case.random_bank(0)
    free = case.read_transfer(200, LANE_DESKEW).end

    # RESYNC with lane 0 disabled: RUN starts at marker m without lane 0's
    # deskew. Lane 0 is off at m + 8 and m + 16 and changes at the second, so
    # fetches in m + 1 and, after another RESYNC, in m + 15 read 0b100.
    free = case.lane_enable_transfer(free, 0x6).end
    for offset in (1, 15):
        resync = case.fcmd(free + case.fetch_delay(0), "RESYNC")
        marker = case.first_after(resync + bae_model.FCMD_EFFECT_DELAY, PHASE_ZERO)
        case.expect(marker, "phase0")
        case.expect(marker + offset, "fetch", LANE_DESKEW)
        free = case.read_at(marker + offset, LANE_DESKEW).end
    free = enable_all(case, free)

    # Lanes 0 and 1 disabled, so lane 2 alone re-phases one cycle earlier.
    # Lane 1 enabled again moves the marker back and re-phases, and lane 0
    # gets deskew 0 there.
    write = case.lane_enable_transfer(free, 0x4)
    case.expect(case.first_after(write.commits[0] + 1, PHASE_ZERO - 1) + 8, "rephase")
    write = case.lane_enable_transfer(write.end + 200, 0x6)
    case.expect(case.first_after(write.commits[0] + 1, PHASE_ZERO) + 8, "rephase")
    free = enable_all(case, write.end)

    # Fast RESET with lane 0 disabled. Lane 2 locks first and starts RUN one
    # cycle early, lane 1 re-phases the sequencer once it locks, and lane 0
    # changes its deskew at the second phase 0 after that.
    free = case.lane_enable_transfer(free, 0x6).end
    reset = case.fcmd(free + case.fetch_delay(0), "RESET")
    first_word = reset + bae_model.FCMD_EFFECT_DELAY + bae_model.FAST_RESET_CYCLES
    locks = [lock_after(case, lane, first_word, first_word) for lane in range(3)]
    for lane, lock in enumerate(locks):
        case.expect(lock, "lock", lane)
    if case.first_after(locks[2], PHASE_ZERO - 1) > locks[1]:
        case.error("lane 1 locks before lane 2 has started RUN")
    rephase = case.first_after(locks[1], PHASE_ZERO) + 8
    case.expect(rephase, "rephase")
    case.expect(rephase + 16, "fetch", LANE_DESKEW)
    free = case.read_at(rephase + 16, LANE_DESKEW).end
    free = enable_all(case, free)

    case.extend_frames(case.uniform_frames, free + 200)

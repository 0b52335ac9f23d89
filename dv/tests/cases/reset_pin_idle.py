"""rst_ni while the block is idle, followed by accesses in its first free cycle."""

SEED = 4111

STATUS = 0x0011
LANE_ENABLE = 0x0013
LOCK_DELAY = 20


def idle(case, cycle):
    """Lanes disabled and the sequencer back in ACQUIRE, so no frame is made."""
    free = case.lane_enable_transfer(cycle, 0).end
    return case.fcmd(free, "RESYNC") + 100


def pin_reset(case, start, release):
    """rst_ni low from start to release - 1, with a write and commands that must all be ignored."""
    case.reset(start, release - start)
    case.write_transfer(start + 20, LANE_ENABLE, 0x00)
    case.fcmd(start + 20, "RESET")
    case.fcmd(start + 40, "RESYNC")

    # Accesses in the first free cycle
    case.fcmd(release, "RESET")
    return case.read_transfer(release, LANE_ENABLE).end


def build(case):
    lanes = case.build.lanes
    case.fcmd_phase = 1
    case.delays = [32] * lanes
    case.add_frames(case.uniform_frames(1200))
    case.random_bank(0)

    # The lanes lock in release + 20. With a delay of 32 bits that is word 0,
    # which starts RUN at once, and with no delay word 1, which a lane that
    # took a word too early would have passed one cycle before.
    for delay, word in ((32, 0), (0, 1)):
        start = idle(case, case.bus_free + 100)
        release = max(start + 2100, case.bus_free + 2100)
        release += (case.fcmd_phase - release) % 8
        phase_zero = case.phase_zero(0) - (case.delays[0] - delay) // 32
        assert (release + LOCK_DELAY - phase_zero) % 8 == word
        for lane in range(lanes):
            case.lane_delay(start + 10, lane, delay)
        free = pin_reset(case, start, release)
        case.read_transfer(free, STATUS)

    case.extend_frames(case.uniform_frames, case.bus_free + 400)

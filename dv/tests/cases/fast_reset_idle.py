"""Fast RESET while no frame is made, followed by accesses in its first free cycle."""

SEED = 4313

STATUS = 0x0011
LANE_LOCK = 0x0014
HELD = 16
RELEASE_DELAY = 20
LOCK_DELAY = 38


def build(case):
    lanes = case.build.lanes
    case.fcmd_phase = 3
    case.add_frames(case.uniform_frames(1100))
    case.random_bank(0)

    # No frames, lanes locked
    free = case.lane_enable_transfer(100, 0).end
    free = case.fcmd(free, "RESYNC") + 100

    # Lock while held and around relock
    for offset in (HELD - 4, LOCK_DELAY - 2, LOCK_DELAY + 2):
        reset = case.fcmd(free + case.fetch_delay(0) + 100, "RESET")
        free = case.read_at(reset + offset, LANE_LOCK).end

    # Accesses in the first free cycle
    reset = case.fcmd(free + 100, "RESET")
    release = reset + RELEASE_DELAY
    case.fcmd(release - 7, "RESET")
    free = case.read_transfer(release, STATUS).end
    free = case.read_transfer(free, LANE_LOCK).end

    # Frames again
    free = case.lane_enable_transfer(free, (1 << lanes) - 1).end
    case.extend_frames(case.uniform_frames, free + 400)

"""Fast RESET in traffic, with a counter read while held and accesses in its first free cycle."""

SEED = 4414

STICKY = 0x0012
FCMD_ERRORS = 0x0030
RELEASE_DELAY = 20
LOCK_DELAY = 38


def build(case):
    case.i2c_timing = (32, 17, 0, -2)
    case.fcmd_phase = 7
    case.add_frames(case.uniform_frames(600))
    case.random_bank(0)
    phase_zero = case.phase_zero(0)

    # Counter read while held, relock on word 0
    for _ in range(2):
        case.fcmd(200, 0x00)
    free = case.read_transfer(300, FCMD_ERRORS, 2).end
    reset = case.fcmd(free + 100 + case.fetch_delay(0), "RESET")
    assert (reset + LOCK_DELAY - phase_zero) % 8 == 0
    free = case.read_at(reset + 10, FCMD_ERRORS, 2).end
    free = case.read_transfer(free, FCMD_ERRORS, 2).end

    # Relock on word 1, accesses in the first free cycle
    ready = case.fcmd_realign(free, 1)
    reset = case.fcmd(ready + 100, "RESET")
    assert (reset + LOCK_DELAY - phase_zero) % 8 == 1
    release = reset + RELEASE_DELAY
    case.fcmd(release - 7, "RESET")
    free = case.read_transfer(release, STICKY).end
    free = case.read_transfer(free, FCMD_ERRORS, 2).end
    case.extend_frames(case.uniform_frames, free + 400)

"""CONTROL.SWAP committed at the edges of a fast RESET, and STATUS fetched as the held swap completes."""

BUILDS = ("small",)
SEED = 6311

CONTROL = 0x0010
STATUS = 0x0011
SWAP = 0x01
LAST_BIT = 7
RELEASE = 20

# Commit cycles after the RESET word's last bit c: the cycle before the hold,
# its first and last cycle, and the phase 0 that follows it
COMMIT_DELAYS = (3, 4, 19, 20)


def build(case):
    case.i2c_timing = (32, 17, 0, 1)
    case.fcmd_phase = 2
    case.add_frames(case.uniform_frames(100))
    case.random_bank(0)
    case.random_bank(1)
    free = 400

    # Commits around the hold, each after its own RESET
    for delay in COMMIT_DELAYS:
        commit = free + case.commit_delay(0) + 200
        commit += (case.fcmd_phase + case.fcmd_slipped + LAST_BIT + delay - commit) % 8
        reset = case.fcmd(commit - delay - LAST_BIT, "RESET")
        assert reset == commit - delay
        case.expect(commit, "commit", CONTROL)
        free = case.write_at(commit, CONTROL, SWAP).end
        free = case.read_transfer(free + 40, STATUS).end

    # STATUS fetched in the last held cycle and in the first free one, with a
    # swap requested while RESET words hold the frame path
    for delay in (-1, 0):
        start = free + 200
        swap = case.write_transfer(start + 40, CONTROL, SWAP)
        release = swap.end + case.fetch_delay(0) + 100
        release += (case.fcmd_phase + case.fcmd_slipped + LAST_BIT + RELEASE - release) % 8
        case.fast_reset_hold(start, release)
        case.expect(release + delay, "fetch", STATUS)
        free = case.read_at(release + delay, STATUS).end
        free = case.read_transfer(free, STATUS).end

    case.extend_frames(case.uniform_frames, free + 600)

"""LANE_ENABLE writes committed a few cycles before and after a frame's phase 0."""

BUILDS = ("small",)
SEED = 5453

LANE_ENABLE = 0x0013
STICKY = 0x0012
LANE_ERRORS = 0x0020
LANE_LOSSES = 0x0022

# Mask and commit cycle against the phase 0 of the frame it is aimed at
WRITES = [
    (0x0, -1),
    (0x1, 0),
    (0x0, 0),
    (0x1, -1),
    (0x0, 3),
    (0x1, -2),
    (0x0, 1),
    (0x1, 7),
]


def next_frame(case, free):
    """First frame whose phase 0 leaves room for a write started at free."""
    earliest = free + case.commit_delay(0) + 8
    return -(-(earliest - case.phase_zero(0)) // 8)


def enable_at(case, commit, mask):
    transfer = case.lane_enable_transfer(commit - case.commit_delay(0), mask)
    case.expect(commit, "commit", LANE_ENABLE)
    return transfer.end


def build(case):
    free = 400

    # In traffic
    for mask, offset in WRITES:
        phase_zero = case.phase_zero(next_frame(case, free))
        case.expect(phase_zero, "phase0")
        free = enable_at(case, phase_zero + offset, mask)
    free = case.read_transfer(free, STICKY).end

    # Disabled in the phase 0 of the first empty frame, which still counts its error
    frames = next_frame(case, free)
    case.add_frames(case.uniform_frames(frames))
    case.random_bank(0)
    phase_zero = case.phase_zero(frames)
    case.expect(phase_zero + 8, "lane_error", 0)
    free = enable_at(case, phase_zero, 0x0)
    free = case.read_transfer(free, LANE_ERRORS, 3).end
    free = case.read_transfer(free, STICKY).end
    case.cycles = free + 200

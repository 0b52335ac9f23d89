"""Lanes lose lock and relock in traffic after their delay changes."""

SEED = 2010


def build(case):
    lanes = case.build.lanes
    case.delays = [8] * lanes
    case.add_frames(case.uniform_frames(400))
    case.random_bank(0)

    # Large: lane 1 a word early, then back; lane 0 to a new offset in the
    # same word. Small: the lane a word early, then a word late again.
    changes = [(60, 1, 0), (180, 1, 8), (300, 0, 13)] if lanes > 1 else [(60, 0, 0), (180, 0, 13)]
    for frame, lane, bits in changes:
        case.lane_delay(case.frame_cycle(frame) + 3, lane, bits)

    free = case.i2c_read(case.frame_cycle(390), 0x0012, 4)
    free = case.i2c_read(free, 0x0022, 1)
    case.extend_frames(case.uniform_frames, free + 200)

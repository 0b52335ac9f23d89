"""Shower-like frames: mostly zero, with a few clustered deposits."""

SEED = 1202


def build(case):
    case.i2c_timing = (84, 39, 10, 0)
    case.add_frames(case.shower_frames(400))
    case.random_bank(0, calib_range=(0, 3))

    free = case.i2c_read(1600, 0x0012, 1)
    case.extend_frames(case.shower_frames, free + 100)

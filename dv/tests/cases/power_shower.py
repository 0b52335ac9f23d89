"""Shower frames for the switching activity of make power, which takes 1,000 frame slots from cycle 400."""

SEED = 3318

# Covers the activity window with frames to spare
FRAMES = 1100


def build(case):
    case.add_frames(case.shower_frames(FRAMES))
    case.random_bank(0, calib_range=(0, 3))

"""Over 65,536 frames back to back, so the frame counter wraps from 0xFFFF to 0x0000."""

BUILDS = ("small",)
SEED = 2717

# The first frame captured carries counter 0 and the lanes lock within the
# first three input frames, so the margin takes the counter well past its wrap.
COUNTER_FRAMES = 1 << 16
MARGIN = 64


def build(case):
    case.add_frames(case.uniform_frames(COUNTER_FRAMES + MARGIN))
    case.random_bank(0)

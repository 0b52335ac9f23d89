"""Every register read from the first cycle after the first reset, UPSETS included."""

SEED = 5107

REGISTER_BLOCK = 0x40


def build(case):
    case.add_frames(case.uniform_frames(200))
    free = case.read_transfer(0, 0x0000, REGISTER_BLOCK).end
    case.extend_frames(case.uniform_frames, free + 400)

"""RESYNC during traffic: frames in flight dropped, counter restarts at 0."""

SEED = 2313


def build(case):
    case.fcmd_phase = 3
    case.add_frames(case.uniform_frames(250))
    case.random_bank(0)

    case.fcmd(case.frame_cycle(60) + 2, "RESYNC")
    case.fcmd(case.frame_cycle(61) + 6, "RESYNC")
    case.fcmd(case.frame_cycle(150) + 4, "RESYNC")
    free = case.i2c_read(case.frame_cycle(160), 0x0011, 2)
    case.extend_frames(case.uniform_frames, free + 200)

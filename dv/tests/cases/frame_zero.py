"""FRAME_ZERO during traffic: the counter restarts and no frame is lost."""

SEED = 2414


def build(case):
    case.fcmd_phase = 6
    case.add_frames(case.uniform_frames(250))
    case.random_bank(0)

    for frame, offset in ((50, 0), (100, 3), (101, 6), (200, 5)):
        case.fcmd(case.frame_cycle(frame) + offset, "FRAME_ZERO")

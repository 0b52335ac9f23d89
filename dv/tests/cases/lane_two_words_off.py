"""One lane slips two words behind the others: flagged and zeroed, and the phase never moves."""

SEED = 1707
BUILDS = ("large",)


def build(case):
    case.add_frames(case.uniform_frames(200))
    case.random_bank(0)

    # 64 bits later repeats two words of the stream, so lane 2 stays at its
    # offset, fails whole frames and relocks two words behind
    case.lane_delay(case.frame_cycle(40) + 3, 2, 64)
    free = case.i2c_read(case.frame_cycle(120), 0x0012, 4)
    free = case.i2c_read(free, 0x0028, 3)
    case.extend_frames(case.uniform_frames, free + 200)

"""Lanes skewed across a raw-word boundary by 1, 2 and 31 bits, before and after a fast RESET."""

SEED = 1606
BUILDS = ("large",)


def build(case):
    case.add_frames(case.uniform_frames(300))
    case.random_bank(0)

    # Lane 0 is a word early against lanes 1 (1 bit) and 2 (31 bits)
    case.delays = [0, 1, 31]
    free = case.i2c_read(200, 0x0015, 1)

    # Lane 0 two bits late against lane 1, lane 2 one bit late
    reset = case.fcmd(free + 100, "RESET")
    for lane, bits in enumerate([2, 0, 1]):
        case.lane_delay(reset + 8, lane, bits)
    free = case.i2c_read(reset + 400, 0x0015, 1)
    case.extend_frames(case.uniform_frames, free + 200)

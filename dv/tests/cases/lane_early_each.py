"""Each lane in turn one word early, then two lanes early at once, with a fast RESET between."""

SEED = 1612
BUILDS = ("large",)

LANE_DESKEW = 0x0015

# Delay 0 finishes a frame one raw word before any delay from 1 to 31
EARLY_SETS = (
    [5, 31, 0],
    [20, 0, 3],
    [0, 9, 30],
    [0, 17, 0],
)


def build(case):
    case.add_frames(case.uniform_frames(400))
    case.random_bank(0)

    case.delays = list(EARLY_SETS[0])
    free = case.i2c_read(200, LANE_DESKEW, 1)

    # New delays while the frame path is held, so that every lane relocks
    for delays in EARLY_SETS[1:]:
        reset = case.fcmd(free + 100, "RESET")
        for lane, bits in enumerate(delays):
            case.lane_delay(reset + 8, lane, bits)
        free = case.i2c_read(reset + 400, LANE_DESKEW, 1)

    case.extend_frames(case.uniform_frames, free + 200)

"""Nonzero reserved bits in every lane word, through hunting, lock and a fast RESET."""

SEED = 2626

STICKY = 0x0012
LANE_LOCK = 0x0014

# Every bit of the field is set in some word. No value is a header pattern,
# so the lane cannot lock on the reserved field four bits away.
RESERVED = (0xF, 0x9, 0x6, 0xC, 0x3, 0xE, 0x7, 0xB)


def build(case):
    lanes = case.build.lanes
    case.reserved = RESERVED
    case.delays = [13] * lanes
    case.add_frames(case.uniform_frames(300))
    case.random_bank(0)

    # Hunt at a new offset in traffic, then from offset 0 after a fast RESET
    case.lane_delay(case.frame_cycle(60) + 3, 0, 22)
    reset = case.fcmd(case.frame_cycle(140), "RESET")
    for lane in range(lanes):
        case.lane_delay(reset + 8, lane, 27 - lane)
    free = case.i2c_read(reset + 200, STICKY, 3)
    case.extend_frames(case.uniform_frames, free + 200)

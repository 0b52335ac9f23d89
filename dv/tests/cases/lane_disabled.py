"""A disabled lane: zeroed silently, with clean flags and counters even when it loses lock."""

SEED = 1909


def build(case):
    case.i2c_timing = (32, 17, 0, -3)
    case.add_frames(case.uniform_frames(200))
    case.random_bank(0)

    if case.build.lanes > 1:
        # Lane 1 disabled from the first cycle, status cleared once the write
        # is in, then lane 1 knocked out of lock
        case.enables[1] = 0
        free = case.i2c_queue(0, 4)
        free = case.i2c_write(free, 0x0010, 0x02)
        free = case.i2c_write(free, 0x0012, 0x1F)
        case.lane_delay(free + 100, 1, 9)
        start = free + 600
        lane = 1
    else:
        # The only lane disabled in traffic, so every frame carries zeros
        start = case.lane_enable(case.frame_cycle(30), 0x0)
        lane = 0

    free = case.i2c_read(start, 0x0012, 1)
    free = case.i2c_read(free, 0x0020 + 4 * lane, 3)
    case.extend_frames(case.uniform_frames, free + 200)

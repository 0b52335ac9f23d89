"""A lane that loses lock over 300 times: LANE_LOSSES stops at 255 and clears to 0."""

SEED = 2424

CONTROL = 0x0010
LANE_BASE = 0x0020
LANE_STRIDE = 4
CLEAR_COUNTERS = 0x02

# Every delay from 1 to 31 ends a frame in the same raw word, so the lane
# relocks at the same phase after each change and no re-phase follows. One bit
# less delay moves the lane's offset up by one, which costs a single slip.
STEADY_DELAY = 16
CHANGES = 320
CHANGE_CYCLES = 48


def build(case):
    lanes = case.build.lanes
    lane = lanes - 1
    counters = LANE_BASE + LANE_STRIDE * lane
    case.delays = [STEADY_DELAY] * lanes
    case.delays[lane] = 1
    case.random_bank(0, frames=case.uniform_frames(16))

    start = 300
    for change in range(CHANGES):
        case.lane_delay(start + CHANGE_CYCLES * change, lane, 31 - change % 31)
    end = start + CHANGE_CYCLES * CHANGES

    # Errors, snapshot and losses while counting, then saturated, then cleared
    case.i2c_read(start + CHANGE_CYCLES * 100, counters, 3)
    free = case.i2c_read(end + 200, counters, 3)
    free = case.i2c_write(free, CONTROL, CLEAR_COUNTERS)
    free = case.i2c_read(free, counters, 3)
    case.extend_frames(case.uniform_frames, free + 200)

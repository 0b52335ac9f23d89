"""The latest lane is disabled in traffic and the latency returns to 40 from the others."""

SEED = 2111
BUILDS = ("large",)


def build(case):
    case.delays = [0, 0, 5]
    case.add_frames(case.uniform_frames(100))
    case.random_bank(0)

    free = case.lane_enable(200, 0x3)
    free = case.i2c_read(free, 0x0012, 4)

    # Enable the late lane again with a write that commits in the cycle before
    # its word 0, so the marker it makes in the next cycle counts. A one-byte
    # write on an idle bus commits 1738 cycles after it starts, and phase 0
    # falls on cycles 4 modulo 8 after the first re-phase.
    start = free + 200
    start += (2 - start) % 8
    free = case.lane_enable(start, 0x7)
    free = case.i2c_read(free, 0x0015, 1)
    case.extend_frames(case.uniform_frames, free + 200)

"""Data bits that change 4 cycles (62.5 ns) before SCL rises."""

SEED = 3606

CONTROL = 0x0010
STATUS = 0x0011
BANK1 = 0x2000


def build(case):
    build = case.build

    # A change 60 ns before the rise is first sampled at the same clock edge
    # as this one, so the block cannot tell them apart
    case.i2c_timing = (32, 17, 28, 0)
    case.add_frames(case.uniform_frames(200))
    case.random_bank(0)
    case.random_bank(1)
    item = build.dense_base + 9

    free = case.write_transfer(200, BANK1 + item, 0x2A, 0x15).end
    free = case.read_transfer(free, BANK1 + item, 2).end
    free = case.read_transfer(free, 0x0000, 4).end
    free = case.write_transfer(free, CONTROL, 0x01).end
    free = case.read_transfer(free, STATUS).end
    case.extend_frames(case.uniform_frames, free + 300)

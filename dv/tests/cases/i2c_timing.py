"""Zero data hold with SCL three cycles late at the block, and START and STOP at their minimum times."""

SEED = 3505

CONTROL = 0x0010
STATUS = 0x0011
BANK1 = 0x2000


def build(case):
    build = case.build
    case.i2c_timing = (32, 17, 0, -3)
    case.add_frames(case.uniform_frames(200))
    case.random_bank(0)
    case.random_bank(1)
    items = [build.conv_base + 2, build.conv_base + 3, build.conv_base + 4]

    # SDA changes in the cycle SCL falls, so the block sees it three cycles
    # before its own SCL falls
    free = case.write_transfer(200, BANK1 + items[0], 0x2A, 0x15, 0x3F).end
    free = case.read_transfer(free, BANK1 + items[0], 3).end
    free = case.read_transfer(free, 0x0000, 4).end
    free = case.write_transfer(free, CONTROL, 0x01).end
    free = case.read_transfer(free, STATUS).end
    case.extend_frames(case.uniform_frames, free + 300)

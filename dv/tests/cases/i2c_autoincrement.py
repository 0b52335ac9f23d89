"""Register address increment across window ends, register boundaries and the wrap at 0xFFFF."""

SEED = 3303

BANK_BASE = (0x1000, 0x2000)
WINDOW = 0x1000


def build(case):
    build = case.build
    case.i2c_timing = (32, 17, 0, -1)
    case.add_frames(case.uniform_frames(200))
    case.random_bank(0)
    case.random_bank(1)
    last_items = BANK_BASE[1] + build.items - 2
    conv_shift = case.items.get((1, build.conv_shift_item), 0)
    dense_shift = case.items.get((1, build.dense_shift_item), 0) ^ 1
    all_lanes = (1 << build.lanes) - 1

    # Across the window ends
    free = case.write_transfer(300, BANK_BASE[0] + WINDOW - 2, 0x3A, 0x3B, 0x05, 0x06).end
    free = case.write_transfer(free, last_items, conv_shift, dense_shift, 0x3C, 0x3D).end
    free = case.read_transfer(free, BANK_BASE[0] + WINDOW - 2, 4).end
    free = case.read_transfer(free, last_items, 4).end

    # Into and out of the active bank
    free = case.read_transfer(free, BANK_BASE[0] + build.items - 1, 2).end
    free = case.write_transfer(free, BANK_BASE[0] - 1, 0x12, 0x13, refused=1).end

    # Across the control registers
    free = case.read_transfer(free, 0x0000, 0x16).end
    free = case.write_transfer(free, 0x000E, 0xFF, 0xFF, 0x00, 0xFF, 0x1F, all_lanes).end
    free = case.read_transfer(free, 0x0010, 6).end

    # Across the counters
    free = case.read_transfer(free, 0x0020, 0x14).end

    # Wrap from 0xFFFF to ID
    free = case.write_transfer(free, 0xFFFE, 0x55, 0x66, 0x77).end
    free = case.read_transfer(free, 0xFFFE, 4).end

    # Frames on the written bank
    free = case.write_transfer(free, 0x0010, 0x01).end
    case.extend_frames(case.uniform_frames, free + 400)

"""rst_ni pulled low in traffic, then a lane word, an I2C write and a command in its first cycle."""

SEED = 2616


def build(case):
    build = case.build
    case.add_frames(case.uniform_frames(150))
    case.random_bank(0)

    # State that the reset must clear: a swapped bank, an invalid command word
    # counted and flagged
    free = case.i2c_write(200, 0x0010, 0x01)
    case.fcmd(free + 50, 0x00)
    free = case.i2c_read(free + 100, 0x0030, 2)

    # Reset for ten cycles, then write bank 1 at once, which is idle again
    start = free + 200
    released = start + 10
    case.reset(start, 10)
    free = case.i2c_write(released, 0x2000 + build.conv_base, 0x1F, 0x21)
    case.fcmd(released, "RESYNC")

    free = case.i2c_read(free, 0x0011, 2)
    free = case.i2c_read(free, 0x2000 + build.conv_base, 2)
    case.fcmd(free, "FRAME_ZERO")
    case.extend_frames(case.uniform_frames, free + 200)

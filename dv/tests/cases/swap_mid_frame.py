"""Bank swaps requested over I2C in the middle of frames, with refused and accepted item writes."""

SEED = 1505


def build(case):
    build = case.build
    case.i2c_timing = (32, 17, 0, 2)
    case.add_frames(case.uniform_frames(200))
    case.random_bank(0)
    case.random_bank(1)
    item = build.dense_base + 5

    # Swap to bank 1, then write both banks: bank 1 is active and refuses,
    # bank 0 is idle and takes the new dense weight
    free = case.i2c_write(300, 0x0010, 0x01)
    free = case.i2c_write(free, 0x2000 + item, 0x15)
    free = case.i2c_write(free, 0x1000 + item, 0x2B)
    free = case.i2c_read(free, 0x1000 + item, 1)

    # Swap back, so frames use the written weight, then check and clear the refusal
    free = case.i2c_write(free + 37, 0x0010, 0x01)
    free = case.i2c_read(free, 0x0011, 2)
    free = case.i2c_write(free, 0x0012, 0x01)
    free = case.i2c_read(free, 0x0012, 1)

    # A third swap, requested a few cycles into another frame
    free = case.i2c_write(free + 3, 0x0010, 0x01)
    case.extend_frames(case.uniform_frames, free + 200)

"""Fast RESET during traffic, a RESET inside a RESET, and accesses right after each."""

SEED = 2515


def build(case):
    case.fcmd_phase = 5
    case.add_frames(case.uniform_frames(200))
    case.random_bank(0)
    case.random_bank(1)

    # Swap first, so the kept active bank shows after the reset
    free = case.i2c_write(200, 0x0010, 0x01)

    # A lane word, an I2C read and a command in the first cycle after the reset
    reset = case.fcmd(free + 100, "RESET")
    released = reset + 20
    case.i2c_read(released, 0x0011, 1)
    case.fcmd(released, "FRAME_ZERO")

    # RESET again while the first is still held
    reset = case.fcmd(released + 600, "RESET")
    case.fcmd(reset + 1, "RESET")
    free = case.i2c_read(reset + 40, 0x0012, 1)
    case.extend_frames(case.uniform_frames, free + 200)

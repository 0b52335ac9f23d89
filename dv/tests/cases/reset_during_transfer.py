"""rst_ni ending in the middle of bus traffic: with SDA low while SCL is high, which starts a transfer, and otherwise."""

BUILDS = ("small",)
SEED = 6820

TARGET = 0x2A
STATUS = 0x0011
SWAP_WRITE = (TARGET << 1, 0x00, 0x10, 0x01)
RESET_LENGTH = 4

# SCL high long enough for the released target to see the START within it
TIMING = (40, 60, 0, 0)


def byte(value, pulled=False):
    return f"{value:02x}" + ("+" if pulled else "")


def release_in(case, base, bit, offset, first_byte):
    """Raw transfer from base, followed by a swap write, with rst_ni released offset cycles after SCL
    falls at the pin for bit (0 is the first bit after the START)."""
    tokens = [first_byte] + [byte(value) for value in SWAP_WRITE]
    free = case.i2c_raw(base, *tokens)
    release = case.bus_clock(base, bit) + offset
    case.reset(release - RESET_LENGTH, RESET_LENGTH)
    return case.i2c_read(free, STATUS)


def build(case):
    low, high = TIMING[:2]
    case.i2c_timing = TIMING
    case.add_frames(case.uniform_frames(60))
    case.random_bank(0)
    case.random_bank(1)

    # SDA pulled low in the ninth bit while SCL is high: a START, so the
    # swap write that follows is taken
    free = release_in(case, 300, 8, low + 10, byte(0x00, True))

    # SDA high while SCL is high: no START, and the bytes are ignored until the STOP
    free = release_in(case, free + 100, 3, low + 10, byte(0xFF))

    # SDA low while SCL is low: no START either
    free = release_in(case, free + 100, 3, 10, byte(0x00))
    case.extend_frames(case.uniform_frames, free + 400)

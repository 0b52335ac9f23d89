"""Transfers to other targets and to the general call address, acknowledged by a bystander, that the block must ignore."""

BUILDS = ("small",)
SEED = 6712

TARGET = 0x2A
STATUS = 0x0011
CONTROL = (0x00, 0x10)
SWAP = 0x01


def byte(value, pulled=True):
    return f"{value:02x}" + ("+" if pulled else "")


def address(target, read=False):
    return (target << 1) | int(read)


def build(case):
    case.i2c_timing = (32, 17, 0, -1)
    case.add_frames(case.uniform_frames(100))
    case.random_bank(0)
    case.random_bank(1)
    swap_write = [byte(value) for value in CONTROL + (SWAP,)]

    # Another target's write of a swap, and one whose data holds our address
    free = case.i2c_raw(300, byte(address(0x2B)), *swap_write)
    free = case.i2c_raw(free, byte(address(0x2B)), byte(address(TARGET)), *swap_write)

    # General call, with a reset command byte and then a swap
    free = case.i2c_raw(free, byte(0x00), byte(0x06), byte(address(TARGET)), *swap_write)

    # Another target's read, its data holding our address with a write bit
    free = case.i2c_raw(free, byte(address(0x2B, True)), byte(address(TARGET)), byte(0x00), byte(0x10),
                        byte(SWAP, False))
    free = case.i2c_read(free, STATUS)

    # Every address one bit away from ours
    for bit in range(7):
        free = case.i2c_raw(free, byte(address(TARGET ^ (1 << bit))), *swap_write)
    free = case.i2c_read(free, STATUS)

    # A repeated START to us after another target's byte is answered
    free = case.i2c_raw(free, byte(address(0x2B)), byte(0x12), "S", byte(address(TARGET), False),
                        *(byte(value, False) for value in CONTROL + (SWAP,)))
    free = case.i2c_read(free, STATUS)

    # A repeated START to another target after ours, with its bytes ignored
    free = case.i2c_raw(free, byte(address(TARGET), False), byte(0x00, False), "S", byte(address(0x55)),
                        *swap_write)
    free = case.i2c_read(free, STATUS)
    case.extend_frames(case.uniform_frames, free + 400)

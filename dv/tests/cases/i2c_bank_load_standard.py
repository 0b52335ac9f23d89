"""The whole idle bank written in standard mode, a sample read back, then used by frames."""

SEED = 4717
BUILDS = ("small",)

CONTROL = 0x0010
STATUS = 0x0011
BANK1 = 0x2000
STANDARD_MODE = (301, 256, 0, 0)


def build(case):
    build = case.build
    case.i2c_timing = STANDARD_MODE
    case.random_bank(0, frames=case.uniform_frames(16))
    case.random_bank(1, frames=case.uniform_frames(16))
    values = [case.items.pop((1, item), 0) for item in range(build.items)]

    # One item of each kind
    free = case.write_transfer(200, BANK1, *values).end
    for item in (0, build.conv_base, build.dense_base + 17, build.conv_shift_item):
        free = case.read_transfer(free, BANK1 + item, 2).end

    free = case.write_transfer(free, CONTROL, 0x01).end
    free = case.read_transfer(free, STATUS).end
    case.extend_frames(case.uniform_frames, free + 400)

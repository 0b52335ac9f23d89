"""Every item of the idle bank written and read back over Fast-mode Plus, then used by frames."""

SEED = 4616

CONTROL = 0x0010
STATUS = 0x0011
BANK1 = 0x2000


def build(case):
    build = case.build
    case.random_bank(0, frames=case.uniform_frames(16))

    # Bank 1 over the bus only
    case.random_bank(1, frames=case.uniform_frames(16))
    values = [case.items.pop((1, item), 0) for item in range(build.items)]

    free = case.write_transfer(200, BANK1, *values).end
    free = case.read_transfer(free, BANK1, build.items).end
    free = case.write_transfer(free, CONTROL, 0x01).end
    free = case.read_transfer(free, STATUS).end
    case.extend_frames(case.uniform_frames, free + 400)

"""A whole bank written over the bus, read back and then used by frames."""

SEED = 5115
BUILDS = ("small",)

CONTROL = 0x0010
STATUS = 0x0011
BANK1 = 0x2000


def build(case):
    shape = case.shape
    samples = case.shower_latents(80)

    # Bank 1 is drawn like a preload but goes over the bus, with the index
    # items' high bits set, which are not stored
    case.random_trees(1, samples, trigger_fraction=0.5)
    values = case.banks[1].items()
    case.banks[1].values = [0] * shape.items
    for item in range(shape.items):
        if shape.item_bits(item) < 8:
            values[item] |= int(case.random.integers(0, 16)) << 4

    # Bank 0 frames run during the load, which bank 1 does not refuse
    case.random_trees(0, samples)
    free = case.write_transfer(8, CONTROL, 0x01).end
    load = case.write_transfer(free, BANK1, *values)
    case.send_frames(free + 100, samples[:40], bank=0)
    free = case.read_transfer(load.end, BANK1, shape.items).end
    free = case.read_transfer(free, STATUS).end
    case.send_frames(free, samples, bank=1, counter=1000)

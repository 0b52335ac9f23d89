"""Random traffic: gaps, errors of every kind, both banks, bank writes and register reads."""

SEED = 5116

CONTROL = 0x0010
STATUS = 0x0011
STICKY = 0x0012
FRAMES = 0x0020
ERROR_FRAMES = 0x0030
BANK_BASE = (0x1000, 0x2000)


def build(case):
    shape = case.shape
    random = case.random
    samples = case.shower_latents(150)
    case.random_trees(0, samples, trigger_fraction=0.4)
    case.random_trees(1, samples, trigger_fraction=0.4, index_limit=16)
    latents = case.shower_latents(1500) + case.uniform_latents(300)
    random.shuffle(latents)
    latents = iter(latents)

    # Frames with a random gap, bank and fault
    cycle = 4
    for index in range(1600):
        words = case.frame_words(next(latents), int(random.integers(0, 2)), int(random.random() < 0.1), index)
        fault = random.choice(["none"] * 14 + ["sync", "crc", "valid", "sof", "stray"])
        if fault == "sync":
            words[0] ^= 1 << int(random.integers(shape.link_width - 4, shape.link_width))
        elif fault == "crc":
            words[int(random.integers(0, 8))] ^= 1 << int(random.integers(0, shape.link_width))
        if fault == "valid":
            cut = int(random.integers(1, 8))
            cycle = case.send(cycle, words[:cut]) + 1
        elif fault == "sof":
            cycle = case.send(cycle, words[:int(random.integers(1, 8))])
        else:
            cycle = case.send(cycle, words)
        if fault == "stray":
            for _ in range(int(random.integers(1, 4))):
                case.drive(cycle, int(random.integers(0, 1 << shape.link_width)), sof=int(random.integers(0, 2)),
                           valid=int(random.random() < 0.7))
                cycle += 1
        cycle += int(random.choice([0] * 6 + [1, 2, 5, 9]))

    # Register traffic alongside: writes to either bank, refused or taken,
    # the enable toggled, reads of status and counters
    free = case.write_transfer(20, CONTROL, 0x01).end
    while free < cycle - 2000:
        choice = random.choice(["bank", "bank", "control", "read"])
        if choice == "bank":
            bank = int(random.integers(0, 2))
            item = int(random.integers(0, shape.items))
            free = case.write_transfer(free, BANK_BASE[bank] + item, int(random.integers(0, 256))).end
        elif choice == "control":
            free = case.write_transfer(free, CONTROL, int(random.integers(0, 2))).end
        else:
            address, count = [(STATUS, 1), (STICKY, 1), (FRAMES, 4), (ERROR_FRAMES, 2)][int(random.integers(0, 4))]
            free = case.read_transfer(free, address, count).end

"""A random flip every 200 cycles into a copy of every protected group, in random traffic with link errors, bank writes and rst_ni."""

SEED = 6211
BUILDS = ("large", "small")

CONTROL = 0x0010
STATUS = 0x0011
STICKY = 0x0012
FRAMES = 0x0020
ERROR_FRAMES = 0x0030
UPSETS = 0x0034
BANK_BASE = (0x1000, 0x2000)
TRIGGER_ENABLE = 0x01

FRAMES_SENT = 3400
RESETS = (12500, 23000)
RESET_CYCLES = 5


def build(case):
    shape = case.shape
    random = case.random
    samples = case.shower_latents(150)
    case.random_trees(0, samples, trigger_fraction=0.4)
    case.random_trees(1, samples, trigger_fraction=0.4)
    latents = case.shower_latents(2600) + case.uniform_latents(FRAMES_SENT - 2600)
    random.shuffle(latents)

    # Frames with a random gap, bank and fault, none sent across a reset
    cycle = 4
    resets = list(RESETS)
    for index, features in enumerate(latents):
        if resets and cycle + 16 >= resets[0]:
            case.reset(resets[0], RESET_CYCLES)
            cycle = resets.pop(0) + RESET_CYCLES + 2
        words = case.frame_words(features, int(random.integers(0, 2)), int(random.random() < 0.1), index)
        fault = random.choice(["none"] * 16 + ["sync", "crc", "valid", "sof", "stray"])
        if fault == "sync":
            words[0] ^= 1 << int(random.integers(shape.link_width - 4, shape.link_width))
        elif fault == "crc":
            words[int(random.integers(0, 8))] ^= 1 << int(random.integers(0, shape.link_width))
        if fault == "valid":
            cycle = case.send(cycle, words[:int(random.integers(1, 8))]) + 1
        elif fault == "sof":
            cycle = case.send(cycle, words[:int(random.integers(1, 8))])
        else:
            cycle = case.send(cycle, words)
        if fault == "stray":
            case.drive(cycle, int(random.integers(0, 1 << shape.link_width)), sof=0, valid=1)
            cycle += 1
        cycle += int(random.choice([0] * 6 + [1, 2, 5, 9]))

    # Register traffic between the resets: the enable set after each one,
    # bank writes taken or refused, other reads, and UPSETS read last
    starts = [20] + [reset + RESET_CYCLES + 2 for reset in RESETS]
    ends = list(RESETS) + [cycle - 300]
    for start, end in zip(starts, ends):
        free = case.write_transfer(start, CONTROL, TRIGGER_ENABLE).end
        while free + 8600 < end:
            bank = int(random.integers(0, 2))
            item = int(random.integers(0, shape.items))
            free = case.write_transfer(free, BANK_BASE[bank] + item, int(random.integers(0, 256))).end
            address, count = [(STATUS, 1), (STICKY, 1), (FRAMES, 4), (ERROR_FRAMES, 2)][int(random.integers(0, 4))]
            free = case.read_transfer(free, address, count).end
        if case.read_transfer(free, UPSETS, 2).end >= end:
            case.error(f"the UPSETS read from cycle {free} runs into cycle {end}")

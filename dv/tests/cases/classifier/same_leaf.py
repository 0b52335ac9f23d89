"""Every tree reaches the same leaf, for each of the eight leaves."""

SEED = 5105
BUILDS = ("small",)

CONTROL = 0x0010


def build(case):
    shape = case.shape

    # The root tests feature 0, the second level feature 1 and the leaves'
    # parents feature 2, all against 0, so the signs of three features pick
    # the leaf of every tree. Bank 1 uses features 5 to 7 the same way.
    for bank, first in ((0, 0), (1, shape.features - 3)):
        indices = [first, first + 1, first + 1, first + 2, first + 2, first + 2, first + 2]
        for tree in range(shape.trees):
            case.set_tree(bank, tree, indices, [0] * 7, case.random.integers(-128, 128, 8))
        case.banks[bank].set_bias(0)
        case.banks[bank].set_threshold(int(case.random.integers(-200, 200)))

    frames = []
    banks = []
    for bank, first in ((0, 0), (1, shape.features - 3)):
        for leaf in list(range(8)) * 2:
            latents = case.random.integers(-128, 128, shape.features)
            for level in range(3):
                right = (leaf >> (2 - level)) & 1
                latents[first + level] = case.random.integers(1, 128) if right else -case.random.integers(0, 129)
            frames.append(latents)
            banks.append(bank)

    cycle = case.write_transfer(8, CONTROL, 0x01).end
    case.send_frames(cycle, frames, bank=banks)

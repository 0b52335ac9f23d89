"""Node thresholds at -128 and 127 against features at both ends of their range."""

SEED = 5104
BUILDS = ("small",)

CONTROL = 0x0010


def build(case):
    shape = case.shape
    ends = (-128, -127, -1, 0, 1, 126, 127)

    # Bank 0 has only extreme thresholds, bank 1 a mix with zeros
    for tree in range(shape.trees):
        indices = case.random.integers(0, shape.features, 7)
        case.set_tree(0, tree, indices, case.random.choice([-128, 127], 7), case.random.integers(-128, 128, 8))
        indices = case.random.integers(0, shape.features, 7)
        case.set_tree(1, tree, indices, case.random.choice([-128, 127, 0], 7), case.random.integers(-128, 128, 8))
    case.banks[0].set_threshold(-100)
    case.banks[1].set_threshold(100)

    frames = [[-128] * shape.features, [127] * shape.features]
    frames += [case.random.choice(ends, shape.features) for _ in range(40)]

    cycle = case.write_transfer(8, CONTROL, 0x01).end
    cycle = case.send_frames(cycle, frames, bank=0)
    case.send_frames(cycle, frames, bank=1, counter=len(frames))

"""Back-to-back frames whose latents all change from one frame to the next, with every level of every tree testing the features of the earliest words, which the next frame replaces while the frame is still on its lower levels."""

SEED = 5141

CONTROL = 0x0010
FRAMES = 0x0020


def lower_decisions(case, bank, latents):
    """(level, decision) of the nodes below the root on every tree's path."""
    nodes = case.path_nodes(bank, latents)
    return {(position % 3, feature > threshold) for position, (_, threshold, feature) in enumerate(nodes)
            if position % 3 > 0}


def build(case):
    shape = case.shape

    # Every node tests feature 0 or 1, carried by word 1 in the large build
    # and by word 2 in the small one, against a threshold near 0
    for bank in (0, 1):
        for tree in range(shape.trees):
            indices = case.random.integers(0, 2, 7)
            thresholds = case.random.integers(-3, 4, 7)
            case.set_tree(bank, tree, indices, thresholds, case.random.integers(-128, 128, 8))
        case.banks[bank].set_bias(int(case.random.integers(-200, 200)))
        case.banks[bank].set_threshold(0)

    # Frames alternate between all features low and all features high, then
    # random signs, so that each frame's decisions differ from the one before
    frames = []
    for index in range(60):
        if index < 20:
            value = -5 if index % 2 == 0 else 5
            frames.append([value] * shape.features)
        else:
            frames.append(list(case.random.choice([-20, -2, 2, 20], shape.features)))

    taken = set()
    for latents in frames:
        taken |= lower_decisions(case, 0, latents)
    if len(taken) < 4:
        case.error("the frames do not take both branches at levels 1 and 2")

    cycle = case.write_transfer(8, CONTROL, 0x01).end
    cycle = case.send_frames(cycle, frames, bank=0)
    cycle = case.send_frames(cycle, frames, bank=[0, 1] * 30, counter=60)
    case.read_transfer(cycle + 40, FRAMES, 4)

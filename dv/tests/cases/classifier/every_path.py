"""Every tree reaches each of its eight leaves in both banks, in back-to-back frames that switch banks."""

SEED = 5143

CONTROL = 0x0010


def leaves_reached(case, bank, latents):
    """Leaf number of every tree for the latents."""
    nodes = case.path_nodes(bank, latents)
    leaves = []
    for tree in range(case.shape.trees):
        leaf = 0
        for index, threshold, feature in nodes[3 * tree:3 * tree + 3]:
            leaf = 2 * leaf + int(feature > threshold)
        leaves.append(leaf)
    return leaves


def build(case):
    shape = case.shape

    # Node n of tree t tests feature (t + n) mod FEATURES against 0, so that
    # the signs of three features pick the leaf
    for bank in (0, 1):
        for tree in range(shape.trees):
            indices = [(tree + node + 3 * bank) % shape.features for node in range(7)]
            case.set_tree(bank, tree, indices, [0] * 7, case.random.integers(-128, 128, 8))
        case.banks[bank].set_bias(int(case.random.integers(-300, 300)))
        case.banks[bank].set_threshold(int(case.random.integers(-100, 100)))

    frames = [list(case.random.choice([-9, -1, 1, 9], shape.features)) for _ in range(240)]
    banks = [(index // 3) % 2 for index in range(len(frames))]

    for bank in (0, 1):
        reached = [set() for _ in range(shape.trees)]
        for latents, frame_bank in zip(frames, banks):
            if frame_bank == bank:
                for tree, leaf in enumerate(leaves_reached(case, bank, latents)):
                    reached[tree].add(leaf)
        missing = [tree for tree in range(shape.trees) if len(reached[tree]) < 8]
        if missing:
            case.error(f"bank {bank}: trees {missing} do not reach every leaf")

    cycle = case.write_transfer(8, CONTROL, 0x01).end
    case.send_frames(cycle, frames, bank=banks)

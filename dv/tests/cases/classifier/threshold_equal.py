"""Features equal to their node thresholds, which go left, and one step either side."""

SEED = 5103
BUILDS = ("small",)

CONTROL = 0x0010


def build(case):
    shape = case.shape
    base = case.uniform_latents(shape.trees)

    # Tree t has every threshold equal to a feature of frame t, so frame t goes
    # left at every node of it
    for bank in (0, 1):
        for tree in range(shape.trees):
            indices = case.random.integers(0, shape.features, 7)
            thresholds = [int(base[tree][index]) for index in indices]
            case.set_tree(bank, tree, indices, thresholds, case.random.integers(-128, 128, 8))
        case.banks[bank].set_bias(int(case.random.integers(-300, 300)))
        case.banks[bank].set_threshold(0)

    # Each frame as drawn, and with one feature moved by one either way
    frames = []
    for latents in base:
        frames.append(latents)
        for step in (1, -1):
            moved = latents.copy()
            index = int(case.random.integers(0, shape.features))
            moved[index] = max(-128, min(127, int(moved[index]) + step))
            frames.append(moved)

    equal = sum(feature == threshold for latents in frames for _, threshold, feature in case.path_nodes(0, latents))
    if equal < 3 * shape.trees:
        case.error(f"only {equal} path nodes with a feature equal to its threshold")

    cycle = case.write_transfer(8, CONTROL, 0x01).end
    cycle = case.send_frames(cycle, frames, bank=0, counter=0x100)
    case.send_frames(cycle, frames, bank=1, counter=0x200)

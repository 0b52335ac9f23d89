"""Indices 8 to 15 at the nodes below the root in the small build select 0, while feature 1 is not 0."""

SEED = 5147
BUILDS = ("small",)

CONTROL = 0x0010


def build(case):
    shape = case.shape

    # Roots test feature 1; below them every node has an index past the last
    # feature, which must read 0 and not feature index mod 8
    for bank in (0, 1):
        for tree in range(shape.trees):
            indices = [1] + [int(case.random.integers(shape.features, 16)) for _ in range(6)]
            indices[1 + tree % 6] = 9
            thresholds = [0] + list(case.random.choice([-1, 0], 6))
            case.set_tree(bank, tree, indices, thresholds, case.random.integers(-128, 128, 8))
        case.banks[bank].set_threshold(0)

    frames = []
    for index in range(40):
        latents = list(case.random.integers(-100, 100, shape.features))
        latents[1] = [-7, 7, -120, 120][index % 4]
        frames.append(latents)

    past = sum(index >= shape.features for latents in frames for index, _, _ in case.path_nodes(0, latents))
    if past < len(frames) * shape.trees * 2:
        case.error(f"only {past} path nodes below the root with an index past the last feature")

    cycle = case.write_transfer(8, CONTROL, 0x01).end
    cycle = case.send_frames(cycle, frames, bank=0)
    case.send_frames(cycle, frames, bank=1, counter=40)

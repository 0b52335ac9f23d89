"""Bias at 32767 and -32768 with every leaf at 127 or -128, the widest raw sums, and mixed signs in every adder group."""

SEED = 5123

CONTROL = 0x0010


def build(case):
    shape = case.shape
    features = shape.features

    # Tree t tests feature t mod FEATURES at every node against 0, so a
    # positive feature gives leaf 7 (127) and any other leaf 0 (-128)
    for bank in (0, 1):
        for tree in range(shape.trees):
            case.set_tree(bank, tree, [tree % features] * 7, [0] * 7, [-128] + [0] * 6 + [127])
    case.banks[0].set_bias(32767)
    case.banks[0].set_threshold(32767)
    case.banks[1].set_bias(-32768)
    case.banks[1].set_threshold(-32767)

    def frame(signs):
        return [int(case.random.integers(1, 128)) if sign > 0 else -int(case.random.integers(0, 129))
                for sign in signs]

    # All right, all left, each half of the features, one feature in every
    # group of four trees, alternating signs, and random patterns
    patterns = [[1] * features, [-1] * features,
                [1] * (features // 2) + [-1] * (features // 2), [-1] * (features // 2) + [1] * (features // 2),
                [1 if j % 4 == 0 else -1 for j in range(features)], [-1 if j % 4 == 0 else 1 for j in range(features)],
                [1 if j % 2 else -1 for j in range(features)], [-1 if j % 2 else 1 for j in range(features)]]
    patterns += [list(case.random.choice([-1, 1], features)) for _ in range(8)]
    frames = [frame(pattern) for pattern in patterns]

    trees = shape.trees
    sums = {(bank, case.model_raw_score(bank, latents)) for bank in (0, 1) for latents in frames}
    for wanted in ((0, 32767 + 127 * trees), (0, 32767 - 128 * trees), (1, -32768 + 127 * trees),
                   (1, -32768 - 128 * trees)):
        if wanted not in sums:
            case.error(f"no frame of bank {wanted[0]} sums to {wanted[1]}")

    # Each frame on both banks, back to back
    cycle = case.write_transfer(8, CONTROL, 0x01).end
    cycle = case.send_frames(cycle, frames, bank=0)
    cycle = case.send_frames(cycle, frames, bank=1, counter=len(frames))
    case.send_frames(cycle, frames, bank=[0, 1] * (len(frames) // 2), counter=2 * len(frames))

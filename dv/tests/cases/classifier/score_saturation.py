"""Scores past both ends of the 16-bit range, and sums that land exactly on each end."""

SEED = 5106

CONTROL = 0x0010


def build(case):
    shape = case.shape
    trees = shape.trees
    features = shape.features

    # Every node of tree t tests feature t mod FEATURES against 0, so the sign
    # of that feature sends the frame to leaf 0 or leaf 7
    for bank in (0, 1):
        for tree in range(trees):
            case.set_tree(bank, tree, [tree % features] * 7, [0] * 7, [-128] + [0] * 6 + [127])

    # Bank 0: all right sums to 32768. With feature 0 alone negative, trees 0
    # and FEATURES give 126 and 127 instead of 127 each, so the sum is 32767.
    case.banks[0].set_bias(32768 - 127 * trees)
    case.banks[0].set_leaves(0, [126] + [0] * 6 + [127])
    case.banks[0].set_leaves(features, [127] + [0] * 6 + [127])
    case.banks[0].set_threshold(32767)

    # Bank 1 mirrors it: -32769 all left, -32768 with feature 0 alone positive
    case.banks[1].set_bias(-32769 + 128 * trees)
    case.banks[1].set_leaves(0, [-128] + [0] * 6 + [-127])
    case.banks[1].set_leaves(features, [-128] + [0] * 6 + [-128])
    case.banks[1].set_threshold(-32768)

    def frame(signs):
        return [int(case.random.integers(1, 128)) if sign > 0 else -int(case.random.integers(0, 129))
                for sign in signs]

    frames = []
    banks = []
    for bank in (0, 1):
        sign = 1 if bank == 0 else -1
        patterns = [[sign] * features, [-sign] * features, [-sign] + [sign] * (features - 1),
                    [sign] + [-sign] * (features - 1)]
        patterns += [list(case.random.choice([-1, 1], features)) for _ in range(12)]
        frames += [frame(pattern) for pattern in patterns]
        banks += [bank] * len(patterns)

    sums = {(bank, case.model_raw_score(bank, latents)) for bank, latents in zip(banks, frames)}
    for wanted in ((0, 32768), (0, 32767), (1, -32769), (1, -32768)):
        if wanted not in sums:
            case.error(f"no frame of bank {wanted[0]} sums to {wanted[1]}")

    cycle = case.write_transfer(8, CONTROL, 0x01).end
    case.send_frames(cycle, frames, bank=banks)

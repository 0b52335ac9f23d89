"""Scores equal to the decision threshold and one step either side, across zero, a byte boundary and both ends of the range."""

SEED = 5122

CONTROL = 0x0010
BANK_BASE = (0x1000, 0x2000)

# Bias and decision threshold of each bank in turn, and the offsets from
# the bias that the frames reach
SETTINGS = (
    (0, 0, (-2, -1, 0, 1, 2)),
    (0, -1, (-2, -1, 0, 1)),
    (0x0100, 0x00FF, (-2, -1, 0, 1)),
    (0x00FF, 0x0100, (0, 1, 2)),
    (32767 - 127, 32767, (127, 126, 0, -128)),
    (-32768 + 128, -32768, (-128, -127, 0, 127)),
    (32767 - 127, -32768, (127, 0, -128)),
    (-32768 + 128, 32767, (-128, 0, 127)),
    (-1000, -1001, (-1, 0, 1)),
    (1000, 1126, (125, 126, 127)),
)


def build(case):
    shape = case.shape

    # Tree j < 8 tests feature j at every node against 0 and has leaf 7 worth
    # bit j of an 8-bit two's complement offset. The other trees score 0.
    weights = [1, 2, 4, 8, 16, 32, 64, -128]
    for bank in (0, 1):
        for tree in range(shape.trees):
            leaf = weights[tree] if tree < 8 else 0
            case.set_tree(bank, tree, [tree % shape.features] * 7, [0] * 7, [0] * 7 + [leaf])

    def latents(offset):
        values = []
        for feature in range(shape.features):
            if feature < 8 and (offset >> feature) & 1:
                values.append(int(case.random.integers(1, 128)))
            else:
                values.append(-int(case.random.integers(0, 129)))
        return values

    def setting_bytes(bias, threshold):
        return [bias & 0xFF, (bias >> 8) & 0xFF, threshold & 0xFF, (threshold >> 8) & 0xFF]

    # The first two settings are preloaded, the others written over the bus
    # into the bank that the frames left last
    for bank in (0, 1):
        case.banks[bank].set_bias(SETTINGS[bank][0])
        case.banks[bank].set_threshold(SETTINGS[bank][1])
    free = case.write_transfer(8, CONTROL, 0x01).end
    counter = 0
    for index, (bias, threshold, offsets) in enumerate(SETTINGS):
        bank = index % 2
        if index >= 2:
            free = case.write_transfer(free, BANK_BASE[bank] + shape.bias_item, *setting_bytes(bias, threshold)).end
        offsets = [offset for offset in offsets for _ in range(2)]
        frames = [latents(offset & 0xFF) for offset in offsets]
        for frame, offset in zip(frames, offsets):
            if case.model_raw_score(bank, frame) - SETTINGS[bank][0] != offset:
                case.error(f"a frame does not reach offset {offset}")
        free = case.send_frames(free + 20, frames, bank=bank, counter=counter) + 40
        counter += len(frames)

"""Decision thresholds at -32768, -32767, 32766 and 32767 against scores saturated at both ends, which the trigger compare takes before saturation."""

SEED = 5149

CONTROL = 0x0010
BANK_BASE = (0x1000, 0x2000)
LOW, HIGH = -32768, 32767


def build(case):
    shape = case.shape

    # Bank 0 saturates low (every leaf -128, bias -32768), bank 1 high
    for bank, leaf, bias in ((0, -128, LOW), (1, 127, HIGH)):
        for tree in range(shape.trees):
            indices = case.random.integers(0, shape.features, 7)
            case.set_tree(bank, tree, indices, case.random.integers(-128, 128, 7), [leaf] * 8)
        case.banks[bank].set_bias(bias)
    case.banks[0].set_threshold(LOW)
    case.banks[1].set_threshold(HIGH)

    samples = case.shower_latents(12)
    cycle = case.write_transfer(8, CONTROL, 0x01).end
    cycle = case.send_frames(cycle, samples[:4], bank=0)
    cycle = case.send_frames(cycle, samples[:4], bank=1, counter=4)

    # Each bank's threshold is moved one step inward while the other bank is
    # in use, then frames of that bank follow
    counter = 8
    for bank, threshold in ((0, LOW + 1), (1, HIGH - 1), (0, LOW), (1, HIGH)):
        value = threshold & 0xFFFF
        item = shape.threshold_item
        free = case.write_transfer(cycle + 60, BANK_BASE[bank] + item, value & 0xFF, value >> 8).end
        cycle = case.send_frames(free + 20, samples[counter % 12:counter % 12 + 4], bank=bank, counter=counter)
        counter += 4

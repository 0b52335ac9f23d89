"""Feature indices 8 to 15 in the small build, which select 0, and an index written with high bits."""

SEED = 5107
BUILDS = ("small",)

CONTROL = 0x0010
BANK0 = 0x1000
BANK1 = 0x2000


def build(case):
    shape = case.shape
    samples = case.shower_latents(60)

    # Past the last feature at every node of some trees and at random nodes
    # of the others, against thresholds around 0
    for bank in (0, 1):
        case.random_trees(bank, samples)
        for tree in range(shape.trees):
            for node in range(7):
                if tree < 4 or case.random.random() < 0.4:
                    index = int(case.random.integers(shape.features, 16))
                    case.banks[bank].set_node(tree, node, index, int(case.random.choice([-1, 0, 1, -128, 127])))
        case.banks[bank].set_threshold(0)

    past = sum(index >= shape.features for latents in samples for index, _, _ in case.path_nodes(0, latents))
    if past < len(samples) * 4:
        case.error(f"only {past} path nodes with an index past the last feature")

    cycle = case.write_transfer(8, CONTROL, 0x01).end
    cycle = case.send_frames(cycle, samples[:30], bank=0)

    # Bank 1 is idle: index items written with their high bits set read back
    # as stored, and frames then use them
    free = case.write_transfer(cycle + 50, BANK1 + 0, 0xFB, 0x80).end
    free = case.write_transfer(free, BANK1 + 22 * 3 + 12, 0xF9, 0x7F).end
    free = case.read_transfer(free, BANK1 + 0, 2).end
    free = case.read_transfer(free, BANK1 + 22 * 3 + 12, 2).end
    free = case.read_transfer(free, BANK0 + 2, 1).end
    case.send_frames(free, samples[30:], bank=1, counter=30)

"""Item writes into segments with a flipped copy: before the scrub visit, to the flipped item, and in the visit's own cycle."""

SEED = 6219
BUILDS = ("large", "small")

BANK1 = 0x2000
UPSETS = 0x0034
SEGMENTS = 32
SCRUB_START = 2


def visit(segment, cycle):
    """First scrub visit of a segment at or after cycle, after the first release in cycle 0."""
    return cycle + (segment + SCRUB_START - cycle) % SEGMENTS


def commit_cycle(case, earliest, ahead):
    """First commit from earliest whose segment is visited ahead cycles later and has all its items."""
    full = case.shape.items // case.shape.items_per_segment
    commit = earliest
    while (commit + ahead - SCRUB_START) % SEGMENTS >= full:
        commit += 1
    return commit, (commit + ahead - SCRUB_START) % SEGMENTS


def flip(case, cycle, bank, item, copy, bit):
    """A stored bit of one copy; an index item keeps only its low bits."""
    case.flip(cycle, bank, item, copy, bit % case.shape.item_bits(item))


def build(case):
    shape = case.shape
    per_segment = shape.items_per_segment
    samples = case.shower_latents(40)
    case.random_trees(0, samples)
    case.random_trees(1, samples)
    values = iter(int(value) for value in case.random.integers(0, 256, 8))
    checked = []

    # Bank 1 is in use by no frame, so its writes are taken. A flip, then a
    # write to another item of its segment three cycles later, well before
    # the segment's visit
    commit, segment = commit_cycle(case, 3000, 12)
    first = segment * per_segment
    flip(case, commit - 3, 1, first + 1, 0, 1)
    free = case.write_at(commit, BANK1 + first + 2, next(values)).end
    checked += [first + 1, first + 2]

    # A flip and a write to the flipped item
    commit, segment = commit_cycle(case, free + case.commit_delay(0) + 50, 12)
    first = segment * per_segment
    flip(case, commit - 4, 1, first + 3, 2, 7)
    free = case.write_at(commit, BANK1 + first + 3, next(values)).end
    checked += [first + 3]

    # A flip, then a write to another item committed in the cycle that the
    # scrubber visits the segment
    commit, segment = commit_cycle(case, free + case.commit_delay(0) + 50, 0)
    first = segment * per_segment
    flip(case, commit - 5, 1, first, 1, 0)
    free = case.write_at(commit, BANK1 + first + per_segment - 1, next(values)).end
    checked += [first, first + per_segment - 1]

    # Flips in both banks at the same segment, which the scrubber visits in
    # one cycle and counts once
    segment = 4
    flip(case, visit(segment, free + 100) - 6, 0, segment * per_segment + 5, 1, 3)
    flip(case, visit(segment, free + 100) - 6, 1, segment * per_segment + 6, 2, 2)
    checked += [segment * per_segment + 6]

    # The count and the voted items
    free = case.read_transfer(free + 200, UPSETS, 2).end
    for item in checked:
        free = case.read_transfer(free, BANK1 + item).end
    case.send_frames(8, samples * (free // (8 * len(samples)) + 1))

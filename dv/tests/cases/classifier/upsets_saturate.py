"""UPSETS runs into 0xFFFF and stays there, read in the cycle of its 65,535th correction, then CLEAR_UPSETS."""

SEED = 5127
BUILDS = ("small",)

CLEAR = 0x0013
FRAMES = 0x0020
UPSETS = 0x0034
SCRUB_PERIOD = 32
FLIP_AHEAD = 16
FIRST_FLIP = 100
LAST_FLIP = 80_000
COUNTER_MAX = 0xFFFF


def build(case):
    shape = case.shape
    per_segment = shape.items_per_segment
    segments = -(-shape.items // per_segment)

    # One flip per cycle, each FLIP_AHEAD cycles before the scrubber visits
    # its segment (segment i in the cycles 2 + i mod 32 after a release in
    # cycle 0), so that nearly every cycle counts one correction
    corrections = []
    cycle = FIRST_FLIP
    while cycle < LAST_FLIP:
        segment = (cycle + FLIP_AHEAD - 2) % SCRUB_PERIOD
        if segment < segments:
            item = min(shape.items - 1, segment * per_segment + cycle % per_segment)
            case.flip(cycle, int(case.random.integers(0, 2)), item, cycle % 3, int(case.random.integers(0, 4)))
            corrections.append(cycle + FLIP_AHEAD)
        cycle += 1

    # Fetched in the cycle of the 65,535th correction, which returns 0xFFFE,
    # then again once the counter has stopped
    fetch = corrections[COUNTER_MAX - 1]
    case.expect(fetch, "upset")
    case.expect(fetch, "fetch", UPSETS)
    free = case.read_at(fetch, UPSETS, 2).end
    free = case.read_transfer(free, UPSETS, 2).end

    # Cleared while the flips go on, then the count starts again
    free = case.write_transfer(free, CLEAR, 0x02).end
    free = case.read_transfer(free, UPSETS, 2).end
    free = case.read_transfer(max(free, corrections[-1] + 10), UPSETS, 2).end
    case.read_transfer(free, FRAMES, 1)

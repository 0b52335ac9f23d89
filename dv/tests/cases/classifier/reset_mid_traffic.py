"""rst_ni alone in traffic, with a start of frame in each of the first three cycles after release."""

import itertools

SEED = 5110

CONTROL = 0x0010
STATUS = 0x0011
FRAMES = 0x0020
STRAY_WORDS = 0x0032


def build(case):
    samples = case.shower_latents(100)
    case.random_trees(0, samples, trigger_fraction=0.5)
    case.random_trees(1, samples, trigger_fraction=0.5)
    latents = itertools.cycle(case.shower_latents(600))
    counter = iter(range(0x10000))

    def send(cycle, count, bank=0):
        return case.send_frames(cycle, [next(latents) for _ in range(count)], bank=bank, counter=next(counter))

    free = case.write_transfer(8, CONTROL, 0x01).end
    cycle = send(free, 20, bank=1)

    # Reset asserted at a different word of a frame each time, with frames
    # in flight. The frame after release starts in R + 2 (taken), R + 1 or
    # R (not taken, so the rest of its words are stray), and the counters
    # are read before the next reset.
    for length, cut, first in ((4, 3, 2), (1, 7, 1), (9, 0, 0), (2, 5, 2)):
        start = cycle + cut
        case.reset(start, length)
        released = start + length
        cycle = send(released + first, 12, bank=first % 2)
        free = case.read_transfer(cycle, STRAY_WORDS, 1).end
        free = case.read_transfer(free, FRAMES, 1).end
        cycle = send(cycle, (free - cycle) // 8 + 2)

    # Register state after the last reset, then triggering again
    free = case.read_transfer(cycle, CONTROL).end
    free = case.read_transfer(free, STATUS).end
    free = case.read_transfer(free, FRAMES, 4).end
    free = case.read_transfer(free, STRAY_WORDS, 2).end
    free = case.write_transfer(free, CONTROL, 0x01).end
    send(free, 10, bank=1)

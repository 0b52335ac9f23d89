"""A one-cycle rst_ni in each cycle from S to S + 12 of a frame in back-to-back traffic, with the next frame starting in R + 2 and a register read from R."""

SEED = 5129
BUILDS = ("small",)

CONTROL = 0x0010
STATUS = 0x0011
FRAMES = 0x0020
STRAY_WORDS = 0x0032
START_TO_DECISION = 12


def build(case):
    samples = case.shower_latents(100)
    case.random_trees(0, samples, trigger_fraction=0.5)
    case.random_trees(1, samples, trigger_fraction=0.5)
    latents = iter(samples * 8)
    counter = iter(range(0x10000))

    # Frames of bank 1 back to back from S - 16, cut off where the frames of
    # bank 0 start in R + 2. The words in reset and in R and R + 1 are still
    # driven, and none of them is taken.
    free = case.write_transfer(8, CONTROL, 0x01).end
    for step in range(START_TO_DECISION + 1):
        start = free + 40
        reset = start + step
        released = reset + 1
        for first in range(start - 16, released + 2, 8):
            words = case.frame_words(next(latents), 1, counter=next(counter))
            for index, word in enumerate(words):
                if first + index < released + 2:
                    case.drive(first + index, word, sof=index == 0)
        case.reset(reset, 1)
        cycle = case.send_frames(released + 2, [next(latents) for _ in range(6)], bank=0, counter=next(counter))
        case.expect(released + 2 + START_TO_DECISION, "decided")

        # From R: FRAMES, then STATUS and STRAY_WORDS once the frames have
        # left, and triggering enabled again
        free = case.read_transfer(released, FRAMES, 1).end
        free = case.read_transfer(max(free, cycle + 20), STATUS).end
        free = case.read_transfer(free, STRAY_WORDS, 2).end
        free = case.write_transfer(free, CONTROL, 0x01).end

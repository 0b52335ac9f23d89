"""Two copies of the sequencer state flipped to an illegal encoding while a frame's words are on the link."""

SEED = 5206

STATE = "u_sequencer.u_state"
STATE_BITS = 2
COPIES = 3
WORDS_PER_FRAME = 8

# Word of the frame on the link in the flip cycle. The first, middle and last
# words come first, and word 7 is also the send decision of the next frame.
WORDS = (0, 4, 7, 3, 1, 6, 2, 5)
ROUNDS = 2

# Frames sent normally after each re-acquisition before the next flip, so
# the counter restarts at 0 and counts up again
SETTLE_FRAMES = 2


def build(case):
    case.add_frames(case.uniform_frames(64))
    case.random_bank(0)
    pairs = [(first, second) for first in range(COPIES) for second in range(first + 1, COPIES)]

    # First flip once the first frames are on the link, then each next one
    # on a frame captured after the re-acquisition
    frame = SETTLE_FRAMES
    flips = 0
    for _ in range(ROUNDS):
        for word in WORDS:
            cycle = case.first_word(frame) + word
            first, second = pairs[flips % len(pairs)]
            bit = flips // len(pairs) % STATE_BITS
            case.upset(cycle, STATE, first, bit)
            case.upset(cycle, STATE, second, bit)
            flips += 1

            # The next marker after the flip starts RUN again
            frame += 1
            while case.phase_zero(frame) <= cycle:
                frame += 1
            frame += SETTLE_FRAMES

    case.extend_frames(case.uniform_frames, case.first_word(frame) + 100)

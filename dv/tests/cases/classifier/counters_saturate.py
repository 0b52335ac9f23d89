"""ERROR_FRAMES and STRAY_WORDS run into 0xFFFF and stay there, and FRAMES passes 65,536."""

SEED = 5113
BUILDS = ("small",)

FRAMES = 0x0020
ERROR_FRAMES = 0x0030
STRAY_WORDS = 0x0032

EVENTS = 65_600


def build(case):
    shape = case.shape
    start_word = case.frame_words(shape.features * [0])[0]

    # A start of frame in every cycle cuts each frame after its first word,
    # so every cycle brings one error decision
    start = 10
    for index in range(EVENTS):
        case.drive(start + index, start_word, sof=1)

    # ERROR_FRAMES fetched in the cycle of its 65,535th event, then again
    # once it has stopped
    fetch = start + 65_534 + 12
    free = case.read_at(fetch, ERROR_FRAMES, 2).end
    case.expect(fetch, "fetch", ERROR_FRAMES)
    free = case.read_transfer(free, ERROR_FRAMES, 2).end
    free = case.read_transfer(free, FRAMES, 4).end

    # The same for stray words, one per cycle
    strays = free + 10
    for index in range(EVENTS):
        case.drive(strays + index, index, sof=0)
    fetch = strays + 65_534 + 1
    free = case.read_at(fetch, STRAY_WORDS, 2).end
    case.expect(fetch, "fetch", STRAY_WORDS)
    free = case.read_transfer(free, STRAY_WORDS, 2).end
    free = case.read_transfer(free, ERROR_FRAMES, 2).end
    case.read_transfer(free, FRAMES, 4)

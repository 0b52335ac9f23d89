"""The low bytes of every counter wrap, read with full snapshots in and after their event cycles."""

SEED = 5112
BUILDS = ("small",)

CONTROL = 0x0010
FRAMES = 0x0020
TRIGGERS = 0x0024
ERROR_FRAMES = 0x0030
STRAY_WORDS = 0x0032


def build(case):
    shape = case.shape

    # Every good frame triggers
    case.random_trees(0, case.shower_latents(20))
    case.banks[0].set_threshold(-32768)
    free = case.write_transfer(8, CONTROL, 0x01).end

    # 1100 frames back to back. Decision n (from 1) is in D(n) = first + 8 n + 4.
    first = free + 10
    case.send_frames(first, case.shower_latents(1100), counter=0xFF00)

    def decision(count):
        return first + 8 * count + 4

    # FRAMES fetched in the cycle that takes it from 255 to 256, TRIGGERS
    # in the cycle after the one that takes it to 1024, each with its upper
    # bytes read while the counter runs on
    free = case.read_at(decision(256), FRAMES, 4).end
    case.expect(decision(256), "fetch", FRAMES)
    fetch = decision(1024) + 1
    if fetch < free + case.fetch_delay(0):
        case.error("the reads do not fit between the decisions")
    free = case.read_at(fetch, TRIGGERS, 4).end
    case.expect(fetch, "fetch", TRIGGERS)

    # The upper bytes alone return the snapshot of the last low-byte read
    free = case.read_transfer(free, FRAMES + 1, 3).end
    free = case.read_transfer(free, TRIGGERS + 1, 3).end

    # 300 cut frames, one start of frame per cycle, then 300 stray words.
    # ERROR_FRAMES is fetched in the cycle of its 256th event, STRAY_WORDS in
    # the cycle after its 256th.
    start = free + case.fetch_delay(0) + 10
    for index in range(300):
        case.drive(start + index, case.frame_words(shape.features * [0])[0], sof=1)
    error_fetch = start + 255 + 12
    free = case.read_at(error_fetch, ERROR_FRAMES, 2).end
    case.expect(error_fetch, "fetch", ERROR_FRAMES)

    stray_fetch = free + case.fetch_delay(0) + 10
    strays = stray_fetch - 2 - 255
    for index in range(300):
        case.drive(strays + index, index, sof=0)
    free = case.read_at(stray_fetch, STRAY_WORDS, 2).end
    case.expect(stray_fetch, "fetch", STRAY_WORDS)

    for address in (FRAMES, TRIGGERS):
        free = case.read_transfer(free, address, 4).end
    for address in (ERROR_FRAMES, STRAY_WORDS):
        free = case.read_transfer(free, address, 2).end

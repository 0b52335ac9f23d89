"""Bank changes in back-to-back frames: writes and STATUS fetches on either side of the switching point, also when the first frame on the new bank is bad, and a write to the new bank in its first frame's S."""

SEED = 5130

CONTROL = 0x0010
STATUS = 0x0011
STICKY = 0x0012
BANK_BASE = (0x1000, 0x2000)
LAST_WORD = 7
RUN = 3


def build(case):
    shape = case.shape
    samples = case.shower_latents(100)
    case.random_trees(0, samples, trigger_fraction=0.5)
    case.random_trees(1, samples, trigger_fraction=0.5)
    latents = iter(samples * 8)
    counter = iter(range(0x10000))
    leaf_item = 22 * 2 + 14 + 3

    def burst(first_new, old, fault=None):
        """RUN frames on the old bank, then RUN on the new one from first_new."""
        case.send_frames(first_new - 8 * RUN, [next(latents) for _ in range(RUN)], bank=old, counter=next(counter))
        new_words = case.frame_words(next(latents), 1 - old, counter=next(counter))
        if fault == "crc":
            new_words[3] ^= 1 << 2
        elif fault == "sync":
            new_words[0] ^= 1 << (shape.link_width - 1)
        case.send(first_new, new_words)
        case.send_frames(first_new + 8, [next(latents) for _ in range(RUN - 1)], bank=1 - old, counter=next(counter))

    free = case.write_transfer(8, CONTROL, 0x01).end
    free = case.send_frames(free, [next(latents)], bank=0) + 20
    old = 0

    def write_probe(offset, refused, fault):
        nonlocal free, old
        commit = free + case.commit_delay(0) + 100
        burst(commit - LAST_WORD - offset, old, fault)
        value = int(case.random.integers(0, 256))
        transfer = case.write_at(commit, BANK_BASE[old] + leaf_item, value, refused=0 if refused else None)
        case.expect(commit, "refused" if refused else "commit", BANK_BASE[old] + leaf_item)
        free = transfer.end
        old = 1 - old

    def status_probe(offset, fault):
        nonlocal free, old
        fetch = free + case.fetch_delay(0) + 100
        burst(fetch - LAST_WORD - offset, old, fault)
        case.expect(fetch, "fetch", STATUS)
        free = case.read_at(fetch, STATUS).end
        old = 1 - old

    # The old bank stays the latest until W + 2 of the first good frame on
    # the new bank (offsets from W of the first frame on the new bank). Each
    # offset is tried in a change from bank 0 to 1 and in one from 1 to 0.
    for fault, offsets in ((None, ((1, True), (2, False))), ("crc", ((2, True), (9, True), (10, False))),
                           ("sync", ((10, False),))):
        for offset, refused in offsets:
            write_probe(offset, refused, fault)
            status_probe(offset, fault)
            status_probe(offset, fault)
            write_probe(offset, refused, fault)

    # A write to the new bank committed in S of its first frame is taken and
    # scores that frame, one in S + 1 is refused. Only the low byte of the bias
    # is written, because the bank is the latest from W + 2.
    for step, refused in ((0, False), (1, True)):
        commit = free + case.commit_delay(0) + 100
        burst(commit - step, old)
        transfer = case.write_at(commit, BANK_BASE[1 - old] + shape.bias_item, int(case.random.integers(0, 256)),
                                 refused=0 if refused else None)
        case.expect(commit, "refused" if refused else "commit", BANK_BASE[1 - old] + shape.bias_item)
        free = transfer.end
        old = 1 - old

    free = case.read_transfer(free, STICKY).end
    case.send_frames(free, [next(latents) for _ in range(8)], bank=[0, 1] * 4, counter=next(counter))

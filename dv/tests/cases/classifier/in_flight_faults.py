"""A frame with a bad sync pattern keeps its bank in use from S + 1 to S + 11 and leaves the latest bank alone; frames with the lane-error flag or reserved bits set are good and move it."""

SEED = 5133
BUILDS = ("small",)

CONTROL = 0x0010
STATUS = 0x0011
STICKY = 0x0012
BANK_BASE = (0x1000, 0x2000)
LAST_WORD = 7


def build(case):
    samples = case.shower_latents(80)
    case.random_trees(0, samples)
    case.random_trees(1, samples)
    latents = iter(samples)
    counter = iter(range(0x100))
    leaf_item = 22 * 5 + 14 + 6
    latest = 0

    def frame(start, bank, kind):
        header = {"sync": {"sync": 0b1001}, "sync_cut": {"sync": 0b0110}, "reserved": {"reserved": 3},
                  "lane_error": {}}[kind]
        words = case.frame_words(next(latents), bank, int(kind == "lane_error"), next(counter), **header)
        case.send(start, words[:4] if kind == "sync_cut" else words)

    def write(step, kind, bank, refused):
        """Write to bank committed in step from S of a lone frame on the bank that is not the latest."""
        nonlocal free
        commit = free + case.commit_delay(0) + 100
        frame(commit - step, 1 - latest, kind)
        transfer = case.write_at(commit, BANK_BASE[bank] + leaf_item, int(case.random.integers(0, 256)),
                                 refused=0 if refused else None)
        case.expect(commit, "refused" if refused else "commit", BANK_BASE[bank] + leaf_item)
        free = transfer.end

    def status(step, kind):
        nonlocal free
        fetch = free + case.fetch_delay(0) + 100
        frame(fetch - step, 1 - latest, kind)
        case.expect(fetch, "fetch", STATUS)
        free = case.read_at(fetch, STATUS).end

    free = case.write_transfer(8, CONTROL, 0x01).end

    # Bad sync, whole or cut: its bank is refused from S + 1 to S + 11, and
    # the latest bank stays refused after W + 2
    for kind in ("sync", "sync_cut"):
        for step, refused in ((0, False), (1, True), (11, True), (12, False)):
            write(step, kind, 1 - latest, refused)
        write(LAST_WORD + 2, kind, latest, True)
        for step in (1, 11, 12):
            status(step, kind)

    # Good frames: the latest bank changes in W + 2, so the old one is taken
    for kind in ("lane_error", "reserved"):
        write(LAST_WORD + 1, kind, latest, True)
        latest = 1 - latest
        write(LAST_WORD + 2, kind, latest, False)
        latest = 1 - latest
        status(LAST_WORD + 2, kind)
        latest = 1 - latest

    free = case.read_transfer(free, STICKY).end
    case.send_frames(free, [next(latents) for _ in range(6)], bank=[0, 1] * 3, counter=0x200)

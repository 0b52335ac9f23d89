"""SYNC_ERROR, CRC_ERROR and CUT_FRAME fetched in their event cycle D and in D + 1, and cleared by writes committed in D - 1, D and D + 1."""

SEED = 5125
BUILDS = ("small",)

CONTROL = 0x0010
STICKY = 0x0012
ERROR_FRAMES = 0x0030
ALL_FLAGS = 0x0F
START_TO_DECISION = 12


def build(case):
    shape = case.shape
    samples = case.shower_latents(60)
    case.random_trees(0, samples)
    latents = iter(samples)

    def faulty(start, kind):
        """A frame with one fault whose decision is in start + 12."""
        if kind == "sync":
            case.send(start, case.frame_words(next(latents), sync=0b0010))
        elif kind == "crc":
            words = case.frame_words(next(latents))
            words[4] ^= 1 << 3
            case.send(start, words)
        else:
            case.send(start, case.frame_words(next(latents))[:6])
        case.expect(start + START_TO_DECISION, "decided")

    free = case.write_transfer(8, CONTROL, 0x01).end
    for kind in ("sync", "crc", "cut"):
        # Fetched in D, which returns the flag clear, and in D + 1
        for step in (0, 1):
            free = case.write_transfer(free, STICKY, ALL_FLAGS).end
            fetch = free + case.fetch_delay(0) + 50
            faulty(fetch - step - START_TO_DECISION, kind)
            free = case.read_at(fetch, STICKY).end
            case.expect(fetch, "fetch", STICKY)

        # Cleared in D - 1 and D, where the flag stays set, and in D + 1
        for step in (1, 0, -1):
            free = case.write_transfer(free, STICKY, ALL_FLAGS).end
            commit = free + case.commit_delay(0) + 50
            faulty(commit + step - START_TO_DECISION, kind)
            transfer = case.write_at(commit, STICKY, ALL_FLAGS)
            case.expect(commit, "commit", STICKY)
            free = case.read_transfer(transfer.end, STICKY).end
    case.read_transfer(free, ERROR_FRAMES, 2)

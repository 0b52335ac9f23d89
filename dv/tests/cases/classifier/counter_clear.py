"""Counter clears and flag clears committed in the cycles of their own events."""

SEED = 5114
BUILDS = ("small",)

CONTROL = 0x0010
STICKY = 0x0012
CLEAR = 0x0013
FRAMES = 0x0020
TRIGGERS = 0x0024
ERROR_FRAMES = 0x0030
STRAY_WORDS = 0x0032
UPSETS = 0x0034


def build(case):
    shape = case.shape
    samples = case.shower_latents(300)
    latents = iter(samples)
    case.random_trees(0, samples, trigger_fraction=0.6)
    free = case.write_transfer(8, CONTROL, 0x01).end

    def traffic(cycle, count):
        """Frames with a cut frame and a stray word after every fourth."""
        for index in range(count):
            cycle = case.send_frames(cycle, [next(latents)], counter=index)
            if index % 4 == 3:
                words = case.frame_words(next(latents))
                cycle = case.send(cycle, words[:3]) + 1
                case.drive(cycle, words[4], sof=0)
                cycle += 1
        return cycle

    # Two flipped copies for UPSETS, and counts in every counter
    case.flip(free + 5, 0, 3, 1, 2)
    case.flip(free + 300, 0, shape.items - 1, 2, 7)
    cycle = traffic(free, 40)
    free = case.read_transfer(cycle, FRAMES, 1).end
    free = case.read_transfer(free, ERROR_FRAMES, 1).end
    free = case.read_transfer(free, UPSETS, 2).end

    # CLEAR_COUNTERS committed in a decision cycle: the counters read 0 after
    # it, and so do the snapshots taken before it. UPSETS stays.
    commit = free + case.commit_delay(0) + 100
    transfer = case.write_at(commit, CLEAR, 0x01)
    case.expect(commit, "commit", CLEAR)
    case.send_frames(commit - 12, [next(latents)], counter=100)
    case.expect(commit, "decided")
    free = case.read_transfer(transfer.end, FRAMES + 1, 3).end
    free = case.read_transfer(free, ERROR_FRAMES + 1, 1).end
    for address, count in ((FRAMES, 4), (TRIGGERS, 4), (ERROR_FRAMES, 2), (STRAY_WORDS, 2), (UPSETS, 2)):
        free = case.read_transfer(free, address, count).end

    # A cut frame whose decision is in the commit cycle of a write that
    # clears every flag: CUT_FRAME stays set, the others clear
    cycle = traffic(free, 12)
    commit = cycle + case.commit_delay(0) + 100
    transfer = case.write_at(commit, STICKY, 0x0F)
    words = case.frame_words(next(latents))
    case.send(commit - 12, words[:2])
    case.expect(commit, "decided")
    free = case.read_transfer(transfer.end, STICKY).end

    # CLEAR_UPSETS in the cycle a flip is counted, and a stray word counted
    # in the commit cycle of CLEAR_COUNTERS
    # The scrubber visits segment 0, which holds item 10, in the cycles 2
    # mod 32 after a release in cycle 0
    commit = free + case.commit_delay(0) + 100
    commit += (2 - commit) % 32
    case.flip(commit - 10, 1, 10, 0, 3)
    case.expect(commit, "upset")
    transfer = case.write_at(commit, CLEAR, 0x02)
    free = case.read_transfer(transfer.end, UPSETS, 2).end
    commit = free + case.commit_delay(0) + 100
    transfer = case.write_at(commit, CLEAR, 0x03)
    case.drive(commit - 1, 0x5, sof=0)
    case.expect(commit, "stray")
    free = case.read_transfer(transfer.end, STRAY_WORDS, 2).end
    free = case.read_transfer(free, UPSETS, 2).end
    traffic(free, 4)

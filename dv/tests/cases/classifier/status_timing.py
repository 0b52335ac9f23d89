"""STATUS fetched in each cycle where a frame changes the banks in use or the latest bank."""

SEED = 5117
BUILDS = ("small",)

STATUS = 0x0011
FRAMES = 0x0020
TRIGGERS = 0x0024


def build(case):
    samples = case.shower_latents(40)
    case.random_trees(0, samples)
    case.random_trees(1, samples)
    latents = iter(samples)

    # Snapshots read 0 before any low-byte read, with frames already counted
    case.send_frames(10, [next(latents) for _ in range(4)], bank=[0, 1, 1, 0])
    free = case.read_transfer(100, FRAMES + 1, 3).end
    free = case.read_transfer(free, TRIGGERS + 1, 3).end

    # Good frames on bank 1 and then bank 0, a bad one on bank 1 and cut
    # ones on both, each with STATUS fetched on either side of the cycles
    # where the banks in use change (S + 1, W + 2 and S + 12). A good frame
    # on the other bank comes first each time, so that the latest bank only
    # changes with a good frame.
    for bank, fault in ((1, None), (0, None), (1, "crc"), (1, "cut"), (0, "cut")):
        for step in (0, 1, 8, 9, 11, 12):
            fetch = free + case.fetch_delay(0) + 20
            words = case.frame_words(next(latents) if step == 0 else samples[0], bank, counter=step)
            if fault == "crc":
                words[6] ^= 2
            case.send_frames(fetch - step - 30, [samples[1]], bank=1 - bank)
            case.send(fetch - step, words[:4] if fault == "cut" else words)
            free = case.read_at(fetch, STATUS).end
            case.expect(fetch, "fetch", STATUS)

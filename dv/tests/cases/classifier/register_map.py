"""Every register address from 0x0000 to 0x003F written with all ones and read back in traffic."""

SEED = 5118
BUILDS = ("small",)

CONTROL = 0x0010
STICKY = 0x0012


def build(case):
    samples = case.shower_latents(200)
    case.random_trees(0, samples)
    case.random_trees(1, samples)

    # Counts and flags to read, from frames with faults
    cycle = 10
    for index, latents in enumerate(samples[:40]):
        words = case.frame_words(latents, index % 2, counter=index)
        if index % 5 == 4:
            words[2] ^= 1
        cycle = case.send(cycle, words if index % 7 else words[:5]) + index % 3

    # A whole read first, then ones written everywhere (read-only registers
    # ignore them, CONTROL keeps bit 0, STICKY and CLEAR clear), read again
    free = case.read_transfer(cycle + 20, 0x0000, 64).end
    free = case.write_transfer(free, 0x0000, *([0xFF] * 64)).end
    free = case.read_transfer(free, 0x0000, 64).end
    case.send_frames(free, samples[40:60], bank=0, counter=100)
    free = case.write_transfer(free + 200, CONTROL, 0xFE).end
    free = case.read_transfer(free, CONTROL).end
    free = case.write_transfer(free, STICKY, 0xF0).end
    case.read_transfer(free, STICKY)

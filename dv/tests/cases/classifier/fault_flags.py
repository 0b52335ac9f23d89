"""Each link fault alone, with its sticky flag and no other: sync patterns under a matching CRC, reserved header bits, a CRC error alone, cuts, and start of frame without valid inside a frame."""

SEED = 5124

CONTROL = 0x0010
STICKY = 0x0012
FRAMES = 0x0020
ERROR_FRAMES = 0x0030
STRAY_WORDS = 0x0032
ALL_FLAGS = 0x0F


def build(case):
    shape = case.shape
    samples = case.shower_latents(120)
    case.random_trees(0, samples, trigger_fraction=0.5)
    case.random_trees(1, samples, trigger_fraction=0.5)
    latents = iter(samples)
    counter = iter(range(0x7FF0, 0x10000))

    def words(bank=0, **header):
        return case.frame_words(next(latents), bank, int(case.random.random() < 0.3), next(counter), **header)

    def good(cycle, count=2):
        for _ in range(count):
            cycle = case.send(cycle, words(int(case.random.integers(0, 2))))
        return cycle

    def fault_frames(cycle, kind):
        """A good frame, the faulty frames, a good frame; returns the next free cycle."""
        cycle = good(cycle, 1)
        if kind == "sync":
            for sync in (0b0000, 0b1111, 0b0010, 0b1110, 0b1000, 0b1011, 0b0101):
                cycle = case.send(cycle, words(1, sync=sync))
        elif kind == "reserved":
            for reserved in (1, 2, 3):
                cycle = case.send(cycle, words(reserved % 2, reserved=reserved))
        elif kind == "reserved_crc":
            for bit in (shape.link_width - 7, shape.link_width - 8):
                frame = words(1)
                frame[0] ^= 1 << bit
                cycle = case.send(cycle, frame)
        elif kind == "crc":
            for word in range(8):
                frame = words(0)
                frame[word] ^= 1 << int(case.random.integers(0, shape.link_width))
                cycle = case.send(cycle, frame)
        elif kind == "sof_without_valid":
            # Start of frame with valid low at word k cuts the frame; its
            # remaining words come without start of frame and are stray
            for k in (1, 4, 7):
                frame = words(1)
                cycle = case.send(cycle, frame[:k])
                case.drive(cycle, frame[k], sof=1, valid=0)
                cycle = case.send(cycle + 1, frame[k + 1:], sofs=[0] * (7 - k))
                cycle = good(cycle + 2, 1)
        elif kind == "cut_by_start":
            for k in (1, 7):
                cycle = case.send(cycle, words(0)[:k])
                cycle = case.send(cycle, words(1))
        elif kind == "sync_cut":
            cycle = case.send(cycle, words(0, sync=0b0110)[:5])
            cycle = case.send(cycle, words(1, sync=0b0001)[:3]) + 1
        return good(cycle, 1)

    free = case.write_transfer(8, CONTROL, 0x01).end
    for kind in ("sync", "reserved", "reserved_crc", "crc", "sof_without_valid", "cut_by_start", "sync_cut"):
        free = case.write_transfer(free, STICKY, ALL_FLAGS).end
        cycle = fault_frames(free + 10, kind)
        free = case.read_transfer(cycle + 20, STICKY).end
        free = case.read_transfer(free, ERROR_FRAMES, 2).end
    free = case.read_transfer(free, FRAMES, 4).end
    free = case.read_transfer(free, STRAY_WORDS, 2).end
    good(free, 4)

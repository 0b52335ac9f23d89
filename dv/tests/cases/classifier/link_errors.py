"""Bad sync, bad CRC, frames cut by valid and by an early start of frame, stray words."""

SEED = 5102

CONTROL = 0x0010
STICKY = 0x0012
FRAMES = 0x0020
ERROR_FRAMES = 0x0030
STRAY_WORDS = 0x0032


def build(case):
    shape = case.shape
    samples = case.shower_latents(100)
    case.random_trees(0, samples)
    case.random_trees(1, samples)
    latents = iter(case.shower_latents(200))
    counter = iter(range(0xFFF0, 0x20000))

    def words(bank=0, lane_error=0):
        return case.frame_words(next(latents), bank, lane_error, next(counter))

    cycle = case.write_transfer(8, CONTROL, 0x01).end

    # Bad sync: each bit of the pattern, and the idle pattern
    for sync in (0b0010, 0b1110, 0b1000, 0b1011, 0b0101):
        frame = words()
        frame[0] = (frame[0] & ((1 << (shape.link_width - 4)) - 1)) | (sync << (shape.link_width - 4))
        cycle = case.send(cycle, frame)
        cycle = case.send(cycle, words(1))

    # Bad CRC: a latent bit, a counter bit, the bank bit, a CRC bit
    for word, bit in ((3, 0), (1, shape.link_width - 1), (0, shape.link_width - 5), (7, 0), (7, 7)):
        frame = words()
        frame[word] ^= 1 << bit
        cycle = case.send(cycle, frame)
    cycle = case.send(cycle, words(1, lane_error=1))

    # Cut by valid after k words; the rest of the frame comes as stray words
    for k in range(1, 8):
        frame = words(k % 2)
        cycle = case.send(cycle, frame[:k])
        case.drive(cycle, frame[k], sof=0, valid=0)
        cycle = case.send(cycle + 1, frame[k + 1:], sofs=[0] * (7 - k))
        cycle = case.send(cycle + 3, words())

    # Cut by an early start of frame after k words, the new frame back to back
    for k in range(1, 8):
        cycle = case.send(cycle, words(1)[:k])
        cycle = case.send(cycle, words(0))

    # A cut frame with a bad sync pattern, then a start of frame every cycle
    frame = words()
    frame[0] ^= 1 << (shape.link_width - 2)
    cycle = case.send(cycle, frame[:4])
    for _ in range(5):
        cycle = case.send(cycle, words(1)[:1])
    cycle = case.send(cycle, words(1, lane_error=1))

    # Start of frame without valid is ignored, so its words are stray
    frame = words()
    case.drive(cycle, frame[0], sof=1, valid=0)
    cycle = case.send(cycle + 1, frame[1:], sofs=[0] * 7)
    case.drive(cycle + 2, frame[3], sof=0, valid=0)
    cycle = case.send(cycle + 5, words())

    # Counters and flags, then the flags cleared one at a time
    free = case.read_transfer(cycle + 20, STICKY).end
    for address in (FRAMES, ERROR_FRAMES, STRAY_WORDS):
        free = case.read_transfer(free, address, 4 if address == FRAMES else 2).end
    for flag in (0x02, 0x04, 0x08, 0x01):
        free = case.write_transfer(free, STICKY, flag).end
        free = case.read_transfer(free, STICKY).end
    free = case.send(free, words())

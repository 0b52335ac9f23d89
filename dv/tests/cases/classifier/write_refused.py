"""Bank writes refused and taken around the latest bank and the frames in flight."""

SEED = 5109

CONTROL = 0x0010
STATUS = 0x0011
STICKY = 0x0012
BANK_BASE = (0x1000, 0x2000)


def build(case):
    shape = case.shape
    samples = case.shower_latents(80)
    latents = iter(samples)
    case.random_trees(0, samples)
    case.random_trees(1, samples)
    bias = shape.bias_item
    free = case.write_transfer(8, CONTROL, 0x01).end

    def write(commit, bank, item, value, refused):
        transfer = case.write_at(commit, BANK_BASE[bank] + item, value, refused=0 if refused else None)
        case.expect(commit, "refused" if refused else "commit", BANK_BASE[bank] + item)
        return transfer

    def frame(start, bank, crc_error=False, cut=0):
        words = case.frame_words(next(latents), bank, counter=start)
        if crc_error:
            words[5] ^= 1
        case.send(start, words[:cut] if cut else words)

    def quiet(transfer):
        """Start of the next slot, once the bus is free and the last decision has left."""
        return transfer.end + 50

    # After reset bank 0 is the latest bank and bank 1 is free
    slot = free + case.commit_delay(0)
    slot = quiet(write(slot, 0, 3, 0x55, refused=True)) + case.commit_delay(0)
    slot = quiet(write(slot, 1, 3, 0x55, refused=False)) + case.commit_delay(0)

    # A write in a frame's start cycle is taken and used by that frame; one a
    # cycle later is refused
    frame(slot, 1)
    slot = quiet(write(slot, 1, bias, 0x40, refused=False)) + case.commit_delay(0)
    frame(slot - 1, 1)
    slot = quiet(write(slot, 1, bias, 0x41, refused=True)) + case.commit_delay(0)

    # Bank 1 is now the latest bank, and stays in use with no frame in flight
    slot = quiet(write(slot, 1, bias, 0x42, refused=True)) + case.commit_delay(0)
    slot = quiet(write(slot, 0, bias, 0x43, refused=False)) + case.commit_delay(0)

    # A frame with a bad CRC or a cut frame keeps its bank in use from S + 1
    # to S + 11 and leaves the latest bank alone
    for crc_error, cut, step in ((True, 0, 11), (True, 0, 12), (False, 3, 1), (False, 3, 11), (False, 5, 12)):
        frame(slot - step, 0, crc_error=crc_error, cut=cut)
        slot = quiet(write(slot, 0, 7, step, refused=step <= 11)) + case.commit_delay(0)

    # The good frame that makes bank 0 the latest: bank 1 is refused in its
    # W + 1 and taken in W + 2
    frame(slot - 8, 0)
    slot = quiet(write(slot, 1, 9, 0x11, refused=True)) + case.commit_delay(0)
    frame(slot - 9, 1)
    slot = quiet(write(slot, 0, 9, 0x12, refused=False)) + case.commit_delay(0)

    # Window addresses past the last item are acknowledged in a bank in use
    slot = quiet(write(slot, 1, 0xFFF, 0x13, refused=False))
    transfer = case.write_transfer(slot, BANK_BASE[1] + shape.items - 1, 0x14, 0x15, 0x16, refused=0)
    case.expect(transfer.commits[0], "refused", BANK_BASE[1] + shape.items - 1)

    # STATUS in flight and after, then the flag cleared
    fetch = transfer.end + case.fetch_delay(0)
    frame(fetch - 5, 0)
    free = case.read_at(fetch, STATUS).end
    free = case.read_transfer(free, STATUS).end
    free = case.read_transfer(free, STICKY).end
    free = case.write_transfer(free, STICKY, 0x01).end
    free = case.read_transfer(free, STICKY).end
    free = case.read_transfer(free, BANK_BASE[1] + shape.items - 2, 4).end
    case.send_frames(free, [next(latents) for _ in range(8)], bank=[0, 1] * 4)

"""rst_ni in a decision cycle after every counter, snapshot, flag, CONTROL, the latest bank and bank items have left their reset values, all read back from R."""

SEED = 5128
BUILDS = ("small",)

CONTROL = 0x0010
STATUS = 0x0011
STICKY = 0x0012
FRAMES = 0x0020
TRIGGERS = 0x0024
ERROR_FRAMES = 0x0030
STRAY_WORDS = 0x0032
UPSETS = 0x0034
BANK_BASE = (0x1000, 0x2000)
START_TO_DECISION = 12
RESET_CYCLES = 4


def build(case):
    shape = case.shape
    samples = case.shower_latents(120)

    # Bank 0 is not preloaded, so items written to it over the bus must read
    # 0 again after reset. Every frame on bank 1 triggers.
    case.random_trees(1, samples)
    case.banks[1].set_threshold(-32768)
    latents = iter(samples * 4)
    free = case.write_transfer(8, CONTROL, 0x01).end

    # 300 frames on bank 1 for FRAMES and TRIGGERS, 300 cut frames, 300 stray
    # words, a bad sync and a bad CRC
    cycle = case.send_frames(free, [next(latents) for _ in range(300)], bank=1)
    start_word = case.frame_words(samples[0], 1)[0]
    for _ in range(300):
        cycle = case.send(cycle, [start_word])
    for index in range(300):
        case.drive(cycle + index, index, sof=0)
    cycle = case.send(cycle + 300, case.frame_words(next(latents), 1, sync=0b0110))
    words = case.frame_words(next(latents), 1)
    words[2] ^= 1
    cycle = case.send(cycle, words)

    # 300 corrected flips, one per scrub visit of segment 3 in bank 0
    for visit in range(300):
        case.flip(2 + 3 + 32 * visit + 16, 0, 3 * shape.items_per_segment, visit % 3, 0)

    # A refused write to bank 1, bank 0 items written, and every snapshot taken
    free = case.write_transfer(max(free, 32 * 300 + 100), BANK_BASE[1] + 7, 0x5A, refused=0).end
    free = case.write_transfer(free, BANK_BASE[0] + 20, 0x11, 0x22, 0x33).end
    for address in (FRAMES, TRIGGERS, ERROR_FRAMES, STRAY_WORDS, UPSETS):
        free = case.read_transfer(free, address, 1).end
    free = case.read_transfer(free, STICKY).end

    # rst_ni in the decision cycle of a frame, with the next one in flight
    start = max(cycle, free) + 40
    reset = start + START_TO_DECISION
    case.send_frames(start, [next(latents) for _ in range(2)], bank=1)
    case.reset(reset, RESET_CYCLES)
    released = reset + RESET_CYCLES

    # From R: flags, registers, snapshots alone, counters, items, then a write
    # to bank 1, which is free again, with frames on bank 0 from R + 2
    case.send_frames(released + 2, [next(latents) for _ in range(40)], bank=0)
    free = case.read_transfer(released, STICKY).end
    free = case.read_transfer(free, CONTROL, 2).end
    for address, count in ((FRAMES + 1, 3), (TRIGGERS + 1, 3), (ERROR_FRAMES + 1, 1), (STRAY_WORDS + 1, 1),
                           (UPSETS + 1, 1)):
        free = case.read_transfer(free, address, count).end
    for address, count in ((FRAMES, 4), (TRIGGERS, 4), (ERROR_FRAMES, 2), (STRAY_WORDS, 2), (UPSETS, 2)):
        free = case.read_transfer(free, address, count).end
    free = case.read_transfer(free, BANK_BASE[0] + 20, 3).end
    free = case.write_transfer(free, BANK_BASE[1] + 7, 0x5A).end
    free = case.read_transfer(free, BANK_BASE[1] + 7).end
    case.read_transfer(free, STICKY)

"""Bank writes refused and taken around the active bank and a swap."""

SEED = 3101

STICKY = 0x0012
CONTROL = 0x0010
BANK_BASE = (0x1000, 0x2000)


def build(case):
    build = case.build
    case.i2c_timing = (32, 17, 0, -2)
    case.add_frames(case.uniform_frames(400))
    case.random_bank(0)
    case.random_bank(1)
    item = build.dense_base + 3

    # Active bank and its unused window
    free = case.write_transfer(300, BANK_BASE[0] + item, 0x11, refused=0).end
    free = case.read_transfer(free, STICKY).end
    free = case.read_transfer(free, BANK_BASE[0] + item).end
    free = case.write_transfer(free, STICKY, 0x01).end
    free = case.write_transfer(free, BANK_BASE[0] + build.items, 0x22, 0x23).end
    free = case.read_transfer(free, STICKY).end

    # A swap waits while fast RESETs hold the frame path, so a bank write can
    # commit in the cycle before the swap or in the swap's own cycle. A write
    # can never land within 16 cycles after a swap in RUN, because two
    # commits are at least 441 cycles apart.
    active = 0
    checks = (
        (1, -1, False),
        (0, 0, True),
        (0, 0, False),
        (1, -1, True),
    )
    for value, (bank, offset, refused) in enumerate(checks, start=0x21):
        start = free + 200
        swap = case.write_transfer(start + 40, CONTROL, 0x01)

        # Refused while held
        inside = case.write_transfer(swap.end, BANK_BASE[active] + item + 1, 0x3F, refused=0)
        commit = inside.end + case.commit_delay(0)
        commit += (case.fcmd_phase + case.fcmd_slipped + 3 + offset - commit) % 8
        case.fast_reset_hold(start, commit - offset)
        write = case.write_at(commit, BANK_BASE[bank] + item, value, refused=0 if refused else None)
        active ^= 1

        free = case.read_transfer(write.end, STICKY).end
        free = case.read_transfer(free, BANK_BASE[bank] + item).end
        free = case.write_transfer(free, STICKY, 0x01).end

    case.extend_frames(case.uniform_frames, free + 400)

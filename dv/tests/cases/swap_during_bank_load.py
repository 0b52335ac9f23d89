"""A held swap that completes between two bytes of a bank load, so the rest of the load is refused and ignored."""

BUILDS = ("small",)
SEED = 6933

CONTROL = 0x0010
STICKY = 0x0012
BANK_BASE = (0x1000, 0x2000)
SWAP = 0x01
WRITE_REFUSED = 0x01
LOAD_BYTES = 8
SWAP_BYTE = 3
RELEASE_PHASE = 3

# The swap completes in the commit cycle of byte 3, which refuses it, and
# one cycle later, which still takes byte 3 and refuses byte 4
RELEASE_OFFSETS = (0, 1)


def build(case):
    build = case.build
    case.add_frames(case.uniform_frames(100))
    case.random_bank(0)
    case.random_bank(1)
    first_item = build.dense_base + 7
    free = 400
    inactive = 1

    for offset in RELEASE_OFFSETS:
        values = [int(value) for value in case.random.integers(0, 64, LOAD_BYTES)]
        refused = SWAP_BYTE + offset
        start = free + 100

        # Swap requested while RESET words hold the frame path
        swap = case.write_transfer(start + 40, CONTROL, SWAP)
        load = swap.end + 100
        release = load + case.commit_delay(SWAP_BYTE) + offset
        shift = (case.fcmd_phase + case.fcmd_slipped + RELEASE_PHASE - release) % 8
        load += shift
        release += shift
        case.fast_reset_hold(start, release)
        transfer = case.write_transfer(load, BANK_BASE[inactive] + first_item, *values, refused=refused)
        assert transfer.commits[SWAP_BYTE] + offset == release
        case.expect(transfer.commits[refused], "commit", BANK_BASE[inactive] + first_item + refused)

        # The bank now active reads back with the bytes before the refusal
        free = case.read_transfer(transfer.end, STICKY).end
        free = case.read_transfer(free, BANK_BASE[inactive] + first_item, LOAD_BYTES).end
        free = case.write_transfer(free, STICKY, WRITE_REFUSED).end
        inactive ^= 1

    case.extend_frames(case.uniform_frames, free + 400)

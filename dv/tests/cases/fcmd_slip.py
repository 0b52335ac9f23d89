"""Command line slipped by 1 to 7 bits in the middle of commands, so no command acts and the lock drops."""

SEED = 3707

STATUS = 0x0011
STICKY = 0x0012
FCMD_ERRORS = 0x0030
COMMANDS = ("RESET", "RESYNC", "FRAME_ZERO")


def build(case):
    case.fcmd_phase = 2
    case.add_frames(case.uniform_frames(200))
    case.random_bank(0)

    free = 400
    for bits in range(1, 8):
        # Commands from the slip on keep the decoder from finding IDLE, so
        # STATUS is read while it hunts
        boundary = case.fcmd_slip(free, bits)
        status = case.read_transfer(boundary + 8, STATUS)
        word = boundary
        while word < status.fetches[0] + 100:
            case.fcmd(word, COMMANDS[(word // 8) % len(COMMANDS)])
            word += 8

        # Relocked at the new boundary
        errors = case.read_transfer(status.end, FCMD_ERRORS, 2)
        case.fcmd(errors.fetches[-1], "FRAME_ZERO")
        free = errors.end

    free = case.read_transfer(free, STATUS).end
    free = case.read_transfer(free, STICKY).end
    case.extend_frames(case.uniform_frames, free + 300)

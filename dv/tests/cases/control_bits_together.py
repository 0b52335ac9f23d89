"""Every CONTROL bit in one write, writes of unlisted bits only, and STICKY and LANE_ENABLE written with spare bits."""

BUILDS = ("small",)
SEED = 6604

CONTROL = 0x0010
STATUS = 0x0011
STICKY = 0x0012
LANE_ENABLE = 0x0013
LANE_ERRORS = 0x0020
FCMD_ERRORS = 0x0030
UPSETS = 0x0032
BANK0 = 0x1000
INVALID_WORD = 0x00


def read_state(case, free):
    """STATUS and STICKY, both command error bytes and both upset bytes."""
    free = case.read_transfer(free, STATUS, 2).end
    free = case.read_transfer(free, FCMD_ERRORS, 4).end
    return case.read_transfer(free, LANE_ERRORS, 3).end


def build(case):
    build = case.build
    lanes = (1 << build.lanes) - 1
    case.i2c_timing = (32, 17, 0, 2)
    case.add_frames(case.uniform_frames(100))
    case.random_bank(0)
    case.random_bank(1)

    # Counted state: command errors, two corrected weight copies, a refused write
    for start in (300, 340):
        case.fcmd(start, INVALID_WORD)
    case.flip(320, 1, build.items - 1, 2, 0)
    case.flip(400, 0, 3, 0, 1)
    free = case.write_transfer(500, BANK0 + 3, 0x02, refused=0).end
    free = read_state(case, free)

    # Only unlisted bits: nothing changes
    free = case.write_transfer(free, CONTROL, 0xF8).end
    free = case.write_transfer(free, STICKY, 0x00).end
    free = case.write_transfer(free, STICKY, 0xE0).end
    free = read_state(case, free)

    # Swap and both clears in one byte. STICKY keeps its flags.
    free = case.write_transfer(free, CONTROL, 0x07).end
    free = read_state(case, free)
    free = case.write_transfer(free, STICKY, 0xFF).end
    free = case.read_transfer(free, STICKY).end

    # Enable bits beyond the lanes read as 0
    free = case.lane_enable_transfer(free, 0xFF).end
    free = case.read_transfer(free, LANE_ENABLE).end
    free = case.lane_enable_transfer(free, 0xF0 | (lanes & ~1)).end
    free = case.read_transfer(free, LANE_ENABLE).end
    free = case.lane_enable_transfer(free, 0xF0 | lanes).end
    free = case.read_transfer(free, LANE_ENABLE).end
    free = case.read_transfer(free, STICKY).end

    case.extend_frames(case.uniform_frames, free + 400)

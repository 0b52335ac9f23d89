"""Weight copy upsets during register transfers and fast commands, counted and read back over I2C."""

SEED = 4515

CONTROL = 0x0010
UPSETS = 0x0032
BANK_BASE = (0x1000, 0x2000)
SEGMENTS = 32
FIRST_SCRUB = 2


def next_scrub(segment, cycle):
    """First cycle at or after cycle in which the scrubber visits segment."""
    return cycle + (segment + FIRST_SCRUB - cycle) % SEGMENTS


def build(case):
    build = case.build
    per_segment = build.items_per_segment
    case.i2c_timing = (32, 17, 0, 3)
    case.add_frames(case.uniform_frames(1200))
    case.random_bank(0)
    case.random_bank(1)

    # Flips under a register read
    item = build.dense_base + 20
    read = case.read_transfer(300, BANK_BASE[0] + item, 2)
    case.flip(read.fetches[0] - 2, 0, item, 0, 1)
    case.flip(read.fetches[1] - 2, 0, item + 1, 1, 0)
    case.flip(read.fetches[1] - 2, 0, item + 1, 2, 3)

    # Flips repaired by a write
    item = build.conv_base + 5
    segment = item // per_segment
    neighbour = item + 1 if (item + 1) // per_segment == segment else item - 1
    commit = read.end + case.commit_delay(0)
    commit = next_scrub(segment, commit) - 10
    write = case.write_at(commit, BANK_BASE[1] + item, 0x2A)
    case.flip(commit, 1, item, 2, 4)
    case.flip(commit - 3, 1, neighbour, 0, 0)

    # Both banks in one cycle
    cycle = write.end + 100
    case.flip(cycle, 0, 3 * per_segment, 1, 2)
    case.flip(cycle, 1, 3 * per_segment + 1, 0, 1)
    free = case.read_transfer(cycle + 100, UPSETS, 2).end

    # Flips around fast commands
    reset = case.fcmd(free, "RESET")
    for offset, item in ((6, build.dense_base + 30), (12, build.conv_shift_item), (19, 0)):
        case.flip(reset + offset, offset % 2, item, offset % 3, 1)
    resync = case.fcmd(reset + 400, "RESYNC") + 4
    case.flip(resync, 1, build.dense_shift_item, 0, 0)
    case.flip(resync + 1, 0, build.dense_base, 2, 5)

    # Two copies of one bit flipped outvote the third. We do this in the idle
    # bank, because no frame is defined as the first to see such a change.
    item = build.dense_base + 2 * build.conv_outputs + 7
    flips = resync + 200
    case.flip(flips, 1, item, 0, 3)
    case.flip(flips, 1, item, 1, 3)
    free = case.read_transfer(flips + 100, BANK_BASE[1] + item).end
    free = case.read_transfer(free, UPSETS, 2).end

    # Clear, then one more
    free = case.write_transfer(free, CONTROL, 0x04).end
    case.flip(free + 20, 1, item, 2, 0)
    free = case.read_transfer(free + 100, UPSETS, 2).end
    case.extend_frames(case.uniform_frames, free + 400)

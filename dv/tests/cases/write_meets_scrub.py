"""Bank writes committed in the scrub cycle of their segment and next to it, with flipped copies in the segment."""

BUILDS = ("small",)
SEED = 6950

UPSETS = 0x0032
BANK1 = 0x2000
SEGMENTS = 32
FIRST_SCRUB = 2
FLIP_LEAD = 3

# Commit cycle against the segment's scrub cycle
OFFSETS = (0, -1, 1)


def next_scrub(segment, cycle):
    return cycle + (segment + FIRST_SCRUB - cycle) % SEGMENTS


def build(case):
    build = case.build
    per_segment = build.items_per_segment
    case.add_frames(case.uniform_frames(100))
    case.random_bank(0)
    case.random_bank(1)
    free = 300

    for round_index, offset in enumerate(OFFSETS):
        item = build.dense_base + 11 + 13 * round_index
        segment = item // per_segment
        neighbour = item + 1 if (item + 1) // per_segment == segment else item - 1
        scrub = next_scrub(segment, free + case.commit_delay(0) + 100)
        commit = scrub + offset

        # A neighbour's copy and the same segment of bank 0, which the scrub
        # repairs in one count, and a copy of the written item
        case.flip(scrub - FLIP_LEAD, 1, neighbour, 0, 2)
        case.flip(scrub - FLIP_LEAD, 0, item, 1, 4)
        case.flip(commit, 1, item, 2, 0)
        case.expect(commit, "commit", BANK1 + item)
        case.expect(scrub, "upset")

        write = case.write_at(commit, BANK1 + item, 0x15 + round_index)
        free = case.read_transfer(write.end, UPSETS, 2).end
        free = case.read_transfer(free, BANK1 + min(item, neighbour), 2).end

    case.extend_frames(case.uniform_frames, free + 400)

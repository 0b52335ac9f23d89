"""Counter high bytes taken on the low-byte read, while the counters keep running past 255."""

SEED = 3404

CONTROL = 0x0010
LANE_ERRORS = 0x0020
LANE_STRIDE = 4
UPSETS = 0x0032
QUIET = 8


def scrub_flips(case, first, last, fetches):
    """One flip per cycle into the segment scrubbed in that cycle, none near a fetch; returns the count."""
    build = case.build
    count = 0
    for cycle in range(first, last):
        if any(abs(cycle - fetch) <= QUIET for fetch in fetches):
            continue
        segment = (cycle - 2) % 32
        if segment * build.items_per_segment >= build.items:
            continue
        item = min(segment * build.items_per_segment + cycle % 5, build.items - 1)
        case.flip(cycle, cycle % 2, item, cycle % 3, cycle % build.item_bits(item))
        count += 1
    return count


def build(case):
    build = case.build
    case.i2c_timing = (32, 17, 0, 1)
    frames = 150
    case.add_frames(case.uniform_frames(frames))
    case.random_bank(0)

    # Upset counter past 0x1FF
    upsets = case.read_transfer(400, UPSETS, 2)
    first_fetch, second_fetch = upsets.fetches
    scrub_flips(case, first_fetch - 500, second_fetch + 100, upsets.fetches)

    # Every frame after the last input frame counts a lane error. The low
    # bytes are fetched a few cycles after a phase 0, well away from the
    # cycle in which the counters step.
    fetch = case.phase_zero(frames + 0x2F0) + 2
    lanes = case.read_at(fetch, LANE_ERRORS, LANE_STRIDE * build.lanes - 1)
    assert all((lanes.fetches[LANE_STRIDE * lane] - fetch) % 8 <= 4 for lane in range(build.lanes))
    free = case.read_transfer(lanes.end, LANE_ERRORS + 1).end
    free = case.read_transfer(free, UPSETS + 1).end

    # Snapshot cleared with the counters
    free = case.write_transfer(free, CONTROL, 0x02).end
    free = case.read_transfer(free, LANE_ERRORS + 1).end

    # Clear in a correction cycle
    clear = free + case.commit_delay(0) + 50
    case.write_at(clear, CONTROL, 0x04)
    assert scrub_flips(case, clear, clear + 1, []) == 1
    free = case.read_transfer(clear + 200, UPSETS, 2).end
    case.cycles = free + 200

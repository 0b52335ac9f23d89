"""Bank swaps requested at every phase of a frame, held by fast RESETs and in a swap's own cycle."""

SEED = 3202

CONTROL = 0x0010
STATUS = 0x0011


def build(case):
    case.i2c_timing = (32, 17, 0, 2)
    case.add_frames(case.uniform_frames(400))
    case.random_bank(0)
    case.random_bank(1)
    phase_zero = case.phase_zero(0) % 8

    # Requests at every phase
    free = 400
    for phase in range(8):
        commit = free + case.commit_delay(0) + 100
        commit += (phase_zero + phase - commit) % 8
        free = case.write_at(commit, CONTROL, 0x01).end

    # Second request while pending
    start = free + 200
    first = case.write_transfer(start + 40, CONTROL, 0x01)
    status = case.read_transfer(first.end, STATUS)
    second = case.write_transfer(status.end, CONTROL, 0x01)
    release = second.end + 100
    release += (case.fcmd_phase + case.fcmd_slipped + 3 - release) % 8
    case.fast_reset_hold(start, release)
    free = case.read_transfer(release + 300, STATUS).end

    # Request in the swap's own cycle
    start = free + 200
    first = case.write_transfer(start + 40, CONTROL, 0x01)
    commit = first.end + case.commit_delay(0) + 100
    commit += (case.fcmd_phase + case.fcmd_slipped + 3 - commit) % 8
    case.fast_reset_hold(start, commit)
    free = case.write_at(commit, CONTROL, 0x01).end
    free = case.read_transfer(free, STATUS).end

    case.extend_frames(case.uniform_frames, free + 400)

"""LANE_LOCK fetched in the cycles around a lane's lock, its fast RESET and its loss of lock."""

BUILDS = ("small",)
SEED = 5342

LANE_LOCK = 0x0014
LANE_LOSSES = 0x0022
RESET_END = 20
SEARCH = 400


def reset_and_read(case, free, target):
    """Fast RESET followed by a LANE_LOCK fetch in cycle target(reset, lock); returns the free cycle."""
    reset = case.fcmd(free + case.fetch_delay(0) + 16, "RESET")
    lock = case.lane_events(0, reset + RESET_END, reset + RESET_END + SEARCH)[0]
    assert lock[1] == "lock"
    case.expect(lock[0], "lock", 0)
    fetch = target(reset, lock[0])
    case.expect(fetch, "fetch", LANE_LOCK)
    return case.read_at(fetch, LANE_LOCK).end, reset


def build(case):
    case.add_frames(case.uniform_frames(1600))
    case.random_bank(0)
    free = 400

    # Rise in the cycle of the sixteenth header, not before
    free, _ = reset_and_read(case, free, lambda reset, lock: lock - 1)
    free, _ = reset_and_read(case, free, lambda reset, lock: lock)

    # Fall in c + 3, the last cycle in LOCKED before the fast RESET holds the lane
    for delay in (2, 3):
        reset = case.fcmd(free + case.fetch_delay(0) + 16, "RESET")
        case.expect(reset + delay, "fetch", LANE_LOCK)
        free = max(case.read_at(reset + delay, LANE_LOCK).end, reset + RESET_END)

    # Fall at the loss of lock after the last frame
    last_reset = reset
    events = case.lane_events(0, last_reset + RESET_END, case.frame_cycle(len(case.frames)) + SEARCH)
    loss = events[-1]
    assert loss[1] == "loss" and loss[0] - case.fetch_delay(0) >= free
    case.expect(loss[0], "lane_loss", 0)
    case.expect(loss[0], "fetch", LANE_LOCK)
    free = case.read_at(loss[0], LANE_LOCK).end
    free = case.read_transfer(free, LANE_LOSSES).end
    case.cycles = free + 200

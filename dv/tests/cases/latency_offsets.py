"""Latency at lane bit offsets 0, 1 and 31, one fast RESET between offsets."""

SEED = 1808


def build(case):
    lanes = case.build.lanes
    case.add_frames(case.uniform_frames(100))
    case.random_bank(0)

    # Offset 0, then 1 (delay 31), then 31 (delay 1)
    for delay, start in ((31, 600), (1, 1200)):
        reset = case.fcmd(start, "RESET")
        for lane in range(lanes):
            case.lane_delay(reset + 8, lane, delay)
    case.extend_frames(case.uniform_frames, 1800)

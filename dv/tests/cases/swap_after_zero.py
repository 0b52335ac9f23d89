"""Bank swaps around runs of zero frames, so that the first nonzero frame on a bank comes zero, one or three frames after the swap."""

import numpy as np

SEED = 8515
CONTROL = 0x0010

# Zero frames before the swap's phase 0, zero frames from it on, and the
# commit against it
SWAPS = ((1, 0, -1), (3, 0, -1), (1, 1, -1), (4, 3, -3), (0, 1, -8), (2, 0, -5))


def nonzero_shower(case):
    while True:
        frame = case.shower_frames(1)[0]
        if np.any(frame):
            return frame


def build(case):
    build = case.build
    case.random_bank(0, calib_range=(0, 2), frames=case.shower_frames(64))
    case.random_bank(1, calib_range=(0, 2), frames=case.shower_frames(64))
    for item in (build.conv_shift_item, build.dense_shift_item):
        if case.items.get((0, item), 0) == case.items.get((1, item), 0):
            case.set_item(1, item, case.items.get((1, item), 0) + 1)

    frames = case.uniform_frames(8)
    free = 0
    for before, after, offset in SWAPS:
        first = -(-(free + case.commit_delay(0) + 16 - case.phase_zero(0)) // 8)
        while len(frames) < first - before:
            frames.append(nonzero_shower(case))
        if len(frames) != first - before:
            case.error(f"the zero frames before swap {len(frames)} are misplaced")
        frames += case.constant_frames(before + after, 0)
        frames += [nonzero_shower(case) for _ in range(4)]
        commit = case.phase_zero(first) + offset
        free = case.write_at(commit, CONTROL, 0x01).end
        case.expect(commit, "commit", CONTROL)
        case.expect(case.phase_zero(first), "phase0")
    end = -(-(free + 200 - case.phase_zero(0)) // 8)
    frames += [case.shower_frames(1)[0] for _ in range(end - len(frames))]
    case.add_frames(frames)

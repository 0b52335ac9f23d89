"""One nonzero channel walking over every channel while each lane in turn runs one word early, at deskew 1."""

import numpy as np

import bae_model

SEED = 8414
BUILDS = ("large",)
LEAD_FRAMES = 8
LANE_DESKEW = 0x0015

# Delay 0 finishes a frame one raw word before any delay from 1 to 31, so
# the lane at 0 is early and takes deskew 1
EARLY_SETS = ([0, 1, 31], [5, 0, 20], [17, 9, 0])

# Cycles from a fast RESET to the first walk frame, with the lanes relocked
RELOCK_CYCLES = 200


def single(build, channel, value):
    frame = np.zeros(build.channels, dtype=np.int64)
    frame[channel] = value
    return frame


def walk(case):
    """Every channel with a zero frame after it, then every channel back to back in reverse order."""
    build = case.build
    frames = []
    for channel in range(build.channels):
        frames += [single(build, channel, case.random.integers(256, 4096))] + case.constant_frames(1, 0)
    for channel in reversed(range(build.channels)):
        frames.append(single(build, channel, case.random.integers(256, 4096)))
    return frames + case.constant_frames(4, 0)


def build(case):
    build = case.build
    case.delays = list(EARLY_SETS[0])
    frames = case.uniform_frames(LEAD_FRAMES) + case.constant_frames(2, 0)

    # Each walk runs while LANE_DESKEW is read back. New delays are set while
    # the frame path is held by a fast RESET, so every lane relocks.
    free = case.read_transfer(case.phase_zero(len(frames)), LANE_DESKEW).end
    frames += walk(case)
    for delays in EARLY_SETS[1:]:
        reset = case.fcmd(max(free, case.phase_zero(len(frames))), "RESET")
        for lane, bits in enumerate(delays):
            case.lane_delay(reset + 8, lane, bits)
        restart = -(-(reset + RELOCK_CYCLES - case.phase_zero(0)) // 8)
        frames += case.constant_frames(restart - len(frames), 0)
        free = case.read_transfer(case.phase_zero(len(frames)), LANE_DESKEW).end
        frames += walk(case)
    end = -(-(max(free, case.phase_zero(len(frames))) + 100 - case.phase_zero(0)) // 8)
    frames += case.constant_frames(max(0, end - len(frames)), 0)
    case.add_frames(frames)

    # Weights under which every single channel shows in the latents
    singles = [frame for frame in frames[LEAD_FRAMES:] if np.any(frame)]
    for _ in range(50):
        case.random_bank(0, calib_range=(0, 0), frames=singles)
        view = bae_model.BankView(build, [case.items.get((0, item), 0) for item in range(build.items)])
        if all(np.any(bae_model.encode(build, view, frame)) for frame in singles):
            return
    case.error("no bank shows every single channel")

"""A lane knocked out of lock while the only deposits sit in it, so its zeroed frames give zero latents."""

import numpy as np

import bae_model

SEED = 8010
LEAD_FRAMES = 8

# Lanes start 8 bits late. A move to 20 bits keeps every word in the same
# cycle, so the lane loses lock and slips to its new offset without moving
# the frame timing.
START_DELAY = 8
MOVED_DELAY = 20
SETTLE = 600


def lane_frame(case, lane):
    channels = slice(bae_model.CHANNELS_PER_LANE * lane, bae_model.CHANNELS_PER_LANE * (lane + 1))
    frame = np.zeros(case.build.channels, dtype=np.int64)
    frame[channels] = case.shower_frames(1)[0][channels]
    if not np.any(frame):
        frame[channels.start + case.random.integers(0, bae_model.CHANNELS_PER_LANE)] = case.random.integers(256, 4096)
    return frame


def build(case):
    build = case.build
    case.delays = [START_DELAY] * build.lanes
    case.random_bank(0, calib_range=(0, 1), frames=case.shower_frames(64))

    # Each lane moves and later moves back, with deposits in it alone from
    # a little before the move until it has settled again
    kinds = {}
    cycle = 300
    for lane in range(build.lanes):
        for delay in (MOVED_DELAY, START_DELAY):
            case.lane_delay(cycle, lane, delay)
            first = (cycle - case.phase_zero(0)) // 8 - 4
            for index in range(first, first + SETTLE // 8):
                kinds[index] = lane
            cycle += SETTLE

    count = -(-(cycle + 200 - case.phase_zero(0)) // 8) + 1
    frames = case.uniform_frames(LEAD_FRAMES)
    for index in range(LEAD_FRAMES, count):
        frames.append(lane_frame(case, kinds[index]) if index in kinds else case.shower_frames(1)[0])
    case.add_frames(frames)

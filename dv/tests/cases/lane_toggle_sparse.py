"""A lane disabled and enabled again during sparse traffic that sits in that lane around each change."""

import numpy as np

import bae_model

SEED = 7606
LEAD_FRAMES = 8
LANE_ENABLE = 0x0013
STICKY = 0x0012

# Lane, whether it is enabled afterwards, and the commit phase against the
# frame it is aimed at. A commit at phase 0 leaves that frame on the old
# enables, a commit in the cycle before phase 0 moves that frame to the new.
CHANGES = {
    "large": ((1, False, 0), (1, True, -1), (0, False, 3), (0, True, 0), (2, False, -1), (2, True, 5)),
    "small": ((0, False, 0), (0, True, -1), (0, False, 3), (0, True, 0)),
}

# Frames around each aimed frame whose deposits sit in the changed lane only
AROUND = 3


def lane_frame(case, lane):
    """A shower frame cut down to one lane, with at least one deposit."""
    channels = slice(bae_model.CHANNELS_PER_LANE * lane, bae_model.CHANNELS_PER_LANE * (lane + 1))
    frame = np.zeros(case.build.channels, dtype=np.int64)
    frame[channels] = case.shower_frames(1)[0][channels]
    if not np.any(frame):
        frame[channels.start + case.random.integers(0, bae_model.CHANNELS_PER_LANE)] = case.random.integers(1, 4096)
    return frame


def build(case):
    build = case.build
    case.i2c_timing = (32, 17, 0, 1)
    case.random_bank(0, calib_range=(0, 3), frames=case.shower_frames(64))
    full = (1 << build.lanes) - 1
    mask = full
    kinds = {}
    free = 0
    for lane, enabled, phase in CHANGES[build.name]:
        aimed = -(-(free + case.commit_delay(0) + 16 - case.phase_zero(0)) // 8)
        commit = case.phase_zero(aimed) + phase
        mask = mask | (1 << lane) if enabled else mask & ~(1 << lane)
        transfer = case.lane_enable_transfer(commit - case.commit_delay(0), mask)
        case.expect(commit, "commit", LANE_ENABLE)
        case.expect(case.phase_zero(aimed), "phase0")
        free = transfer.end
        for index in range(aimed - AROUND, aimed + AROUND + 1):
            kinds[index] = lane
    free = case.read_transfer(free, STICKY).end

    count = -(-(free + 200 - case.phase_zero(0)) // 8) + 1
    frames = case.uniform_frames(LEAD_FRAMES)
    for index in range(LEAD_FRAMES, count):
        frames.append(lane_frame(case, kinds[index]) if index in kinds else case.shower_frames(1)[0])
    case.add_frames(frames)

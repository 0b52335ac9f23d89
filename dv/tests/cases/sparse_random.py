"""Random frames of every sparsity, from empty to full, with sample values at bit edges, through two banks swapped in turn."""

import numpy as np

import bae_model

SEED = 8212
LEAD_FRAMES = 8
CONTROL = 0x0010
SWAPS = 5

# Sample values at bit edges, besides uniform ones
EDGE_SAMPLES = (1, 2, 3, 127, 128, 255, 256, 0x7FF, 0x800, 0xFFE, 0xFFF)


def sample(case):
    if case.random.random() < 0.5:
        return int(case.random.choice(EDGE_SAMPLES))
    return int(case.random.integers(1, 4096))


def sparse_frame(case):
    """A frame with 0 to 4 nonzero channels, a shower, a full frame or a frame of one value everywhere."""
    build = case.build
    kind = case.random.random()
    if kind < 0.6:
        frame = np.zeros(build.channels, dtype=np.int64)
        count = int(case.random.choice([0, 0, 1, 1, 1, 2, 3, 4]))
        for channel in case.random.choice(build.channels, count, replace=False):
            frame[channel] = sample(case)
        return frame
    if kind < 0.8:
        return case.shower_frames(1)[0]
    if kind < 0.9:
        return case.uniform_frames(1)[0]
    return np.full(build.channels, sample(case), dtype=np.int64)


def build(case):
    build = case.build

    # Bank 0 random, bank 1 with most weights at zero and the rest at the ends
    case.random_bank(0, calib_range=(0, 2), frames=case.shower_frames(64))
    conv = case.random.choice([-32, 0, 0, 0, 31], (build.filters, bae_model.TAPS))
    dense = case.random.choice([-32, -1, 0, 0, 0, 0, 1, 31], (build.latents, build.conv_outputs))
    case.set_bank(1, case.random.integers(0, 3, build.channels), conv, dense, 3, 6)

    frames = case.uniform_frames(LEAD_FRAMES)
    free = 0
    for _ in range(SWAPS):
        first = -(-(free + case.commit_delay(0) + 16 - case.phase_zero(0)) // 8)
        frames += [sparse_frame(case) for _ in range(first - len(frames))]
        commit = case.phase_zero(first) - 1 - int(case.random.integers(0, 8))
        free = case.write_at(commit, CONTROL, 0x01).end
        case.expect(commit, "commit", CONTROL)
        case.expect(case.phase_zero(first), "phase0")
    frames += [sparse_frame(case) for _ in range(-(-(free + 200 - case.phase_zero(0)) // 8) - len(frames))]
    case.add_frames(frames)

"""Single activations whose conv sums sit on the rounding and clamping edges, at every conv position, on two dense shifts."""

import numpy as np

import bae_model

SEED = 8111
LEAD_FRAMES = 8
CONTROL = 0x0010
CONV_SHIFT = 4
CENTER = 4

# Centre weights by filter. With a conv shift of 4 the samples below give
# sums on both sides of 8 (half a count), 24 (one and a half), 4,088 (the
# clamp at 255) and 0 for the negative weights.
CENTER_WEIGHTS = {"large": (1, 17, 31, -1, -32, 2, 5, 16), "small": (1, 17, 16, -32)}
SAMPLES = (3, 4, 7, 8, 23, 24, 240, 241, 255)


def center_channels(build):
    """The channel at the centre tap of every conv position, which no other position reads."""
    return [2 * row * build.map_width + 2 * column
            for row in range(build.conv_height) for column in range(build.conv_width)]


def edge_bank(case, bank, dense_shift):
    build = case.build
    conv = case.random.integers(-32, 32, (build.filters, bae_model.TAPS))
    conv[:, CENTER] = CENTER_WEIGHTS[build.name]
    dense = case.random.integers(-32, 32, (build.latents, build.conv_outputs))
    case.set_bank(bank, np.zeros(build.channels, dtype=np.int64), conv, dense, CONV_SHIFT, dense_shift)


def edge_frames(case):
    frames = []
    for channel in center_channels(case.build):
        for sample in SAMPLES:
            frame = np.zeros(case.build.channels, dtype=np.int64)
            frame[channel] = sample
            frames += [frame] + case.constant_frames(1, 0)
    return frames


def build(case):
    # Bank 0 passes the dense sums unrounded, bank 1 rounds them by one bit,
    # so odd sums of either sign land on a half count
    edge_bank(case, 0, 0)
    edge_bank(case, 1, 1)
    frames = case.uniform_frames(LEAD_FRAMES) + edge_frames(case)

    first = max(len(frames) + 1, -(-(case.commit_delay(0) + 8 - case.phase_zero(0)) // 8))
    frames += case.constant_frames(first - len(frames), 0)
    case.write_at(case.phase_zero(first) - 1, CONTROL, 0x01)
    case.expect(case.phase_zero(first) - 1, "commit", CONTROL)
    case.expect(case.phase_zero(first), "phase0")
    frames += edge_frames(case)
    case.add_frames(frames + case.constant_frames(6, 0))

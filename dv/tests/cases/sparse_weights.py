"""Mostly zero weights, bank 1 nonzero where bank 0 is zero, swapped under dense, sparse and single-channel frames."""

import numpy as np

import bae_model

SEED = 7808
LEAD_FRAMES = 8
CONTROL = 0x0010
ZERO_SHARE = 0.7


def sparse_weights(case, shape, mask):
    """Weights drawn from the ends and the middle of the range where mask is set, zero elsewhere."""
    values = case.random.choice([-32, -31, -1, 1, 30, 31, -17, 16], shape)
    return np.where(mask, values, 0)


def sparse_banks(case):
    build = case.build
    conv_shape = (build.filters, bae_model.TAPS)
    dense_shape = (build.latents, build.conv_outputs)
    conv_mask = case.random.random(conv_shape) >= ZERO_SHARE
    dense_mask = case.random.random(dense_shape) >= ZERO_SHARE

    # A whole filter, a whole latent and a whole conv output at zero in bank 0
    conv_mask[1] = False
    dense_mask[2] = False
    dense_mask[:, 5] = False
    calib = case.random.integers(0, 3, build.channels)
    samples = case.uniform_frames(8) + case.shower_frames(24)
    for bank, conv_used, dense_used in ((0, conv_mask, dense_mask), (1, ~conv_mask, ~dense_mask)):
        conv = sparse_weights(case, conv_shape, conv_used)
        dense = sparse_weights(case, dense_shape, dense_used)
        sums = [bae_model.convolve(build, bae_model.calibrate(frame, calib), conv) for frame in samples]
        conv_shift = case.fitting_shift(np.concatenate(sums), 200)
        dense_sums = [bae_model.dense_layer(bae_model.requantize_conv(values, conv_shift), dense) for values in sums]
        dense_shift = case.fitting_shift(np.abs(np.concatenate(dense_sums)), 90)
        case.set_bank(bank, calib, conv, dense, conv_shift, dense_shift)


def traffic(case, count):
    """Uniform, full-scale, shower, single-channel and zero frames in a shuffled mix."""
    build = case.build
    frames = []
    while len(frames) < count:
        kind = case.random.integers(0, 5)
        if kind == 0:
            frames += case.uniform_frames(1)
        elif kind == 1:
            frames += case.constant_frames(1, 0xFFF)
        elif kind == 2:
            frames += case.shower_frames(2)
        elif kind == 3:
            frame = np.zeros(build.channels, dtype=np.int64)
            frame[case.random.integers(0, build.channels)] = case.random.integers(1, 4096)
            frames.append(frame)
        else:
            frames += case.constant_frames(case.random.integers(1, 4), 0)
    return frames[:count]


def build(case):
    sparse_banks(case)

    # Swap to bank 1 and back, each in the cycle before a phase 0
    frames = case.uniform_frames(LEAD_FRAMES)
    free = 0
    for _ in range(2):
        first = -(-(free + case.commit_delay(0) + 16 - case.phase_zero(0)) // 8)
        frames += traffic(case, first - len(frames))
        free = case.write_at(case.phase_zero(first) - 1, CONTROL, 0x01).end
        case.expect(case.phase_zero(first) - 1, "commit", CONTROL)
        case.expect(case.phase_zero(first), "phase0")
    frames += traffic(case, -(-(free + 200 - case.phase_zero(0)) // 8) - len(frames))
    case.add_frames(frames)

"""Sparse frames after long zero runs through weights at both ends of the range, so sums reach both extremes."""

import numpy as np

import bae_model

SEED = 7404
LEAD_FRAMES = 8
FULL = 0xFFF
CONTROL = 0x0010
ZERO_RUNS = (1, 2, 3, 5, 8, 13, 21, 40, 64)


def extreme_weights(case, alternate_filters):
    """Conv filters all +31, or alternately all +31 and all -32, and dense rows alternately all +31 and all -32.

    The last two dense rows take random ends of the range."""
    build = case.build
    signs = np.arange(build.filters)[:, None] % 2 if alternate_filters else np.zeros((build.filters, 1))
    conv = np.where(signs == 0, 31, -32) * np.ones(bae_model.TAPS, dtype=np.int64)
    dense = np.where(np.arange(build.latents)[:, None] % 2 == 0, 31, -32) * np.ones(build.conv_outputs,
                                                                                       dtype=np.int64)
    dense[-2:] = case.random.choice([-32, 31], (2, build.conv_outputs))
    return conv, dense


def burst(case):
    """What follows each run of zeros: full scale, one channel at full scale, a shower, a sum of only ones."""
    build = case.build
    single = np.zeros(build.channels, dtype=np.int64)
    single[case.random.integers(0, build.channels)] = FULL
    one = np.zeros(build.channels, dtype=np.int64)
    one[case.random.integers(0, build.channels)] = 1
    return [np.full(build.channels, FULL, dtype=np.int64), single] + case.shower_frames(1) + [one]


def pass_frames(case):
    frames = []
    for length in ZERO_RUNS:
        frames += case.constant_frames(length, 0) + burst(case)
    return frames


def bank_latents(case, bank, frame):
    view = bae_model.BankView(case.build, [case.items.get((bank, item), 0) for item in range(case.build.items)])
    return bae_model.encode(case.build, view, frame)


def build(case):
    build = case.build
    calib = np.zeros(build.channels, dtype=np.int64)

    # Bank 0 shows the dense sums at full scale without clamping (the largest
    # sums, 96 x 255 x 31 and 96 x 255 x -32, are 93 and -96 after 13 bits).
    # Bank 1 drives half the conv sums to their negative end and clamps the
    # latents both ways.
    case.set_bank(0, calib, *extreme_weights(case, False), 0, 13)
    case.set_bank(1, calib, *extreme_weights(case, True), 0, 0)

    frames = case.uniform_frames(LEAD_FRAMES) + pass_frames(case)
    first = max(len(frames) + 1, -(-(case.commit_delay(0) + 8 - case.phase_zero(0)) // 8))
    frames += case.shower_frames(first - 1 - len(frames)) + case.constant_frames(1, 0)
    case.write_at(case.phase_zero(first) - 1, CONTROL, 0x01)
    case.expect(case.phase_zero(first) - 1, "commit", CONTROL)
    case.expect(case.phase_zero(first), "phase0")
    frames += pass_frames(case)
    case.add_frames(frames + case.constant_frames(6, 0))

    full = np.full(build.channels, FULL, dtype=np.int64)
    latents = bank_latents(case, 1, full)
    if latents.max() != 127 or latents.min() != -128:
        case.error("bank 1 does not clamp the full-scale latents both ways")
    if not np.any(bank_latents(case, 0, full)):
        case.error("bank 0 gives zero latents at full scale")

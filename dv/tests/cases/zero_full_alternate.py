"""Frames alternating between all zero and full scale, in runs, by lane and by checkerboard, on two extreme banks."""

import numpy as np

import bae_model

SEED = 7303
LEAD_FRAMES = 8
FULL = 0xFFF
CONTROL = 0x0010
RUNS = (1, 2, 3, 5, 8)


def pattern(case):
    """One pass of the patterns, every full frame next to a zero or nearly zero one."""
    build = case.build
    zero = np.zeros(build.channels, dtype=np.int64)
    full = np.full(build.channels, FULL, dtype=np.int64)
    frames = []

    # Zero and full frames in turn, then runs of each
    for _ in range(16):
        frames += [zero, full]
    for length in RUNS:
        frames += [zero] * length + [full] * length

    # One lane at full scale, the others zero
    for lane in range(build.lanes):
        frame = zero.copy()
        frame[bae_model.CHANNELS_PER_LANE * lane:bae_model.CHANNELS_PER_LANE * (lane + 1)] = FULL
        frames += [zero, frame, frame, zero]

    # Checkerboard and its inverse, so that every channel toggles in every frame
    board = (np.indices((build.map_height, build.map_width)).sum(axis=0) % 2).reshape(-1)
    for _ in range(4):
        frames += [board * FULL, (1 - board) * FULL]

    # Full scale next to frames of ones
    ones = np.ones(build.channels, dtype=np.int64)
    for _ in range(4):
        frames += [ones, full]
    return frames + [zero] * 4


def bank_latents(case, bank, frame):
    view = bae_model.BankView(case.build, [case.items.get((bank, item), 0) for item in range(case.build.items)])
    return bae_model.encode(case.build, view, frame)


def build(case):
    # Bank 0 saturates the conv layer and shows part of the latents, bank 1
    # rounds the conv sums by 3 bits and saturates every latent
    case.extreme_bank(0, conv_shift=0, dense_shift=11)
    case.extreme_bank(1, conv_shift=3, dense_shift=0)
    frames = case.uniform_frames(LEAD_FRAMES) + pattern(case)

    # Swap in the cycle before the phase 0 of a full frame that follows a
    # zero frame, after the bus has had time for the transfer
    first = -(-(case.commit_delay(0) + 8 - case.phase_zero(0)) // 8)
    while len(frames) < first - 1:
        frames += pattern(case)[:2]
    frames = frames[:first - 1] + [case.constant_frames(1, 0)[0]]
    case.write_at(case.phase_zero(first) - 1, CONTROL, 0x01)
    case.expect(case.phase_zero(first) - 1, "commit", CONTROL)
    case.expect(case.phase_zero(first), "phase0")
    frames += pattern(case)[1:]
    case.add_frames(frames + case.constant_frames(6, 0))

    full = np.full(case.build.channels, FULL, dtype=np.int64)
    if not (np.any(bank_latents(case, 0, full)) and np.any(bank_latents(case, 1, full))):
        case.error("full-scale frames give zero latents")

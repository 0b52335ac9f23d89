"""Weights of -32 and +31 alternating by filter and by latent, full-scale and mixed frames, a swap to the opposite signs."""

import numpy as np

import bae_model

SEED = 7311
FULL = 0xFFF
CONTROL = 0x0010

# Bank 0 clamps every conv output and latent. Bank 1 rounds the conv sums so
# that one, two or more full taps give different activations. Its dense
# shift is the one that puts the most negative sums exactly half way between
# two latents, where a floor and a rounding of the magnitude differ, while at
# least IN_RANGE of the latents stay clear of the clamp.
CONV_SHIFT_ROUNDED = 6
IN_RANGE = 0.9


def patterns(case):
    """Frames of zero and full-scale channels only."""
    build = case.build
    zero = np.zeros((build.map_height, build.map_width), dtype=np.int64)
    full = zero + FULL
    frames = [full, full, zero, full]

    # Checkerboards, rows, columns, halves and quarters
    board = np.indices(zero.shape).sum(axis=0) % 2
    frames += [board * FULL, (1 - board) * FULL]
    for row in range(build.map_height):
        frame = zero.copy()
        frame[row] = FULL
        frames.append(frame)
    for column in range(build.map_width):
        frame = zero.copy()
        frame[:, column] = FULL
        frames.append(frame)
    half_height, half_width = build.map_height // 2, build.map_width // 2
    for rows in (slice(0, half_height), slice(half_height, None)):
        for columns in (slice(0, half_width), slice(half_width, None), slice(None)):
            frame = zero.copy()
            frame[rows, columns] = FULL
            frames += [frame, full - frame]

    # Single channels at the corners and inside, and their inverses
    for y, x in ((0, 0), (0, build.map_width - 1), (build.map_height - 1, 0),
                 (build.map_height - 1, build.map_width - 1), (1, 1), (2, 3)):
        frame = zero.copy()
        frame[y, x] = FULL
        frames += [frame, full - frame]

    # Random masks from sparse to dense
    for density in (0.1, 0.25, 0.5, 0.75, 0.9):
        frames.append(np.where(case.random.random(zero.shape) < density, FULL, 0))
    return [frame.reshape(-1) for frame in frames]


def bank_latents(case, bank, frames):
    view = case.bank_view(bank)
    return np.array([bae_model.encode(case.build, view, frame) for frame in frames])


def build(case):
    mixed = patterns(case)

    # Dense shift of bank 1 from its sums over the patterns
    case.alternating_bank(1, -1, CONV_SHIFT_ROUNDED, 0)
    view = case.bank_view(1)
    sums = np.concatenate([bae_model.dense_layer(bae_model.requantize_conv(
        bae_model.convolve(case.build, bae_model.calibrate(frame, view.calib), view.conv), view.conv_shift),
        view.dense) for frame in mixed])
    dense_shift, halves = None, -1
    for shift in range(1, 32):
        rounded = bae_model.round_shift(sums, shift)
        if np.mean((rounded > -128) & (rounded < 127)) < IN_RANGE:
            continue
        count = np.sum((sums < 0) & (sums % (1 << shift) == 1 << (shift - 1)) & (rounded > -128))
        if count > halves:
            dense_shift, halves = shift, count
    if not halves:
        case.error("no dense shift puts a negative sum half way between two latents")
    case.alternating_bank(0, 1, 0, 0)
    case.alternating_bank(1, -1, CONV_SHIFT_ROUNDED, dense_shift)

    # The swap commits in the cycle before the phase 0 of a full-scale frame
    # that follows another, so the signs flip between two equal frames
    first = -(-(case.commit_delay(0) + 8 - case.phase_zero(0)) // 8)
    frames = []
    while len(frames) < first - 1:
        frames += mixed
    full = case.constant_frames(1, FULL)[0]
    frames = frames[:first - 1] + [full, full] + mixed + [full] + case.constant_frames(2, 0)
    case.write_at(case.phase_zero(first) - 1, CONTROL, 0x01)
    case.expect(case.phase_zero(first) - 1, "commit", CONTROL)
    case.expect(case.phase_zero(first), "phase0")
    case.add_frames(frames)

    # Both signs on each bank, and bank 1 not all clamped
    for bank in (0, 1):
        latents = bank_latents(case, bank, mixed)
        if not (np.any(latents < 0) and np.any(latents > 0)):
            case.error(f"bank {bank} does not give latents of both signs")
    latents = bank_latents(case, 1, mixed)
    if np.all((latents == 0) | (latents == -128) | (latents == 127)):
        case.error("bank 1 gives only zero or clamped latents")

"""Weights of -32 and +31 alternating by filter and by latent, at conv and dense shifts of 31 and 0, with a swap."""

import numpy as np

import bae_model

SEED = 7312
FULL = 0xFFF
CONTROL = 0x0010
SHIFT_MAX = 31


def build(case):
    build = case.build

    # Bank 0 rounds the largest conv sums by the maximum shift, and bank 1
    # with the opposite signs the largest dense sums. Both give zero latents,
    # so a rounding addition that wraps or a shift that keeps the sign shows.
    case.alternating_bank(0, 1, SHIFT_MAX, 0)
    case.alternating_bank(1, -1, 0, SHIFT_MAX)

    # Full-scale frames with a few zero and half-full ones
    zero = np.zeros(build.channels, dtype=np.int64)
    full = zero + FULL
    half = np.where(np.arange(build.channels) % build.map_width < build.map_width // 2, FULL, 0)
    mixed = [full, full, full, zero, full, half, full, FULL - half]

    # Swap in the cycle before the phase 0 of a full-scale frame
    first = -(-(case.commit_delay(0) + 8 - case.phase_zero(0)) // 8)
    frames = []
    while len(frames) < first:
        frames += mixed
    frames = frames[:first] + [full]
    free = case.write_at(case.phase_zero(first) - 1, CONTROL, 0x01).end
    case.expect(case.phase_zero(first) - 1, "commit", CONTROL)
    case.expect(case.phase_zero(first), "phase0")
    case.add_frames(frames)
    case.extend_frames(lambda count: (mixed * count)[:count], free + 100)

    # The sums that the maximum shifts meet
    conv_view, dense_view = case.bank_view(0), case.bank_view(1)
    conv_sums = bae_model.convolve(build, bae_model.calibrate(full, conv_view.calib), conv_view.conv)
    dense_sums = bae_model.dense_layer(bae_model.requantize_conv(bae_model.convolve(
        build, bae_model.calibrate(full, dense_view.calib), dense_view.conv), dense_view.conv_shift), dense_view.dense)
    if not (conv_sums.max() > 0 > conv_sums.min() and dense_sums.max() > 0 > dense_sums.min()):
        case.error("the full-scale frame does not give conv and dense sums of both signs")

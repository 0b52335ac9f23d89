"""The same sparse frame over and over while banks that differ in one conv weight and one dense weight are swapped in turn."""

import numpy as np

import bae_model

SEED = 8313
CONTROL = 0x0010
SWAPS = 4
CENTER = 4
SAMPLE = 5

# Commit phases of the swaps against the phase 0 they aim at
COMMIT_OFFSETS = (-1, -4, -1, -8)


def build(case):
    build = case.build
    calib = np.zeros(build.channels, dtype=np.int64)
    conv = case.random.integers(-32, 32, (build.filters, bae_model.TAPS))
    conv[:, CENTER] = case.random.integers(1, 32, build.filters)
    dense = case.random.integers(-32, 32, (build.latents, build.conv_outputs))

    # One channel at the centre of conv position 0, so every filter has one
    # positive output there and nothing else
    frame = np.zeros(build.channels, dtype=np.int64)
    frame[0] = SAMPLE
    sums = bae_model.dense_layer(bae_model.requantize_conv(bae_model.convolve(build, frame, conv), 0), dense)
    dense_shift = case.fitting_shift(np.abs(sums), 90)
    case.set_bank(0, calib, conv, dense, 0, dense_shift)

    # Bank 1 differs in the centre weight of filter 1 and in the weight of
    # latent 2 on filter 0 at position 0
    changed_conv = conv.copy()
    changed_conv[1, CENTER] = 32 - conv[1, CENTER]
    changed_dense = dense.copy()
    changed_dense[2, 0] = -1 - dense[2, 0]
    case.set_bank(1, calib, changed_conv, changed_dense, 0, dense_shift)

    # Each difference alone must change the latents
    for conv_weights, dense_weights in ((changed_conv, dense), (conv, changed_dense)):
        outputs = bae_model.requantize_conv(bae_model.convolve(build, frame, conv_weights), 0)
        latents = bae_model.requantize_latent(bae_model.dense_layer(outputs, dense_weights), dense_shift)
        if np.array_equal(latents, bae_model.requantize_latent(sums, dense_shift)):
            case.error("a difference between the banks does not show in the latents")

    free = 0
    for offset in COMMIT_OFFSETS[:SWAPS]:
        first = -(-(free + case.commit_delay(0) + 16 - case.phase_zero(0)) // 8)
        commit = case.phase_zero(first) + offset
        free = case.write_at(commit, CONTROL, 0x01).end
        case.expect(commit, "commit", CONTROL)
    count = -(-(free + 200 - case.phase_zero(0)) // 8) + 1
    case.add_frames(case.uniform_frames(4) + [frame] * (count - 4))

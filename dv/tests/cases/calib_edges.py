"""One channel at a time at the edges of its calibration shift, and samples whose low byte is zero."""

import numpy as np

import bae_model

SEED = 7707
LEAD_FRAMES = 8
SAMPLE_MAX = 0xFFF


def edge_values(shift):
    """Samples whose activations sit at the edges for a shift, each at most 0xFFF."""
    step = 1 << shift
    values = [step, 128 * step, 255 * step + step - 1, 256 * step, 0x100, 0x800]
    if shift:
        values.append(step - 1)
    return sorted({min(SAMPLE_MAX, value) for value in values})


def build(case):
    build = case.build

    # Every shift appears in every lane, and neighbouring channels differ
    calib = np.arange(build.channels) * 3 % 8
    frames = case.uniform_frames(LEAD_FRAMES) + case.constant_frames(2, 0)
    walked = []
    for channel in range(build.channels):
        for value in edge_values(int(calib[channel])):
            frame = np.zeros(build.channels, dtype=np.int64)
            frame[channel] = value
            walked.append(frame)
            frames += [frame] + case.constant_frames(1, 0)
    case.add_frames(frames + case.constant_frames(6, 0))

    # Conv weights drive every tap up in one filter and down in another;
    # no conv shift, so one count of activation still shows
    for _ in range(100):
        conv = case.random.integers(-32, 32, (build.filters, bae_model.TAPS))
        for tap in range(bae_model.TAPS):
            conv[tap % build.filters, tap] = case.random.integers(8, 32)
            conv[(tap + 1) % build.filters, tap] = case.random.integers(-32, 0)
        dense = case.random.integers(-32, 32, (build.latents, build.conv_outputs))
        activations = [bae_model.calibrate(frame, calib) for frame in walked]
        sums = [bae_model.dense_layer(bae_model.requantize_conv(bae_model.convolve(build, values, conv), 0), dense)
                for values in activations]
        dense_shift = case.fitting_shift(np.abs(np.concatenate(sums)), 100)
        shown = [np.any(bae_model.requantize_latent(values, dense_shift)) == np.any(active)
                 for values, active in zip(sums, activations)]
        if all(shown):
            case.set_bank(0, calib, conv, dense, 0, dense_shift)
            return
    case.error("no bank shows every nonzero activation")

"""One nonzero channel walking over every channel of every lane, one frame each, between zero frames."""

import numpy as np

import bae_model

SEED = 7101
LEAD_FRAMES = 8
TAIL_FRAMES = 6
LONG_GAP = 24

# Each walk: sample values and the zero frames after every walk frame
WALKS = (("full", 1), ("small", 0), ("random", 2))


def single(build, channel, value):
    frame = np.zeros(build.channels, dtype=np.int64)
    frame[channel] = value
    return frame


def walk_frames(case, kind):
    channels = list(range(case.build.channels))
    if kind == "full":
        return [single(case.build, channel, 0xFFF) for channel in channels]
    if kind == "small":
        return [single(case.build, channel, case.random.integers(1, 9)) for channel in reversed(channels)]
    return [single(case.build, channel, case.random.integers(1, 4096)) for channel in channels]


def edge_channels(build):
    """First and last channel of every lane, and the corners of the map."""
    ends = set()
    for lane in range(build.lanes):
        ends |= {bae_model.CHANNELS_PER_LANE * lane, bae_model.CHANNELS_PER_LANE * (lane + 1) - 1}
    ends |= {build.map_width - 1, build.channels - build.map_width}
    return sorted(ends)


def walk_bank(case, frames):
    """Weights under which every walk frame shows in the latents, without calibration shift."""
    build = case.build
    for _ in range(100):
        conv = case.random.integers(-32, 32, (build.filters, bae_model.TAPS))

        # Every tap drives at least one filter up and one down
        for tap in range(bae_model.TAPS):
            conv[tap % build.filters, tap] = case.random.integers(1, 32)
            conv[(tap + 1) % build.filters, tap] = case.random.integers(-32, 0)
        dense = case.random.integers(-32, 32, (build.latents, build.conv_outputs))
        sums = [bae_model.dense_layer(bae_model.requantize_conv(
                    bae_model.convolve(build, np.minimum(255, frame), conv), 0), dense) for frame in frames]
        dense_shift = case.fitting_shift(np.abs(np.concatenate(sums)), 90)
        latents = [bae_model.requantize_latent(values, dense_shift) for values in sums]
        if all(np.any(values) for values in latents):
            case.set_bank(0, np.zeros(build.channels, dtype=np.int64), conv, dense, 0, dense_shift)
            return
    case.error("no bank shows every walk frame")


def build(case):
    frames = case.uniform_frames(LEAD_FRAMES) + case.constant_frames(4, 0)
    walked = []
    for kind, gap in WALKS:
        for frame in walk_frames(case, kind):
            frames.append(frame)
            walked.append(frame)
            frames.extend(case.constant_frames(gap, 0))
        frames.extend(case.constant_frames(4, 0))

    # Lane ends and map corners after long runs of zero frames
    for channel in edge_channels(case.build):
        frames.extend(case.constant_frames(LONG_GAP, 0))
        frames.append(single(case.build, channel, case.random.integers(1, 4096)))
        walked.append(frames[-1])
    case.add_frames(frames + case.constant_frames(TAIL_FRAMES, 0))
    walk_bank(case, walked)

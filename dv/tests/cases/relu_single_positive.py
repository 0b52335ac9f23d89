"""Frames with all conv sums negative next to frames with one positive conv output, at every output in turn."""

import itertools

import numpy as np

import bae_model

SEED = 7202
LEAD_FRAMES = 8
CONTROL = 0x0010

# Conv weights of the four taps that are inside the map at every position
# (rows and columns 1 and 2 of the kernel), one row per filter. Each filter
# has inputs on which it alone is positive, and every filter sums to less
# than zero, so an even background drives every filter negative. The other
# five taps are -32. Found by a random search over the weight range.
CORE_TAPS = (4, 5, 7, 8)
CORE_WEIGHTS = {
    "large": ((-29, -14, 9, 11), (29, -16, -29, 12), (-19, 10, -27, 0), (-2, -19, 25, -31),
              (-23, 20, -25, -31), (1, -32, 20, -4), (-14, 14, -21, -16), (-3, -10, -10, 12)),
    "small": ((-12, -29, -19, 24), (25, -6, -26, -10), (9, -21, 1, -7), (-13, -20, 12, -14)),
}
CORE_VALUES = 8


def conv_weights(build):
    conv = np.full((build.filters, bae_model.TAPS), -32, dtype=np.int64)
    conv[:, list(CORE_TAPS)] = CORE_WEIGHTS[build.name]
    return conv


def isolating_inputs(conv):
    """Per filter, the core inputs on which that filter alone is positive, as (sum, inputs)."""
    core = conv[:, list(CORE_TAPS)]
    grid = np.array(list(itertools.product(range(CORE_VALUES), repeat=len(CORE_TAPS))))[1:]
    sums = grid @ core.T
    found = []
    for index in range(core.shape[0]):
        others = np.delete(sums, index, axis=1).max(axis=1)
        rows = np.flatnonzero((sums[:, index] > 0) & (others < 0))
        if rows.size == 0:
            raise ValueError(f"filter {index} cannot be isolated")
        found.append(sorted((int(sums[row, index]), tuple(grid[row])) for row in rows))
    return found


def conv_sums(build, frame, conv):
    return bae_model.convolve(build, np.minimum(255, frame), conv)


def negative_frame(case, conv):
    """Background on every channel that drives every conv sum below zero.

    The four core taps alone are negative too, so that clearing channels for
    a positive frame cannot lift another output above zero."""
    build = case.build
    core = np.zeros_like(conv)
    core[:, list(CORE_TAPS)] = conv[:, list(CORE_TAPS)]
    for _ in range(50):
        frame = case.random.integers(1, 256, build.channels)
        if conv_sums(build, frame, core).max() < 0:
            return frame
    return np.full(build.channels, case.random.integers(1, 256), dtype=np.int64)


def positive_frame(case, conv, output, inputs, scale):
    """A negative frame with one conv output's core set to inputs.

    The rest of its window is cleared, and with it the cores of the outputs
    above and to the left, which share those channels. Those outputs then see
    only their outer taps and stay at zero or below."""
    build = case.build
    filter_index, position = divmod(output, build.positions)
    row, column = divmod(position, build.conv_width)
    grid = negative_frame(case, conv).reshape(build.map_height, build.map_width)
    grid[max(0, 2 * row - 2):2 * row + 2, max(0, 2 * column - 2):2 * column + 2] = 0
    grid[2 * row:2 * row + 2, 2 * column:2 * column + 2] = np.array(inputs).reshape(2, 2) * scale
    frame = grid.reshape(-1)
    sums = conv_sums(build, frame, conv)
    if sums[output] <= 0 or np.delete(sums, output).max() > 0:
        raise ValueError(f"conv output {output} is not the only positive one")
    return frame


def bank_latents(case, bank, frame):
    view = bae_model.BankView(case.build, [case.items.get((bank, item), 0) for item in range(case.build.items)])
    return bae_model.encode(case.build, view, frame)


def build(case):
    build = case.build
    conv = conv_weights(build)
    inputs = isolating_inputs(conv)
    outputs = range(build.conv_outputs)

    # Bank 0 takes large activations, bank 1 activations of a few counts
    # with every latent the dense weight times the activation
    calib = np.zeros(build.channels, dtype=np.int64)
    case.set_bank(0, calib, conv, case.random.integers(-32, 32, (build.latents, build.conv_outputs)), 4, 6)
    case.set_bank(1, calib, conv, case.random.integers(-32, 32, (build.latents, build.conv_outputs)), 0, 0)

    frames = case.uniform_frames(LEAD_FRAMES)
    large = []
    for output in outputs:
        _, core = inputs[output // build.positions][-1]
        frames.append(negative_frame(case, conv))
        large.append(positive_frame(case, conv, output, core, 255 // max(core)))
        frames.append(large[-1])
    if not all(np.any(bank_latents(case, 0, frame)) for frame in large):
        case.error("a positive frame gives zero latents on bank 0")

    # Swap in the cycle before the phase 0 of the first frame on bank 1
    first = max(len(frames) + 1, -(-(case.commit_delay(0) + 8 - case.phase_zero(0)) // 8))
    while len(frames) < first:
        frames.append(negative_frame(case, conv))
    case.write_at(case.phase_zero(first) - 1, CONTROL, 0x01)
    case.expect(case.phase_zero(first) - 1, "commit", CONTROL)
    case.expect(case.phase_zero(first), "phase0")

    small = []
    for output in reversed(outputs):
        _, core = inputs[output // build.positions][0]
        small.append(positive_frame(case, conv, output, core, 1))
        frames.append(small[-1])
        frames.append(negative_frame(case, conv))

    # Back to back in a shuffled order, so that each frame follows one whose
    # positive output sits elsewhere
    for output in case.random.permutation(build.conv_outputs):
        _, core = inputs[output // build.positions][0]
        small.append(positive_frame(case, conv, output, core, 1))
        frames.append(small[-1])
    if not all(np.any(bank_latents(case, 1, frame)) for frame in small):
        case.error("a positive frame gives zero latents on bank 1")
    case.add_frames(frames + [negative_frame(case, conv) for _ in range(6)])

"""Latents set frame by frame to corner patterns, CRC values and payload words that look like headers."""

import numpy as np

import bae_model

SEED = 6230

CONTROL = 0x0010
FRAMES = 340

# Filter f passes one input of its window with weight 1, so that the conv
# outputs of filters 0 to 3 are the activations of every channel once
PASS_TAPS = ((1, 1), (1, 2), (2, 1), (2, 2))

# A payload word at this index lies inside the latents in both builds
PAYLOAD_WORDS = (3, 6)
FORCED_CRCS = (0x00, 0xFF, 0x80, 0x01, 0x07, 0xA5)


def output_channel(build, output):
    """Channel whose activation conv output output passes."""
    flt, position = divmod(output, build.positions)
    oy, ox = divmod(position, build.conv_width)
    ky, kx = PASS_TAPS[flt]
    return (2 * oy + ky - 1) * build.map_width + 2 * ox + kx - 1


def pass_bank(case, bank):
    """Latent j is activation(2j) - activation(2j + 1) of the conv outputs, clamped."""
    build = case.build
    conv = np.zeros((build.filters, bae_model.TAPS), dtype=np.int64)
    for flt, (ky, kx) in enumerate(PASS_TAPS):
        conv[flt, 3 * ky + kx] = 1
    dense = np.zeros((build.latents, build.conv_outputs), dtype=np.int64)
    for latent in range(build.latents):
        dense[latent, 2 * latent] = 1
        dense[latent, 2 * latent + 1] = -1
    case.set_bank(bank, np.zeros(build.channels, dtype=np.int64), conv, dense, 0, 0)


def frame_for(case, latents):
    """Channels that give the latents, with noise on the channels no latent reads."""
    build = case.build
    channels = case.random.integers(0, 4096, build.channels)
    for latent, value in enumerate(latents):
        plus, minus = value if isinstance(value, tuple) else (max(value, 0), max(-value, 0))
        channels[output_channel(build, 2 * latent)] = plus
        channels[output_channel(build, 2 * latent + 1)] = minus
    return channels


def latents_of_bits(build, bits):
    return [bae_model.to_signed(bae_model.bits_value(bits[24 + 8 * j:32 + 8 * j]), 8).item()
            for j in range(build.latents)]


def word_pattern(build, words, value):
    """Latents that put value into the given payload words and zeros elsewhere."""
    bits = [0] * (32 + 8 * build.latents)
    for word in words:
        first = word * build.link_width
        bits[first:first + build.link_width] = bae_model.number_bits(value, build.link_width)
    return latents_of_bits(build, bits)


def forced_crc(build, latents, bank, counter, crc):
    """The latents with the last one chosen so that the frame's CRC-8 is crc."""
    latents = list(latents)
    for value in range(-128, 128):
        latents[-1] = value
        if bae_model.bits_value(bae_model.frame_string(build, bank, 0, counter, latents)[-8:]) == crc:
            return latents
    raise ValueError(f"no last latent gives CRC {crc:#04x}")


def patterns(case):
    build = case.build
    count = build.latents
    sync = bae_model.START_HEADER << build.latents
    idle = build.idle_word
    result = [[0] * count, [127] * count, [-128] * count, [-1] * count, [0x55] * count, [-0x56] * count,
              [127, -128] * (count // 2), [-128, 127] * (count // 2)]
    result += [[bae_model.to_signed(1 << bit, 8).item()] * count for bit in range(8)]
    result += [[-128 if j == latent else 0 for j in range(count)] for latent in range(count)]
    for words in ((PAYLOAD_WORDS[0],), (PAYLOAD_WORDS[1],), PAYLOAD_WORDS, tuple(range(3, 7))):
        if all(24 <= word * build.link_width and (word + 1) * build.link_width <= 24 + 8 * count
               for word in words):
            result += [word_pattern(build, words, idle), word_pattern(build, words, sync),
                       word_pattern(build, words, (1 << build.link_width) - 1)]

    # Sums past the clamp, taken as two activations
    result.append([(255, 0)] * count)
    result.append([(0, 255)] * count)
    result.append([(200, 72), (72, 201)] * (count // 2))
    return result


def build(case):
    build = case.build
    pass_bank(case, 0)
    pass_bank(case, 1)

    # The lanes sit at offset 0, so the lock does not depend on the data
    case.add_frames(case.uniform_frames(FRAMES))
    lock = case.lane_events(0, 2, case.frame_cycle(8))[0]
    assert lock[1] == "lock"
    first = next(index for index in range(FRAMES) if case.phase_zero(index) > lock[0])
    case.expect(case.phase_zero(first), "phase0")

    # Bank 1 from the first phase 0 after the commit, so its header bit is set
    swap = case.write_transfer(20, CONTROL, 0x01)
    commit = swap.commits[0]
    case.expect(commit, "commit", CONTROL)

    shapes = patterns(case)
    frames = []
    for index in range(FRAMES):
        shape = shapes[index % len(shapes)]
        if index // len(shapes) % 2 == 1:
            bank = int(case.phase_zero(index) > commit)
            counter = (index - first) & 0xFFFF
            crc = FORCED_CRCS[index % len(FORCED_CRCS)]
            shape = forced_crc(build, [value if isinstance(value, int) else 0 for value in shape], bank,
                               counter, crc)
        frames.append(frame_for(case, shape))
    case.frames = frames
    case.cycles = case.traffic_end() + 100

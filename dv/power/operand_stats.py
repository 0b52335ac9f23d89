#!/usr/bin/env python3
"""Operand statistics of the conv and dense multipliers in the power window, from the model's frames of a checked run."""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "dv" / "model"))
import bae_model  # noqa: E402

# Ages of the RTL schedule (bae_pkg)
CONV_ISSUE_START = 9
DENSE_ISSUE_START = 12
STEPS = bae_model.WORDS_PER_FRAME


def tap_channel(build, position, tap):
    x = 2 * (position % build.conv_width) + tap % 3 - 1
    y = 2 * (position // build.conv_width) + tap // 3 - 1
    if x < 0 or y < 0 or x >= build.map_width or y >= build.map_height:
        return -1
    return y * build.map_width + x


class Frames:
    """Conv inputs, conv outputs and weights of every frame the model sent, keyed by its phase 0 cycle."""

    def __init__(self, block):
        self.build = block.build
        self.by_start = {}
        for frame, _ in block.frames_sent:
            view = block.store.view(frame.bank)
            inputs = bae_model.calibrate(frame.channels, view.calib)
            outputs = bae_model.requantize_conv(bae_model.convolve(self.build, inputs, view.conv), view.conv_shift)
            self.by_start[frame.start] = (inputs, outputs, view)

    def at(self, cycle, first_age):
        """Frame in the stage that starts at first_age, and its step, or None."""
        for step in range(STEPS):
            found = self.by_start.get(cycle - first_age - step)
            if found is not None:
                return found, step
        return None, None


def conv_operands(frames, cycles):
    build = frames.build
    per_cycle = build.conv_outputs // STEPS
    parts = build.positions // per_cycle
    slots = [(j, t) for j in range(per_cycle) for t in range(bae_model.TAPS)
             if any(tap_channel(build, part * per_cycle + j, t) >= 0 for part in range(parts))]
    activation = np.zeros((len(cycles), len(slots)), dtype=np.int64)
    weight = np.zeros_like(activation)
    for row, cycle in enumerate(cycles):
        found, step = frames.at(cycle, CONV_ISSUE_START)
        if found is None:
            continue
        inputs, _, view = found
        part = step % parts
        for column, (j, t) in enumerate(slots):
            channel = tap_channel(build, part * per_cycle + j, t)
            value = int(inputs[channel]) if channel >= 0 else 0
            activation[row, column] = value
            weight[row, column] = view.conv[step // parts][t] if value else 0
    return activation, weight


def dense_operands(frames, cycles):
    build = frames.build
    per_cycle = build.conv_outputs // STEPS
    halves = build.latents // STEPS
    multipliers = [(g, h, j) for g in range(STEPS) for h in range(halves) for j in range(per_cycle)]
    activation = np.zeros((len(cycles), len(multipliers)), dtype=np.int64)
    weight = np.zeros_like(activation)
    for row, cycle in enumerate(cycles):
        for g in range(STEPS):
            found, step = frames.at(cycle, DENSE_ISSUE_START + g)
            if found is None:
                continue
            _, outputs, view = found
            for h in range(halves):
                for j in range(per_cycle):
                    column = (g * halves + h) * per_cycle + j
                    value = int(outputs[g * per_cycle + j])
                    activation[row, column] = value
                    weight[row, column] = view.dense[h * STEPS + step][g * per_cycle + j] if value else 0
    return activation, weight


def statistics(activation, weight):
    live = activation != 0
    both = live[1:] & live[:-1]
    flips = both & ((weight[1:] < 0) != (weight[:-1] < 0))
    bits = np.vectorize(lambda value: bin(int(value)).count("1"))(activation[live]) if live.any() else np.zeros(1)
    return {
        "multipliers": activation.shape[1],
        "live per cycle": live.sum(axis=1).mean(),
        "zero share": 1.0 - live.mean(),
        "set bits": bits.mean(),
        "sign change": flips.sum() / max(1, both.sum()),
        "live pairs": int(both.sum()),
    }


def main(arguments=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("scenario")
    parser.add_argument("trace", help="trace of a run of the scenario that the model passes")
    parser.add_argument("output")
    parser.add_argument("--start", type=int, default=400)
    parser.add_argument("--cycles", type=int, default=8000)
    options = parser.parse_args(arguments)

    try:
        scenario = bae_model.Scenario(options.scenario)
        scenario.check()
        trace = bae_model.read_trace(options.trace, scenario.build)
        block, mismatches = bae_model.check(scenario, trace)
    except bae_model.ModelError as error:
        print(f"operand_stats: error: {error}")
        return 1
    if mismatches:
        print(f"operand_stats: error: {len(mismatches)} output mismatches against the model")
        return 1

    frames = Frames(block)
    cycles = range(options.start, options.start + options.cycles)
    results = [("conv", statistics(*conv_operands(frames, cycles))),
               ("dense", statistics(*dense_operands(frames, cycles)))]

    lines = [f"Operand statistics, {scenario.build.name} build, cycles {options.start} to "
             f"{options.start + options.cycles - 1}. A multiplier is live while its activation is nonzero.",
             f"{'layer':6} {'multipliers':>11} {'live/cycle':>10} {'zero acts':>9} {'set bits':>8} "
             f"{'sign change':>11} {'live pairs':>10}"]
    for layer, values in results:
        lines.append(f"{layer:6} {values['multipliers']:11d} {values['live per cycle']:10.2f} "
                     f"{values['zero share']:9.3f} {values['set bits']:8.2f} {values['sign change']:11.3f} "
                     f"{values['live pairs']:10d}")
    text = "\n".join(lines) + "\n"
    with open(options.output, "w") as file:
        file.write(text)
    print(text, end="")
    return 0


if __name__ == "__main__":
    sys.exit(main())

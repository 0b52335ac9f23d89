#!/usr/bin/env python3
"""Scenario and stimulus of the classifier's power run: the link stream of the autoencoder's power case."""

import argparse
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "dv" / "classifier" / "model"))
import bae_model  # noqa: E402
import classifier_model as model  # noqa: E402
import classifier_scenario  # noqa: E402
import scenario as encoder_scenario  # noqa: E402

ENCODER_CASE = ROOT / "dv" / "tests" / "cases" / "power_shower.py"
SEED = 5120

CONTROL_WRITE = 8

# The autoencoder swaps to bank 1 in the middle of its activity window
SWAP_COMMIT = 4400

# Reset of the autoencoder's netlist bench, with the command line at phase 0
FIRST_RELEASE = 16
TRIGGER_FRACTION = 0.3


class PowerError(Exception):
    pass


# Autoencoder side

def encoder_case(build):
    """The autoencoder's power case, with random weights in bank 1 as well."""
    module = encoder_scenario.load_case(ENCODER_CASE)
    case = encoder_scenario.Case(build, module.SEED, ENCODER_CASE.stem)
    module.build(case)
    case.random_bank(1, calib_range=(0, 3))
    return case


def encoder_link(case, path):
    """Link words of the autoencoder's model by cycle, and the frames it sent.

    The model runs on the inputs of the autoencoder's netlist bench. The swap is
    committed in its register file in cycle SWAP_COMMIT, where a bus write to
    CONTROL would commit it."""
    path.write_text(case.render())
    scenario = bae_model.Scenario(path)
    block = bae_model.Block(scenario)
    bus = block.i2c.advance

    def advance(cycle, scl, sda, address):
        bus(cycle, scl, sda, address)
        if cycle == SWAP_COMMIT:
            block.write(bae_model.REG_CONTROL, bae_model.CONTROL_SWAP, cycle)

    block.i2c.advance = advance
    link = {}
    idle = (case.build.idle_word, 0, 0)
    for cycle in range(1 - FIRST_RELEASE, scenario.cycles):
        line = bae_model.TraceLine()
        line.cycle = cycle
        line.reset_n = int(cycle >= 0)
        line.lane_words = [case.raw_word(lane, cycle) for lane in range(case.build.lanes)]
        line.fcmd = (bae_model.FCMD_IDLE >> (7 - (cycle + FIRST_RELEASE) % 8)) & 1
        line.scl = line.sda = 1
        line.address = 0x2A
        if not line.reset_n:
            block.apply_reset(cycle)
        word, sof, valid, _ = block.outputs()
        if cycle >= 0 and (word, sof, valid) != idle:
            link[cycle] = (valid, sof, word)
        block.advance(line)
    return link, [frame for frame, _ in block.frames_sent]


# Classifier side

def write_scenario(build, folder, offset):
    folder = Path(folder)
    folder.mkdir(parents=True, exist_ok=True)
    encoder = encoder_case(build)
    link, frames = encoder_link(encoder, folder / "encoder.txt")

    # The scenario ends while the last frame leaves, so its first words go too
    last = max(cycle for cycle, (_, sof, _) in link.items() if sof)
    if last + bae_model.WORDS_PER_FRAME - 1 not in link:
        link = {cycle: beat for cycle, beat in link.items() if cycle < last}
        frames = frames[:-1]
    starts = [cycle for cycle, (_, sof, _) in link.items() if sof]
    if len(link) != bae_model.WORDS_PER_FRAME * len(starts) or len(starts) != len(frames):
        raise PowerError(f"{len(link)} link words in {len(starts)} frames, {len(frames)} frames sent")
    banks = sorted({frame.bank for frame in frames})
    if banks != [0, 1]:
        raise PowerError(f"the autoencoder's frames name banks {banks}, not both")

    case = classifier_scenario.Case(build, SEED, "power")
    random = np.random.default_rng([SEED, list(model.SHAPES).index(build)])
    for bank in (0, 1):
        samples = [frame.latents for frame in frames if frame.bank == bank]
        case.banks[bank].randomize(random, samples, TRIGGER_FRACTION)

    # Triggering on, over the bus, before the stream
    transfer = case.write_transfer(CONTROL_WRITE, model.REG_CONTROL, model.CONTROL_TRIGGER_ENABLE)
    case.expect(transfer.commits[0], "commit", model.REG_CONTROL)
    first = offset + min(link)
    if transfer.end >= first:
        raise PowerError(f"the CONTROL write ends in cycle {transfer.end}, after the first link word in {first}")

    for cycle, (valid, sof, word) in sorted(link.items()):
        case.drive(offset + cycle, word, sof, valid)
    (folder / "scenario.txt").write_text(case.render())

    swapped = next(frame for frame in frames if frame.bank == 1)
    print(f"classifier_power: {build} build, {len(frames)} frames from the autoencoder's model, "
          f"{sum(frame.bank == 0 for frame in frames)} of bank 0 and {sum(frame.bank == 1 for frame in frames)} "
          f"of bank 1")
    print(f"classifier_power: link words from cycle {first} to {offset + max(link)}, the first frame of bank 1 "
          f"(counter {swapped.counter}) at its port in cycle {offset + swapped.start + bae_model.OUTPUT_START}")
    print(f"classifier_power: CONTROL written from cycle {CONTROL_WRITE}, committed in cycle "
          f"{transfer.commits[0]}, bus free from cycle {transfer.end}")


def write_stimulus(trace_path, output):
    """Ports of every cycle from 0 of a passing RTL run, for the netlist bench to replay."""
    trace = model.read_trace(trace_path)
    lines = [f"{line.valid:x} {line.sof:x} {line.word:x} {line.scl:x} {line.sda:x}"
             for line in trace if line.cycle >= 0]
    if not lines:
        raise PowerError(f"{trace_path} holds no cycle after reset")
    Path(output).write_text("\n".join(lines) + "\n")
    print(f"classifier_power: {len(lines)} cycles of ports from {trace_path}")


def main(arguments=None):
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    writer = commands.add_parser("scenario", help="write the autoencoder's and the classifier's scenario")
    writer.add_argument("build", choices=list(model.SHAPES))
    writer.add_argument("folder")
    writer.add_argument("--offset", type=int, required=True,
                        help="cycles from the classifier's release to the autoencoder's, so that its own bus "
                             "writes are over before the stream")
    stimulus = commands.add_parser("stimulus", help="ports by cycle from the trace of the RTL run")
    stimulus.add_argument("trace")
    stimulus.add_argument("output")
    options = parser.parse_args(arguments)

    try:
        if options.command == "scenario":
            write_scenario(options.build, options.folder, options.offset)
        else:
            write_stimulus(options.trace, options.output)
    except (PowerError, model.ModelError, encoder_scenario.CaseError) as error:
        print(f"classifier_power: error: {error}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())

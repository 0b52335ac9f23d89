#!/usr/bin/env python3
"""Scenario and check of an integration case: the autoencoder's top drives the classifier on its link."""

import argparse
import importlib.util
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "dv" / "classifier" / "model"))
sys.path.insert(0, str(ROOT / "dv" / "classifier" / "upset"))
import bae_classifier_upsets as upsets  # noqa: E402
import bae_model  # noqa: E402
import classifier_model as model  # noqa: E402
import scenario as encoder_scenario  # noqa: E402

ENCODER_SCENARIO = "scenario.txt"
CLASSIFIER_SCENARIO = "classifier.txt"
EXPECTED_LINK = "expected.txt"
CLASSIFIER_TRACE = "classifier_trace.txt"
CHECKED_SCENARIO = "classifier_checked.txt"
UPSET_REQUESTS = "classifier_upset_requests.txt"
UPSET_LOG = "classifier_upsets.txt"
PLUSARGS = "plusargs.txt"

# Frames on either side of the first bank change whose scores the other
# bank's trees must change, so that a decision scored with the wrong bank fails
SWAP_WINDOW = 2


class IntegrationError(Exception):
    pass


class ClassifierSide:
    """Trees, preloads and bus transfers of the classifier in an integration case.

    The classifier has a bus of its own in the testbench. Its transfers are
    timed with the autoencoder scenario's bus model."""

    def __init__(self, encoder):
        self.encoder = encoder
        self.shape = model.Shape(encoder.build.name)
        self.random = encoder.random
        self.banks = [model.Bank(self.shape), model.Bank(self.shape)]
        self.preloaded = [set(range(self.shape.items)), set(range(self.shape.items))]
        self.bus = encoder_scenario.Case(encoder.build.name, encoder.seed, encoder.name)
        self.bus.i2c_timing = encoder.i2c_timing

    def latents(self, bank, frames):
        """Latents of frames under the autoencoder weights of one bank, from its model."""
        values = np.zeros(self.encoder.build.items, dtype=np.int64)
        for (item_bank, item), value in self.encoder.items.items():
            if item_bank == bank:
                values[item] = value
        view = bae_model.BankView(self.encoder.build, values)
        return [bae_model.encode(self.encoder.build, view, frame) for frame in frames]

    def matching_trees(self, bank, frames, trigger_fraction=0.3):
        """Trees whose node thresholds come from the latents of frames under the encoder bank of the same number."""
        self.banks[bank].randomize(self.random, self.latents(bank, frames), trigger_fraction)

    def leave_out(self, bank, items):
        """Items not preloaded, for a case that writes them over the bus."""
        self.preloaded[bank] -= set(items)

    def write(self, cycle, register, *data):
        """Register write from cycle; returns the cycle by which the bus is free again."""
        return self.bus.write_transfer(cycle, register, *data).end

    def read(self, cycle, register, count=1):
        return self.bus.read_transfer(cycle, register, count).end

    def render(self, cycles):
        lines = [f"# {self.encoder.name}, classifier side, {self.shape.name} build, seed {self.encoder.seed}",
                 f"build {self.shape.name}",
                 f"cycles {cycles}",
                 "i2c_timing " + " ".join(str(value) for value in self.bus.i2c_timing)]
        for bank_index, bank in enumerate(self.banks):
            for item, value in enumerate(bank.items()):
                if value and item in self.preloaded[bank_index]:
                    lines.append(f"preload {bank_index} {item} 0x{value:02x}")
        for cycle, kind, fields in sorted(self.bus.events, key=lambda entry: entry[0]):
            lines.append(" ".join(["event", str(cycle), kind] + fields))
        return "\n".join(lines) + "\n"


def load_case(path):
    path = Path(path)
    spec = importlib.util.spec_from_file_location(f"integration_case_{path.stem}", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def write_scenarios(case_path, build, folder, targets=None):
    module = load_case(case_path)
    if build not in getattr(module, "BUILDS", ("large", "small")):
        raise IntegrationError(f"{case_path} does not run in the {build} build")
    encoder = encoder_scenario.Case(build, module.SEED, Path(case_path).stem)
    classifier = ClassifierSide(encoder)
    module.build(encoder, classifier)

    # Flips named by the case, which may add frames and transfers
    requests = []
    if hasattr(module, "upsets"):
        if targets is None:
            raise IntegrationError("the case flips protected registers, so it needs the upset target list")
        requests = sorted(module.upsets(encoder, classifier, encoder_scenario.read_targets(targets)))
    if classifier.bus.i2c_free > encoder.traffic_end():
        encoder.extend_frames(encoder.shower_frames, classifier.bus.i2c_free + 100)
    text = encoder.render()
    cycles = int(next(line.split()[1] for line in text.splitlines() if line.startswith("cycles ")))

    folder = Path(folder)
    folder.mkdir(parents=True, exist_ok=True)
    (folder / ENCODER_SCENARIO).write_text(text)
    (folder / CLASSIFIER_SCENARIO).write_text(classifier.render(cycles))

    # Requested flips and the injector's options
    (folder / UPSET_REQUESTS).write_text("".join(f"{cycle} {text}\n" for cycle, text in requests))
    plusargs = [f"+classifier_upset_requests={folder / UPSET_REQUESTS}", f"+classifier_upset_log={folder / UPSET_LOG}"]
    if hasattr(module, "UPSET_PERIOD"):
        plusargs += [f"+classifier_upset_period={module.UPSET_PERIOD}", f"+classifier_upset_seed={module.SEED}"]
    (folder / PLUSARGS).write_text(" ".join(plusargs) + "\n")


def expected_link(path, shape):
    """Link words per cycle from the autoencoder model's expected trace."""
    link = {}
    try:
        lines = Path(path).read_text().splitlines()
    except OSError as error:
        raise IntegrationError(f"cannot read {path}: {error}") from None
    for number, text in enumerate(lines, 1):
        fields = text.split()
        if not fields:
            continue
        try:
            cycle = -int(fields[0][1:], 16) if fields[0].startswith("-") else int(fields[0], 16)
            word, sof, valid = (int(field, 16) for field in fields[-4:-1])
        except ValueError:
            raise IntegrationError(f"{path}:{number}: unparsed line") from None
        if cycle >= 0 and (valid, sof, word) != (0, 0, shape.idle_word):
            link[cycle] = (valid, sof, word)
    if not link:
        raise IntegrationError(f"{path} holds no link words")
    return link


def check(case_path, folder):
    bank_change = getattr(load_case(case_path), "BANK_CHANGE", False)
    folder = Path(folder)
    scenario_text = (folder / CLASSIFIER_SCENARIO).read_text()
    shape = model.Shape(next(line.split()[1] for line in scenario_text.splitlines() if line.startswith("build ")))
    link = expected_link(folder / EXPECTED_LINK, shape)
    trace = model.read_trace(folder / CLASSIFIER_TRACE)
    cycles = int(next(line.split()[1] for line in scenario_text.splitlines() if line.startswith("cycles ")))
    if trace[-1].cycle < cycles - 2:
        raise IntegrationError(f"the classifier trace ends at cycle {trace[-1].cycle}, the run at {cycles - 1}")

    # The classifier scenario with the link words that the autoencoder model expects
    lines = [line if not line.startswith("cycles ") else f"cycles {trace[-1].cycle + 1}"
             for line in scenario_text.splitlines()]
    lines += [f"link {cycle} {valid} {sof} {word:0{shape.word_digits}x}"
              for cycle, (valid, sof, word) in sorted(link.items())]
    (folder / CHECKED_SCENARIO).write_text("\n".join(lines) + "\n")
    scenario = model.Scenario(folder / CHECKED_SCENARIO)
    register_upsets, flips = upsets.read_upsets(folder / UPSET_LOG, scenario)
    block, mismatches = upsets.run_model(scenario, trace, register_upsets)
    if flips:
        print(f"bae_classifier_integration: {flips} flips from the injector's log, {len(register_upsets)} cycles "
              "with a register flip counted")

    # Frame by frame
    by_cycle = {line.cycle: line for line in trace}
    print(f"bae_classifier_integration: {len(block.decisions)} decisions")
    failures = []
    for cycle, frame in block.decisions:
        fields = frame.decision
        want = model.decision_word(fields)
        seen = by_cycle[cycle].decision if cycle in by_cycle else None
        mark = "" if seen == want else "  MISMATCH"
        print(f"  cycle {cycle}: frame {fields['counter']} bank {fields['bank']} score {fields['score']} "
              f"trigger {fields['trigger']} error {fields['error']}{mark}")
        if seen != want:
            failures.append(f"cycle {cycle}: decision expected {model.describe(want)}, got "
                            + (model.describe(seen) if seen is not None else "no trace line"))
    for cycle, name, want, seen in mismatches:
        if name != "decision":
            failures.append(f"cycle {cycle}: {name} expected {want:#x} got {seen:#x}")
        elif not any(cycle == decided for decided, _ in block.decisions):
            failures.append(f"cycle {cycle}: decision expected {model.describe(want)}, got {model.describe(seen)}")
    for expectation in scenario.expectations:
        if expectation not in block.seen:
            failures.append(f"expected {' '.join(str(field) for field in expectation[1:])} in cycle {expectation[0]}")

    # The case must test what it is for: every frame good, and in a case
    # with a swap, frames of both banks back to back with scores that the
    # other bank's trees would change
    decided = [frame for _, frame in block.decisions]
    if not decided:
        failures.append("no decisions")
    if any(frame.decision["error"] for frame in decided):
        failures.append("a frame of the autoencoder was decided in error")
    changes = [index for index in range(1, len(decided))
               if decided[index].bank != decided[index - 1].bank
               and decided[index].start - decided[index - 1].start == model.WORDS_PER_FRAME]
    if bank_change and not changes:
        failures.append("no two consecutive frames name different banks")
    elif bank_change:
        first = changes[0]
        print(f"bae_classifier_integration: frames of bank {decided[first - 1].bank} end and bank "
              f"{decided[first].bank} begins at frame {decided[first].decision['counter']} "
              f"(decided in cycle {decided[first].decision_cycle})")
        other_trees = [model.Trees(shape, block.store.voted[bank]) for bank in (1, 0)]
        for frame in decided[max(0, first - SWAP_WINDOW):first + SWAP_WINDOW]:
            other = model.score(shape, other_trees[frame.bank], frame.features)
            print(f"  frame {frame.decision['counter']}: score {frame.decision['score']} with bank {frame.bank}, "
                  f"{other} with the other bank")
            if other == frame.decision["score"]:
                failures.append(f"frame {frame.decision['counter']} scores the same with either bank, so the case "
                                "cannot tell the banks apart")

    for text in failures[:20]:
        print(f"bae_classifier_integration: {text}")
    print("bae_classifier_integration: FAIL" if failures else "bae_classifier_integration: PASS")
    return 1 if failures else 0


def main(arguments=None):
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    writer = commands.add_parser("scenario", help="write both scenarios of a case")
    writer.add_argument("case")
    writer.add_argument("build", choices=list(model.SHAPES))
    writer.add_argument("folder")
    writer.add_argument("--targets", help="upset target list of the bench (bae_classifier_upset_targets.svh)")
    checker = commands.add_parser("check", help="check the classifier's decisions of a run")
    checker.add_argument("case")
    checker.add_argument("folder")
    options = parser.parse_args(arguments)

    try:
        if options.command == "scenario":
            write_scenarios(options.case, options.build, options.folder, options.targets)
            return 0
        return check(options.case, options.folder)
    except (IntegrationError, upsets.UpsetError, encoder_scenario.CaseError, model.ModelError) as error:
        print(f"bae_classifier_integration: error: {error}")
        return 2


if __name__ == "__main__":
    sys.exit(main())

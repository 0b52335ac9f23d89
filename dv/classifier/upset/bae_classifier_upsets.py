#!/usr/bin/env python3
"""The classifier model with the flips of the upset injector's log, checked against a classifier bench trace."""

import argparse
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
import classifier_model as model  # noqa: E402

# Flips of the reset synchronizer are voted out but not counted in UPSETS
RESET_SYNCHRONIZER = "u_reset."


class UpsetError(Exception):
    pass


class UpsetBlock(model.Block):
    """Item flips go to the copies through the model's own flips, and a flip of a
    self-correcting register counts in UPSETS in its own cycle, whose edge corrects it."""

    def __init__(self, shape, preloads, flips, register_upsets, log=None):
        super().__init__(shape, preloads, flips, log)
        self.register_upsets = register_upsets

    def update_registers(self, cycle):
        if cycle in self.register_upsets:
            self.raise_event(cycle, "upset")
        super().update_registers(cycle)


def read_upsets(path, scenario):
    """Adds the item flips of an injector log to the scenario; returns the cycles of counted register flips
    and the number of flips."""
    register_upsets = set()
    flips = 0
    try:
        lines = Path(path).read_text().splitlines()
    except OSError as error:
        raise UpsetError(f"cannot read {path}: {error}") from None
    for number, text in enumerate(lines, 1):
        words = text.split("#")[0].split()
        if not words:
            continue
        try:
            cycle = int(words[0])
            if words[1] == "register" and len(words) == 5:
                if not words[2].startswith(RESET_SYNCHRONIZER):
                    register_upsets.add(cycle)
            elif words[1] == "item" and len(words) == 6:
                bank, item, copy, bit = (int(word) for word in words[2:])
                if bank not in (0, 1) or not 0 <= item < scenario.shape.items or \
                        not 0 <= bit < scenario.shape.item_bits(item):
                    raise ValueError
                scenario.flips.setdefault(cycle, []).append((bank, item, copy, bit))
            else:
                raise ValueError
        except (ValueError, IndexError):
            raise UpsetError(f"{path}:{number}: unparsed line") from None
        flips += 1
    return register_upsets, flips


def run_model(scenario, trace, register_upsets, log=None):
    """The model over the trace as classifier_model.check runs it, with the register flips counted."""
    block = UpsetBlock(scenario.shape, scenario.preloads, scenario.flips, register_upsets, log)
    return model.check(scenario, trace, block=block)


def report(block, mismatches, expectations, prefix):
    """Prints the mismatches and missed expectations; returns the number of failures."""
    failures = 0
    if mismatches:
        failures += len(mismatches)
        print(f"{prefix}: {len(mismatches)} output mismatches, first at cycle {mismatches[0][0]}")
        for cycle, name, want, seen in mismatches[:10]:
            if name == "decision":
                print(f"  cycle {cycle}: decision expected {model.describe(want)}")
                print(f"  {'':{len(str(cycle)) + 7}} got {'':6}{model.describe(seen)}")
            else:
                print(f"  cycle {cycle}: {name} expected {want:#x} got {seen:#x}")
    for expectation in expectations:
        if expectation not in block.seen:
            failures += 1
            print(f"{prefix}: expected {' '.join(str(field) for field in expectation[1:])} "
                  f"in cycle {expectation[0]}, which did not happen")
    return failures


def main(arguments=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("scenario")
    parser.add_argument("trace")
    parser.add_argument("--upsets", required=True, metavar="PATH", help="log of the classifier upset injector")
    parser.add_argument("--log", action="store_true", help="print the model's events")
    options = parser.parse_args(arguments)

    prefix = "bae_classifier_upsets"
    try:
        scenario = model.Scenario(options.scenario)
        scenario_flips = sum(len(flips) for flips in scenario.flips.values())
        register_upsets, flips = read_upsets(options.upsets, scenario)
        trace = model.read_trace(options.trace)
        if trace[-1].cycle != scenario.cycles - 1:
            raise UpsetError(f"{options.trace} ends at cycle {trace[-1].cycle}, the scenario runs to "
                             f"{scenario.cycles - 1}")
        block, mismatches = run_model(scenario, trace, register_upsets, sys.stdout if options.log else None)
    except (UpsetError, model.ModelError) as error:
        print(f"{prefix}: error: {error}")
        return 2

    decisions = [frame.decision for _, frame in block.decisions]
    print(f"{prefix}: {scenario.shape.name} build, {len(trace)} trace lines, {len(decisions)} decisions "
          f"({sum(fields['trigger'] for fields in decisions)} triggers, "
          f"{sum(fields['error'] for fields in decisions)} errors)")
    print(f"{prefix}: {flips} flips from the injector's log, {scenario_flips} from the scenario, "
          f"{len(register_upsets)} cycles with a counted register flip")
    failed = report(block, mismatches, scenario.expectations, prefix) != 0
    if not scenario.flips and not register_upsets:
        failed = True
        print(f"{prefix}: neither the scenario nor the injector's log holds a flip")
    print(f"{prefix}: FAIL" if failed else f"{prefix}: PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

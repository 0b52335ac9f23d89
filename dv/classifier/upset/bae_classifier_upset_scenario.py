#!/usr/bin/env python3
"""Writes the scenario and the requested flips of one upset case on the classifier testbench."""

import argparse
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "model"))
sys.path.insert(0, str(HERE.parent / "model"))
import classifier_scenario  # noqa: E402
import scenario as encoder_scenario  # noqa: E402


def main(arguments=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", help="case description (dv/tests/cases/classifier/upset/NAME.py)")
    parser.add_argument("build", choices=["large", "small"])
    parser.add_argument("scenario", help="scenario file to write")
    parser.add_argument("requests", help="file of requested flips to write")
    parser.add_argument("--targets", required=True, help="upset target list of the bench")
    options = parser.parse_args(arguments)

    name = Path(options.case).stem
    module = classifier_scenario.load_case(options.case)
    if options.build not in classifier_scenario.builds_of(module):
        print(f"bae_classifier_upset_scenario: {name} does not run in the {options.build} build")
        return 1
    case = classifier_scenario.Case(options.build, module.SEED, name)
    requests = []
    try:
        module.build(case)
        if hasattr(module, "upsets"):
            requests = sorted(module.upsets(case, encoder_scenario.read_targets(options.targets)))
    except classifier_scenario.CaseError as error:
        print(f"bae_classifier_upset_scenario: {name}: {error}")
        return 1
    Path(options.scenario).parent.mkdir(parents=True, exist_ok=True)
    Path(options.scenario).write_text(case.render())
    Path(options.requests).write_text("".join(f"{cycle} {text}\n" for cycle, text in requests))
    return 0


if __name__ == "__main__":
    sys.exit(main())

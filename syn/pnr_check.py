#!/usr/bin/env python3
"""Reads the layout flow's reports for each unit and fails on any miss."""

import argparse
import json
import re
import sys
from pathlib import Path

SIGNOFF = re.compile(r"^(slow|fast) setup (\S+) hold (\S+)$")


def unit_dirs(build, unit):
    short = unit.removeprefix("bae_")
    nickname = f"bae_{build}" if unit == "bae_top" else f"bae_{build}_{short}"
    work = Path("build") / f"pnr-{build}-{short}"
    tail = Path("ihp-sg13g2") / nickname / "base"
    return work / "reports" / tail, work / "logs" / tail


def metric(path, name):
    with open(path, encoding="utf-8") as file:
        value = json.load(file)[name]
    return float(value)


def check(build, unit):
    """Returns the unit's figures as text and a list of misses."""
    reports, logs = unit_dirs(build, unit)
    misses = []

    # Signoff figures written by the flow's final report hook
    routed = None
    slack = {}
    with open(reports / "6_bae_signoff.rpt", encoding="utf-8") as file:
        for line in file:
            line = line.strip()
            match = SIGNOFF.match(line)
            if line.startswith("routed "):
                routed = line.split()[1]
            elif match:
                corner, setup, hold = match.groups()
                slack[corner] = (float(setup), float(hold))
            elif line:
                raise ValueError(f"unparsed line in {reports / '6_bae_signoff.rpt'}: {line}")
    if routed not in ("yes", "no") or sorted(slack) != ["fast", "slow"]:
        raise ValueError(f"incomplete signoff report for {unit}")
    if routed != "yes":
        misses.append("unrouted nets")

    # Router and cell count from the flow's metrics
    drc = metric(logs / "5_2_route.json", "detailedroute__route__drc_errors")
    cells = metric(logs / "6_report.json", "finish__design__instance__count__stdcell")
    if drc != 0:
        misses.append(f"{drc:.0f} DRC violations")
    for corner, (setup, hold) in slack.items():
        if setup < 0:
            misses.append(f"{corner} setup")
        if hold < 0:
            misses.append(f"{corner} hold")

    text = (f"{unit}: {cells:.0f} cells, routed {routed}, DRC {drc:.0f}, "
            f"slow setup {slack['slow'][0]:.3f} hold {slack['slow'][1]:.3f} ns, "
            f"fast setup {slack['fast'][0]:.3f} hold {slack['fast'][1]:.3f} ns")
    return text, misses


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", choices=["large", "small"], required=True)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    failed = 0
    for unit in args.units:
        try:
            text, misses = check(args.build, unit)
        except (OSError, KeyError, ValueError) as error:
            text, misses = f"{unit}: no figures", [str(error)]
        verdict = "FAIL " + ", ".join(misses) if misses else "pass"
        print(f"{text}: {verdict}")
        failed += bool(misses)

    print(f"pnr {args.build}: {len(args.units) - failed} of {len(args.units)} units pass")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

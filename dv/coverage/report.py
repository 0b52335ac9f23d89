#!/usr/bin/env python3
"""Per-unit line, branch and cover-point summary of a merged Verilator coverage file."""

import argparse
import fnmatch
import re
import sys
from collections import defaultdict
from pathlib import Path

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0

# Report rows, in order, with the name patterns of their RTL files. A file
# matches the first row it fits, and the last row takes the rest.
UNITS = (
    ("input capture and lane receiver", ("bae_input_capture*", "bae_lane_*")),
    ("sequencer", ("bae_sequencer*",)),
    ("weight store", ("bae_weight_*", "bae_store_*")),
    ("conv layer", ("bae_conv_*",)),
    ("dense layer", ("bae_dense_*",)),
    ("MAC array", ("bae_mac_*",)),
    ("framer", ("bae_framer*",)),
    ("I2C bus and registers", ("bae_i2c_*",)),
    ("fast-command decoder", ("bae_fcmd_*",)),
    ("primitives, package and top", ("*",)),
)

# The same for the trigger classifier
CLASSIFIER_UNITS = (
    ("link receiver", ("bae_link_receiver*",)),
    ("decision sequencer", ("bae_decision_sequencer*",)),
    ("tree store", ("bae_tree_store*", "bae_weight_*", "bae_store_*")),
    ("tree evaluator", ("bae_tree_evaluator*",)),
    ("score unit", ("bae_score_unit*",)),
    ("I2C bus and registers", ("bae_classifier_regs*", "bae_i2c_*")),
    ("primitives, package and top", ("*",)),
)

EXCLUSION_KINDS = ("assertion-code", "assertion-macros", "assertion-functions", "return-arms", "function",
                   "point")
DESIGN_LISTS = ("rtl/bae_large.f", "rtl/bae_small.f")
CLASSIFIER_LISTS = ("rtl/bae_classifier_large.f", "rtl/bae_classifier_small.f")


class ReportError(Exception):
    pass


def read_points(path):
    """Coverage points as dictionaries of their fields, with the count under 'count'."""
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="latin-1") as stream:
        for number, line in enumerate(stream, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = pattern.match(line)
            if not match:
                raise ReportError(f"{path}:{number}: unparsed line")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def parse_lines(text):
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path):
    exclusions = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        words = line.split(None, 2)
        if len(words) < 3 or words[0] not in EXCLUSION_KINDS:
            raise ReportError(f"{path}:{number}: expected <kind> <target> <reason>, kind one of "
                              + ", ".join(EXCLUSION_KINDS))
        exclusions.append({"kind": words[0], "target": words[1], "reason": words[2],
                           "where": f"{path}:{number}", "used": False})
    return exclusions


def conditional_regions(lines, macro):
    """Lines inside the true branch of `ifdef macro, directives included."""
    region = set()
    stack = []
    for number, text in enumerate(lines, 1):
        directive = re.match(r"\s*`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", text)
        inside = any(stack)
        if directive:
            word, name = directive.groups()
            if word in ("ifdef", "ifndef"):
                stack.append(word == "ifdef" and name == macro)
            elif word in ("else", "elsif") and stack:
                stack[-1] = False
            elif word == "endif" and stack:
                stack.pop()
            if inside or any(stack):
                region.add(number)
        elif inside:
            region.add(number)
    return region


def macro_regions(lines, names):
    """Lines of every invocation of the named macros, up to the closing parenthesis."""
    region = set()
    depth = 0
    for number, text in enumerate(lines, 1):
        if depth == 0:
            match = re.search(r"`(" + "|".join(names) + r")\s*\(", text)
            if not match:
                continue
            text = text[match.end() - 1:]
        region.add(number)
        for character in text:
            depth += {"(": 1, ")": -1}.get(character, 0)
            if depth == 0:
                break
    return region


def function_region(lines, name):
    region = set()
    inside = False
    for number, text in enumerate(lines, 1):
        if not inside and re.search(r"\bfunction\b.*\b" + re.escape(name) + r"\s*\(", text):
            inside = True
        if inside:
            region.add(number)
            if re.search(r"\bendfunction\b", text):
                break
    return region


def function_names(lines):
    names = []
    for text in lines:
        match = re.search(r"\bfunction\b[^(;]*?\b(\w+)\s*\(", text)
        if match:
            names.append(match.group(1))
    return names


def assertion_functions(files, assertion_lines):
    """Function bodies whose every call sits in assertion code."""
    found = {}
    for path, lines in files.items():
        for name in function_names(lines):
            body = function_region(lines, name)
            calls = [(other, number) for other, other_lines in files.items()
                     for number, text in enumerate(other_lines, 1)
                     if re.search(r"\b" + re.escape(name) + r"\s*\(", text)
                     and not (other == path and number in body)]
            if calls and all(number in assertion_lines[other] for other, number in calls):
                found.setdefault(path, set()).update(body)
    return found


def excluded_lines(files, exclusions):
    """Excluded lines of every file, from the exclusion constructs."""
    excluded = defaultdict(set)
    for exclusion in sorted(exclusions, key=lambda entry: entry["kind"] == "assertion-functions"):
        kind, target = exclusion["kind"], exclusion["target"]
        if kind in ("point", "return-arms"):
            continue
        if kind == "assertion-functions":
            exclusion["lines"] = assertion_functions(files, excluded)
            for path, region in exclusion["lines"].items():
                excluded[path] |= region
            continue
        if kind == "function":
            module, _, name = target.partition(".")
            path = next((path for path in files if Path(path).stem == module), None)
            region = function_region(files[path], name) if path else set()
            if region:
                excluded[path] |= region
                exclusion["lines"] = {path: region}
            continue
        exclusion["lines"] = {}
        for path, lines in files.items():
            if kind == "assertion-code":
                region = conditional_regions(lines, target)
            else:
                region = macro_regions(lines, target.split(","))
            if region:
                excluded[path] |= region
                exclusion["lines"][path] = region
    return excluded


def point_name(point):
    """Cover point as module.name; names are unique within their cover module."""
    return point.get("page", "").partition("/")[2] + "." + point.get("o", "")


def design_files(lists):
    """RTL files of both builds, from their file lists."""
    paths = set()
    for listing in lists:
        for line in Path(listing).read_text().splitlines():
            line = line.strip()
            if line.endswith(".sv"):
                paths.add(line)
    return paths


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data", help="merged coverage file (verilator_coverage --write)")
    parser.add_argument("--exclusions", required=True, help="exclusion list with reasons")
    parser.add_argument("--cover-modules", default="",
                        help="comma-separated bind modules that must have cover points in the data")
    parser.add_argument("--details", help="file for the lines, branches and points not covered")
    parser.add_argument("--block", choices=("autoencoder", "classifier"), default="autoencoder",
                        help="block whose RTL files and cover points are reported; the classifier's"
                        " report counts only its own files and the points of the cover modules")
    options = parser.parse_args()

    classifier = options.block == "classifier"
    units = CLASSIFIER_UNITS if classifier else UNITS
    lists = CLASSIFIER_LISTS if classifier else DESIGN_LISTS
    cover_modules = list(filter(None, options.cover_modules.split(",")))

    points = read_points(options.data)
    exclusions = read_exclusions(options.exclusions)
    rtl = [point for point in points if point.get("f", "").startswith("rtl/") and point.get("t") != "user"]
    user = [point for point in points if point.get("t") == "user"]
    if classifier:
        own = design_files(lists)
        rtl = [point for point in rtl if point["f"] in own]
        user = [point for point in user if point_name(point).partition(".")[0] in cover_modules]
    if not rtl:
        raise ReportError(f"{options.data}: no line or branch points of rtl/")
    if not user:
        raise ReportError(f"{options.data}: no cover points")

    files = {}
    for path in sorted(design_files(lists) | {point["f"] for point in rtl}):
        if not Path(path).is_file():
            raise ReportError(f"{path}: source not found (run from the repository root)")
        files[path] = Path(path).read_text().splitlines()
    excluded = excluded_lines(files, exclusions)
    return_arms = next((exclusion for exclusion in exclusions if exclusion["kind"] == "return-arms"), None)

    # Points of all testbenches and instances merge by source position
    lines = defaultdict(lambda: defaultdict(bool))
    branches = defaultdict(lambda: defaultdict(bool))
    for point in rtl:
        path = point["f"]
        line = int(point["l"])
        if line in excluded[path]:
            continue
        hit = point["count"] > 0
        arm = parse_lines(point.get("S", ""))
        if return_arms and point.get("o") in ("if", "else", "elsif") and any(
                re.search(r"\breturn\b", files[path][number - 1]) for number in arm):
            return_arms.setdefault("lines", {}).setdefault(path, set()).update(arm)
            continue
        for number in arm - excluded[path]:
            lines[path][number] |= hit
        if point.get("o") != "block":
            key = (line, point.get("n"), point.get("o"), point.get("S", ""))
            branches[path][key] |= hit

    # A named function must still be there; the constructs may come and go
    stale = [exclusion for exclusion in exclusions
             if exclusion["kind"] == "function" and not exclusion.get("lines")]
    for path, region in (return_arms or {}).get("lines", {}).items():
        for number in region:
            lines[path].pop(number, None)

    rows = []
    mapped = set()
    for unit, patterns in units:
        paths = [path for path in files if path not in mapped
                 and any(fnmatch.fnmatch(Path(path).stem, pattern) for pattern in patterns)]
        mapped.update(paths)
        rows.append((unit, paths))

    def percent(hit, total):
        return 100.0 * hit / total if total else 0.0

    failures = []
    print(f"{'unit':32} {'lines':>17} {'branches':>17}")
    total = [0, 0, 0, 0]
    for unit, paths in rows:
        line_total = sum(len(lines[path]) for path in paths)
        line_hit = sum(sum(lines[path].values()) for path in paths)
        branch_total = sum(len(branches[path]) for path in paths)
        branch_hit = sum(sum(branches[path].values()) for path in paths)
        total = [total[0] + line_hit, total[1] + line_total, total[2] + branch_hit, total[3] + branch_total]
        if not paths:
            failures.append(f"unit {unit}: none of its files is in the design")
        if line_total + branch_total == 0:
            print(f"{unit:32} {'no line or branch points':>35}")
            continue
        print(f"{unit:32} {line_hit:5}/{line_total:5} {percent(line_hit, line_total):5.1f}%"
              f" {branch_hit:5}/{branch_total:5} {percent(branch_hit, branch_total):5.1f}%")
    line_percent = percent(total[0], total[1])
    branch_percent = percent(total[2], total[3])
    print(f"{'total':32} {total[0]:5}/{total[1]:5} {line_percent:5.1f}% {total[2]:5}/{total[3]:5}"
          f" {branch_percent:5.1f}%")
    if line_percent < LINE_TARGET:
        failures.append(f"lines {line_percent:.1f}% below {LINE_TARGET:.0f}%")
    if branch_percent < BRANCH_TARGET:
        failures.append(f"branches {branch_percent:.1f}% below {BRANCH_TARGET:.0f}%")

    # Cover points, hit in any run
    hits = defaultdict(int)
    for point in user:
        hits[point_name(point)] += point["count"]
    for module in cover_modules:
        if not any(name.startswith(module + ".") for name in hits):
            failures.append(f"no cover points of {module} in the data")
    waived = {exclusion["target"]: exclusion for exclusion in exclusions if exclusion["kind"] == "point"}
    missed = sorted(name for name, count in hits.items() if count == 0 and name not in waived)
    for name, exclusion in waived.items():
        if name not in hits or hits[name] > 0:
            stale.append(exclusion)
    print()
    print(f"cover points: {sum(1 for count in hits.values() if count)} of {len(hits)} hit, "
          f"{len(waived) - sum(1 for name in waived if hits.get(name, 1))} not hit and listed, "
          f"{len(missed)} not hit")
    for name in sorted(waived):
        if hits.get(name) == 0:
            print(f"  not hit, listed: {name}: {waived[name]['reason']}")
    for name in missed:
        print(f"  not hit: {name}")
        failures.append(f"cover point {name} not hit")

    print()
    for exclusion in exclusions:
        if exclusion["kind"] == "point":
            continue
        regions = exclusion.get("lines", {})
        count = sum(len(region) for region in regions.values())
        print(f"excluded: {exclusion['kind']} {exclusion['target']}: {count} lines in {len(regions)} files")

    for exclusion in stale:
        failures.append(f"{exclusion['where']}: {exclusion['kind']} {exclusion['target']} matches nothing"
                        " it can exclude (gone, or hit)")

    if options.details:
        with open(options.details, "w") as stream:
            for path in files:
                missing = sorted(number for number, hit in lines[path].items() if not hit)
                for number in missing:
                    stream.write(f"line {path}:{number}: {files[path][number - 1].strip()}\n")
                for (line, column, kind, _), hit in sorted(branches[path].items()):
                    if not hit:
                        stream.write(f"branch {path}:{line}:{column} {kind}: {files[path][line - 1].strip()}\n")
            for name, count in sorted(hits.items()):
                stream.write(f"point {name} {count}\n")

    print()
    for failure in failures:
        print(f"coverage: {failure}")
    print("coverage: " + ("FAILED" if failures else "passed")
          + f" (lines {line_percent:.1f}%, branches {branch_percent:.1f}%, targets {LINE_TARGET:.0f}% each)")
    return 1 if failures else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except ReportError as error:
        print(f"coverage: {error}")
        sys.exit(1)

#!/usr/bin/env python3
"""Checks that every copy of a triplicated register survived synthesis."""

import argparse
import json
import os
import re
import subprocess
import sys
import tempfile
from collections import defaultdict

COPY_MODULE = re.compile(r"^\\(bae_tmr_copy|bae_weight_copy)\$")
COPY_INDEX = re.compile(r"\.g_copy\[\d+\]")
RTL_FLOP = re.compile(r"^\$_.*DFF")
CELL_FLOP = re.compile(r"^sg13g2_s?df")


def module_stats(commands):
    """Runs Yosys and returns its per-module statistics."""
    with tempfile.TemporaryDirectory() as folder:
        stats = os.path.join(folder, "stat.json")
        script = commands + [f"tee -q -o {stats} stat -json"]
        subprocess.run(["yosys", "-q", "-p", "; ".join(script)], check=True)
        with open(stats, encoding="utf-8") as file:
            return json.load(file)["modules"]


def copy_flops(modules, flop):
    counts = {}
    for name, stat in modules.items():
        if COPY_MODULE.match(name):
            counts[name] = sum(n for cell, n in stat["num_cells_by_type"].items() if flop.match(cell))
    return counts


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", choices=["large", "small"], required=True)
    parser.add_argument("--rtlil", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--liberty", required=True)
    args = parser.parse_args()

    # The flow's elaboration of the RTL, with only constant bits removed
    rtl = copy_flops(
        module_stats([
            f"read_rtlil {args.rtlil}",
            "hierarchy -top bae_top",
            "proc",
            "opt_expr A:keep_hierarchy",
            "opt_dff A:keep_hierarchy",
            "opt_clean A:keep_hierarchy",
            "techmap A:keep_hierarchy",
        ]),
        RTL_FLOP,
    )

    netlist = copy_flops(
        module_stats([
            f"read_liberty -lib {args.liberty}",
            f"read_verilog {args.netlist}",
            "hierarchy -top bae_top",
        ]),
        CELL_FLOP,
    )

    # Compare copy by copy
    failures = []
    groups = defaultdict(list)
    for name, expected in sorted(rtl.items()):
        groups[COPY_INDEX.sub("", name)].append(name)
        found = netlist.get(name)
        if found is None:
            failures.append(f"{name[1:]}: missing from the netlist")
        elif found != expected:
            failures.append(f"{name[1:]}: {found} flops, {expected} in the RTL")

    for group, copies in sorted(groups.items()):
        if len(copies) != 3:
            failures.append(f"{group[1:]}: {len(copies)} copies in the RTL")

    # The reset voters must stay the four fixed cells of the consensus form
    with open(args.netlist, encoding="utf-8") as file:
        text = file.read()
    for reset in ("u_cfg_reset", "u_core_reset"):
        kept = re.search(rf"^module \\bae_reset_sync\$bae_top\.{reset} .*?^endmodule", text, re.M | re.S)
        scope, prefix = (kept.group(0), "") if kept else (text, rf"{reset}\.")
        for cell, kind in (("u_ab", "nand2"), ("u_bc", "nand2"), ("u_ca", "nand2"), ("u_or", "nand3")):
            if not re.search(rf"sg13g2_{kind}_1 \\{prefix}u_vote\.{cell} ", scope):
                failures.append(f"{reset} voter: cell {cell} ({kind}) missing")

    for failure in failures:
        print(f"copy check: {failure}")
    print(f"copy check, {args.build} build: {len(groups)} groups, {len(rtl)} copies, "
          f"{sum(rtl.values())} flops in the RTL, {sum(netlist.get(n, 0) for n in rtl)} in the netlist")
    if not rtl:
        print("copy check: no copies found in the RTL")
        return 1
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

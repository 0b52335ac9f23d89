#!/usr/bin/env python3
"""Checks that every copy of a triplicated register survived synthesis, with its own clock gate where it has one."""

import argparse
import json
import os
import re
import subprocess
import sys
import tempfile
from collections import defaultdict

COPY_MODULE = re.compile(r"^\\(bae_tmr_copy|bae_weight_copy)\$")
GROUP_MODULE = re.compile(r"^\\bae_group_gate\$")
COPY_INDEX = re.compile(r"\.g_copy\[\d+\]")
RTL_FLOP = re.compile(r"^\$_.*DFF")
CELL_FLOP = re.compile(r"^sg13g2_s?df")
RTL_GATE = re.compile(r"^\\?bae_clock_gate\$")
CELL_GATE = "sg13g2_lgcp_1"
INSTANCE = re.compile(r"^\s*(sg13g2_\w+)\s+(\\\S+|\w+)\s*\((.*?)\);", re.M | re.S)
MODULE_INSTANCE = re.compile(r"^\s*\\(bae_weight_copy|bae_group_gate)\$(\S+)\s+(\\\S+|\w+)\s*\((.*?)\);",
                             re.M | re.S)
BANK_SCOPE = re.compile(r"^(.*\.g_bank\[\d+\])\.")
COPY_OF = re.compile(r"\.g_(?:copy|clock)\[(\d+)\]")
PIN = re.compile(r"\.(\w+)\(\s*(.*?)\s*\)\s*(?:,|$)", re.S)


def module_stats(commands):
    """Runs Yosys and returns its per-module statistics."""
    with tempfile.TemporaryDirectory() as folder:
        stats = os.path.join(folder, "stat.json")
        script = commands + [f"tee -q -o {stats} stat -json"]
        subprocess.run(["yosys", "-q", "-p", "; ".join(script)], check=True)
        with open(stats, encoding="utf-8") as file:
            return json.load(file)["modules"]


def copy_cells(modules, kind):
    counts = {}
    for name, stat in modules.items():
        if COPY_MODULE.match(name):
            counts[name] = sum(n for cell, n in stat["num_cells_by_type"].items() if kind.match(cell))
    return counts


def copy_clocks(text, name):
    """Clock pin nets of the gates and of the flops of one copy in the netlist."""
    escaped = re.escape(name[1:])
    found = re.search(rf"^module \\{escaped} .*?^endmodule", text, re.M | re.S)
    gates, flops = [], []
    if not found:
        return gates, flops
    for cell, _, body in INSTANCE.findall(found.group(0)):
        pins = dict(PIN.findall(body))
        if cell == CELL_GATE:
            gates.append((pins.get("CLK"), pins.get("GCLK")))
        elif CELL_FLOP.match(cell):
            flops.append(pins.get("CLK"))
    return gates, flops


def group_clocks(text, rtl_groups):
    """Checks that each group gate keeps one gate of its own on the core clock, and that every weight
    copy of a bank with group gates is clocked by the group gate of its own copy index."""
    failures = []
    for name in rtl_groups:
        gates, _ = copy_clocks(text, name)
        if len(gates) != 1:
            failures.append(f"{name[1:]}: {len(gates)} clock gates in the netlist, 1 in the RTL")
        elif gates[0][0] != "clk_i" or gates[0][1] != "gclk_o":
            failures.append(f"{name[1:]}: gate from {gates[0][0]} to {gates[0][1]}, not from clk_i to gclk_o")

    # Clock nets of the copies and group gates, by bank scope and copy index
    group_nets = {}
    copy_nets = []
    for kind, path, _, body in MODULE_INSTANCE.findall(text):
        bank = BANK_SCOPE.match(path)
        index = COPY_OF.findall(path)
        pins = dict(PIN.findall(body))
        if not bank or not index:
            continue
        key = (bank.group(1), index[-1])
        if kind == "bae_group_gate":
            if key in group_nets:
                failures.append(f"{bank.group(1)}: two group gates for copy {index[-1]}")
            group_nets[key] = pins.get("gclk_o", "").strip()
        else:
            copy_nets.append((path, key, pins.get("clk_i", "").strip()))

    grouped = {bank for bank, _ in group_nets}
    found = len(group_nets)
    if found != len(rtl_groups):
        failures.append(f"{found} group gates in the netlist, {len(rtl_groups)} in the RTL")
    for path, key, net in copy_nets:
        expected = group_nets.get(key) if key[0] in grouped else "clk_i"
        if net != expected:
            failures.append(f"{path}: clocked by {net or 'nothing'}, expected {expected}")
    return failures, found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", choices=["large", "small"], required=True)
    parser.add_argument("--rtlil", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--liberty", required=True)
    parser.add_argument("--top", choices=["bae_top", "bae_classifier"], default="bae_top")
    args = parser.parse_args()
    resets = ("u_reset",) if args.top == "bae_classifier" else ("u_cfg_reset", "u_core_reset")

    # The flow's elaboration of the RTL, with only constant bits removed
    rtl_stats = module_stats([
        f"read_rtlil {args.rtlil}",
        f"hierarchy -top {args.top}",
        "proc",
        "opt_expr A:keep_hierarchy",
        "opt_dff A:keep_hierarchy",
        "opt_clean A:keep_hierarchy",
        "techmap A:keep_hierarchy",
    ])
    rtl = copy_cells(rtl_stats, RTL_FLOP)
    rtl_gates = copy_cells(rtl_stats, RTL_GATE)
    rtl_groups = sorted(name for name in rtl_stats if GROUP_MODULE.match(name))

    netlist = copy_cells(
        module_stats([
            f"read_liberty -lib {args.liberty}",
            f"read_verilog {args.netlist}",
            f"hierarchy -top {args.top}",
        ]),
        CELL_FLOP,
    )
    with open(args.netlist, encoding="utf-8") as file:
        text = file.read()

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
        gated = [rtl_gates[name] for name in copies]
        if any(gated) and gated != [1] * len(copies):
            failures.append(f"{group[1:]}: clock gates per copy {gated} in the RTL")

    # A gated copy must keep exactly one gate of its own, fed by the core clock
    # and clocking every flop of the copy. A gate shared by the three copies
    # would pass the flop counts and the netlist upset test, yet one missed
    # edge would then leave all three copies behind.
    gated_copies = 0
    netlist_gates = 0
    for name in sorted(rtl):
        gates, flops = copy_clocks(text, name)
        netlist_gates += len(gates)
        if rtl_gates[name] == 0:
            if gates:
                failures.append(f"{name[1:]}: {len(gates)} clock gates, none in the RTL")
            continue
        gated_copies += 1
        if len(gates) != 1:
            failures.append(f"{name[1:]}: {len(gates)} clock gates in the netlist, 1 in the RTL")
            continue
        clock, gated_clock = gates[0]
        if clock != "clk_i":
            failures.append(f"{name[1:]}: gate clocked by {clock}")
        if not flops or any(flop != gated_clock for flop in flops):
            failures.append(f"{name[1:]}: flops not all clocked by the copy's own gate")

    # A group gate in front of the copy gates of one bank must reach one copy
    # index only, or a missed edge at a write would leave all three copies of
    # the written item behind
    group_failures, group_gates = group_clocks(text, rtl_groups)
    failures += group_failures

    # The reset voters must stay the four fixed cells of the consensus form
    for reset in resets:
        kept = re.search(rf"^module \\bae_reset_sync\${args.top}\.{reset} .*?^endmodule", text, re.M | re.S)
        scope, prefix = (kept.group(0), "") if kept else (text, rf"{reset}\.")
        for cell, kind in (("u_ab", "nand2"), ("u_bc", "nand2"), ("u_ca", "nand2"), ("u_or", "nand3")):
            if not re.search(rf"sg13g2_{kind}_1 \\{prefix}u_vote\.{cell} ", scope):
                failures.append(f"{reset} voter: cell {cell} ({kind}) missing")

    for failure in failures:
        print(f"copy check: {failure}")
    print(f"copy check, {args.top} {args.build} build: {len(groups)} groups, {len(rtl)} copies, "
          f"{sum(rtl.values())} flops in the RTL, {sum(netlist.get(n, 0) for n in rtl)} in the netlist, "
          f"{gated_copies} gated copies, {netlist_gates} gates in the netlist copies"
          + (f", {group_gates} group gates" if rtl_groups else ""))
    if not rtl:
        print("copy check: no copies found in the RTL")
        return 1
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

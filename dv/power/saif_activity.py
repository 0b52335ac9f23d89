#!/usr/bin/env python3
"""Turns a Verilator SAIF into a table of signal or pin, toggle density and duty for syn/power.tcl."""

import argparse
import re
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "netlist"))
import bae_netlist  # noqa: E402

INSTANCE = re.compile(r"^\s*\(INSTANCE\s+(\S+)")
NET = re.compile(r"^\s*\((\S+)\s+\(T0\s+(\d+)\)\s+\(T1\s+(\d+)\).*\(TC\s+(\d+)\)")
TIMESCALE = re.compile(r"\(TIMESCALE\s+(\d+)\s*(fs|ps|ns|us)\)")
UNITS = {"fs": 1e-15, "ps": 1e-12, "ns": 1e-9, "us": 1e-6}


def main(arguments=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("saif")
    parser.add_argument("output")
    parser.add_argument("--scope", default="bae_tb/dut", help="instance path of the design in the SAIF")
    parser.add_argument("--cycles", type=int, required=True, help="cycles in the activity window")
    parser.add_argument("--period", type=float, required=True, help="clock period in ns")
    parser.add_argument("--netlist", help="synthesized netlist whose flattened run the SAIF holds; "
                                          "the table then names its cell pins and ports as OpenSTA does")
    options = parser.parse_args(arguments)

    # The flattened netlist names every cell pin <cell>.<pin>, where the cell
    # path holds the kept hierarchy that OpenSTA separates with a slash
    pins = None
    ports = set()
    if options.netlist:
        try:
            modules = bae_netlist.read_netlist(options.netlist)
        except bae_netlist.NetlistError as error:
            print(f"saif_activity: {error}")
            return 1
        ports = set(modules[bae_netlist.TOP].directions)
        pins = {}
        for path, cell in bae_netlist.instances(modules):
            if cell.kind not in modules:
                for pin in cell.pins:
                    pins[f"{bae_netlist.dotted(path)}.{pin}"] = f"{bae_netlist.sta_name(path)}/{pin}"

    # Verilator counts toggles and high time from the window's start, but
    # its DURATION runs from time zero, so the window length is given here.
    window = options.cycles * options.period * 1e-9
    scope = options.scope.split("/")
    timescale = None
    stack = []
    depths = []
    depth = 0
    rows = []
    try:
        file = open(options.saif, encoding="utf-8")
    except OSError as error:
        print(f"saif_activity: cannot read {options.saif}: {error}")
        return 1
    with file:
        for line in file:
            if timescale is None:
                match = TIMESCALE.search(line)
                if match:
                    timescale = int(match.group(1)) * UNITS[match.group(2)]
            match = INSTANCE.match(line)
            if match:
                stack.append(match.group(1))
                depths.append(depth)
            else:
                match = NET.match(line)
                if match and stack[:len(scope)] == scope and timescale is not None:
                    name = ".".join(stack[len(scope):] + [match.group(1).replace("\\", "")])
                    if pins is not None:
                        if name in pins:
                            name = pins[name]
                        elif name.split("[")[0] not in ports:
                            continue
                    high = int(match.group(3)) * timescale
                    rows.append((name, int(match.group(4)) / window, min(1.0, high / window)))
            depth += line.count("(") - line.count(")")
            while depths and depth <= depths[-1]:
                depths.pop()
                stack.pop()

    if timescale is None or not rows:
        print(f"saif_activity: no signals below {options.scope} in {options.saif}")
        return 1
    with open(options.output, "w") as output:
        for name, density, duty in rows:
            output.write(f"{name} {density:.6g} {duty:.6g}\n")
    print(f"saif_activity: {len(rows)} signals over {options.cycles} cycles")
    return 0


if __name__ == "__main__":
    sys.exit(main())

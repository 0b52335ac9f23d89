#!/usr/bin/env python3
"""Renames the nets in an Icarus VCD of a flat netlist after the cell output pins that drive them, for OpenSTA."""

import argparse
import shutil
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "netlist"))
import bae_netlist  # noqa: E402


def drivers(path, top_name):
    """Cell and pin driving every net of the flat netlist, and the top's ports."""
    bae_netlist.TOP = top_name
    top = bae_netlist.read_netlist(path)[top_name]
    found = {}
    for cell in top.cells:
        for pin, text in cell.pins.items():
            if pin in bae_netlist.OUTPUT_PINS:
                bits = top.bits(text)
                if len(bits) == 1 and bits[0] is not None:
                    found[bits[0]] = (cell.name, pin)
    return found, set(top.directions)


def main(arguments=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("vcd", help="VCD with the nets of the netlist's top, as $dumpvars(1, dut) writes it")
    parser.add_argument("netlist", help="the flat netlist that was simulated")
    parser.add_argument("output")
    parser.add_argument("--scope", default="bae_netlist_tb/dut")
    parser.add_argument("--top", default=bae_netlist.TOP, help="module of the netlist's top")
    options = parser.parse_args(arguments)

    try:
        found, ports = drivers(options.netlist, options.top)
    except bae_netlist.NetlistError as error:
        print(f"vcd_pins: error: {error}")
        return 1
    scope = options.scope.split("/")
    stack = []
    renamed = 0
    with open(options.vcd, "rb") as source, open(options.output, "wb") as target:
        for raw in source:
            words = raw.decode().split()
            if words[:1] == ["$scope"]:
                stack.append(words[2])
            elif words[:1] == ["$upscope"]:
                stack.pop()
            elif words[:1] == ["$var"] and stack == scope and words[2] == "1" and len(words) == 6:
                name = words[4][1:] if words[4].startswith("\\") else words[4]
                if name in found and name not in ports:
                    cell, pin = found[name]
                    raw = f"$scope module {cell} $end\n$var wire 1 {words[3]} {pin} $end\n$upscope $end\n".encode()
                    renamed += 1
            target.write(raw)
            if words[:1] == ["$enddefinitions"]:
                break
        else:
            print(f"vcd_pins: error: no $enddefinitions in {options.vcd}")
            return 1
        shutil.copyfileobj(source, target, 1 << 24)
    print(f"vcd_pins: {renamed} nets renamed after their drivers")
    if renamed == 0:
        print(f"vcd_pins: error: no net of {options.netlist} in {options.vcd}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Finds the triplicated copies in a synthesized netlist and writes what the netlist benches and make power need."""

import argparse
import re
import sys
from collections import Counter, deque
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "tb"))
sys.path.insert(0, str(ROOT / "dv" / "model"))
import bae_model  # noqa: E402
import bae_upset_targets  # noqa: E402

TOP = "bae_top"
COPIES = 3
COPY_SCOPE = re.compile(r"g_copy\[(\d+)\]$")
SEGMENT_MODULE = "bae_weight_copy"
FLOP_CELL = re.compile(r"^sg13g2_s?df")
BUFFER_CELL = re.compile(r"^sg13g2_buf_")
INVERTER_CELL = re.compile(r"^sg13g2_inv_")
PORT_BIT = re.compile(r"^(d_i|q_o)(?:\[(\d+)\])?$")
OUTPUT_PINS = ("X", "Y", "Q", "Q_N", "GCLK", "L_HI", "L_LO", "Z")
SIMPLE_NAME = re.compile(r"^[A-Za-z_][A-Za-z0-9_]*$")

# Liberty state variable of every IHP flop, which stays the flop's register
# when Yosys flattens the cells
STATE = "IQ"

# Net of the flop state in the PDK's Verilog cell models
CELL_STATE_NET = "int_fwire_IQ"


class NetlistError(Exception):
    pass


# Reader for the structural Verilog that Yosys writes

IDENTIFIER = r"(?:\\\S+|[A-Za-z_][A-Za-z0-9_$]*)"
MODULE_LINE = re.compile(rf"^module ({IDENTIFIER})\s*\(")
DECLARATION = re.compile(rf"^\s*(input|output|inout|wire|reg)\s+(?:signed\s+)?(?:\[(\d+):(\d+)\]\s+)?({IDENTIFIER})\s*;")
CELL_START = re.compile(rf"^\s*({IDENTIFIER})\s+({IDENTIFIER})\s*\((.*)$")
PIN = re.compile(rf"^\s*\.({IDENTIFIER})\((.*)\),?$")
TOKEN = re.compile(rf"({IDENTIFIER})\s*(?:\[(\d+)(?::(\d+))?\])?|(\d+)'([bhd])([0-9a-fA-FxXzZ]+)|[{{}},]")


def plain(name):
    return name[1:] if name.startswith("\\") else name


class Cell:
    __slots__ = ("kind", "name", "pins", "closed")

    def __init__(self, kind, name):
        self.kind = kind
        self.name = name
        self.pins = {}
        self.closed = False


def add_pins(cell, text):
    """One line of a cell's connections. Yosys closes the cell on a line of its own, OpenROAD after the last pin."""
    text = text.strip()
    if text == ");":
        cell.closed = True
        return True
    if text.endswith(");"):
        text = text[:-2].rstrip()
        cell.closed = True
    match = PIN.match(text)
    if match:
        cell.pins[plain(match.group(1))] = match.group(2)
    return match is not None


class Module:
    def __init__(self, name):
        self.name = name
        self.ranges = {}
        self.directions = {}
        self.cells = []

    def bits(self, text):
        """Net bits of a connection, most significant first, with None for a constant bit."""
        bits = []
        for match in TOKEN.finditer(text):
            if match.group(1):
                name = plain(match.group(1))
                if match.group(2) is not None:
                    high = int(match.group(2))
                    low = int(match.group(3)) if match.group(3) is not None else high
                elif name in self.ranges:
                    high, low = self.ranges[name]
                else:
                    bits.append(name)
                    continue
                bits += [f"{name}[{index}]" for index in range(high, low - 1, -1 if high >= low else 1)]
            elif match.group(4):
                bits += [None] * int(match.group(4))
        return bits

    def bit(self, cell, pin):
        bits = self.bits(cell.pins.get(pin, ""))
        return bits[0] if len(bits) == 1 else None


def read_netlist(path):
    modules = {}
    module = None
    cell = None
    header = False
    try:
        file = open(path, encoding="utf-8")
    except OSError as error:
        raise NetlistError(f"cannot read {path}: {error}") from None
    with file:
        for line in file:
            if module is None:
                match = MODULE_LINE.match(line)
                if match:
                    module = Module(plain(match.group(1)))
                    header = not line.rstrip().endswith(");")
                continue
            if header:
                header = not line.rstrip().endswith(");")
                continue
            if cell is not None:
                if not add_pins(cell, line):
                    raise NetlistError(f"{path}: cannot read line {line.rstrip()!r}")
                if cell.closed:
                    module.cells.append(cell)
                    cell = None
                continue
            stripped = line.strip()
            if not stripped or stripped.startswith("(*"):
                continue
            if stripped == "endmodule":
                modules[module.name] = module
                module = None
                continue
            match = DECLARATION.match(line)
            if match:
                name = plain(match.group(4))
                if match.group(2) is not None:
                    module.ranges[name] = (int(match.group(2)), int(match.group(3)))
                if match.group(1) in ("input", "output", "inout"):
                    module.directions[name] = match.group(1)
                continue
            match = CELL_START.match(line)
            if match:
                cell = Cell(plain(match.group(1)), plain(match.group(2)))
                if match.group(3).strip() and not add_pins(cell, match.group(3)):
                    raise NetlistError(f"{path}: cannot read line {line.rstrip()!r}")
                if cell.closed:
                    module.cells.append(cell)
                    cell = None
                continue
            raise NetlistError(f"{path}: cannot read line {line.rstrip()!r}")
    if module is not None:
        raise NetlistError(f"{path}: module {module.name} has no end")
    if TOP not in modules:
        raise NetlistError(f"{path}: no module {TOP}")
    return modules


def instances(modules, name=None, path=()):
    """Every cell below a module at any depth, as (instance path, cell), parents before their insides."""
    for cell in modules[name or TOP].cells:
        yield path + (cell.name,), cell
        if cell.kind in modules:
            yield from instances(modules, cell.kind, path + (cell.name,))


# Names of one instance path in each tool. Yosys joins the levels with dots
# when it flattens, OpenSTA with slashes, and Icarus needs every level that
# is no simple identifier escaped.

def dotted(path):
    return ".".join(path)


def sta_name(path):
    return "/".join(path)


def icarus_name(path):
    return "dut." + ".".join(level if SIMPLE_NAME.match(level) else f"\\{level} " for level in path)


def flat_name(path):
    return f"dut.\\{dotted(path)} "


def flattened_name(path):
    return f"dut.\\{sta_name(path)} "


# Copies in the netlist

class Copy:
    def __init__(self, path, module, group, index, kind):
        self.path = path
        self.module = module
        self.group = group
        self.index = index
        self.kind = kind
        self.flops = {}
        self.clocks = set()
        self.width = 0

    @property
    def name(self):
        return dotted(self.path)


def split_copy(name):
    """Group name and copy index of a copy's instance name, as the RTL list names them."""
    parts = re.split(r"\.(?![^\[]*\])", name)
    for index in range(len(parts) - 1, -1, -1):
        match = COPY_SCOPE.match(parts[index])
        if match:
            group = parts[:index] + parts[index + 1:]
            if group[-1] == bae_upset_targets.COPY_INSTANCE:
                group = group[:-1]
            return ".".join(group), int(match.group(1))
    return None, None


def copy_bits(module):
    """Flop of every copy bit and whether it holds the bit inverted.

    A flop loads its bit of d_i directly or through an inverter, and drives its bit of q_o directly or
    through a buffer or an inverter. Synthesis stores a bit that resets to one inverted, because every
    IHP flop resets to zero."""
    drivers = {}
    loads = {}
    for cell in module.cells:
        buffer = BUFFER_CELL.match(cell.kind)
        if buffer or INVERTER_CELL.match(cell.kind):
            output = module.bit(cell, "X" if buffer else "Y")
            source = module.bit(cell, "A")
            if output is not None and source is not None:
                drivers[output] = (source, not buffer)
                loads.setdefault(source, []).append((output, not buffer))

    def port_index(bit, port):
        match = PORT_BIT.match(bit or "")
        return int(match.group(2) or 0) if match and match.group(1) == port else None

    bits = {}
    clocks = set()
    for cell in module.cells:
        if not FLOP_CELL.match(cell.kind):
            continue
        found = set()
        data = module.bit(cell, "D")
        if port_index(data, "d_i") is not None:
            found.add((port_index(data, "d_i"), False))
        elif data in drivers and port_index(drivers[data][0], "d_i") is not None:
            found.add((port_index(drivers[data][0], "d_i"), drivers[data][1]))
        state = module.bit(cell, "Q")
        if port_index(state, "q_o") is not None:
            found.add((port_index(state, "q_o"), False))
        for output, inverted in loads.get(state, []):
            if port_index(output, "q_o") is not None:
                found.add((port_index(output, "q_o"), inverted))
        if len(found) != 1:
            raise NetlistError(f"{module.name}: cannot tell which bit flop {cell.name} holds")
        index, inverted = found.pop()
        if index in bits:
            raise NetlistError(f"{module.name}: flops {bits[index][0]} and {cell.name} both hold bit {index}")
        bits[index] = (cell.name, inverted)
        clocks.add(module.bit(cell, "CLK"))
    return bits, clocks


def find_copies(modules):
    """Every kept hierarchy in a g_copy scope is a copy. Returns the copies and the other kept hierarchies."""
    copies = []
    others = []
    for path, cell in instances(modules):
        if cell.kind not in modules:
            continue
        group, index = split_copy(dotted(path))
        if group is None:
            others.append(dotted(path))
            continue
        kind = "segment" if cell.kind.split("$")[0] == SEGMENT_MODULE else "register"
        copy = Copy(path, cell.kind, group, index, kind)
        copy.flops, copy.clocks = copy_bits(modules[cell.kind])
        high, low = modules[cell.kind].ranges.get("d_i", (0, 0))
        copy.width = abs(high - low) + 1
        copies.append(copy)
    return copies, others


# Comparison with the RTL list

def rtl_list(file_list, verilator):
    try:
        registers, segments = bae_upset_targets.design_list(verilator, file_list, TOP)
    except bae_upset_targets.TargetError as error:
        raise NetlistError(f"RTL list: {error}") from None
    registers = {".".join(name): copies[0][1] for name, copies in registers.items()}
    segments = {".".join(name): copies[0][1] for name, copies in segments.items()}
    return registers, segments


class Group:
    def __init__(self, name, kind):
        self.name = name
        self.kind = kind
        self.copies = {}
        self.width = 0
        self.bank = 0
        self.first_item = 0
        self.item_width = 0
        self.masks = []


def compare(copies, registers, segments):
    """Groups of three copies, checked against the RTL list. Returns the groups, those the list lacks and the errors."""
    groups = {}
    failures = []
    for copy in copies:
        group = groups.setdefault(copy.group, Group(copy.group, copy.kind))
        if group.kind != copy.kind:
            failures.append(f"{copy.group}: copies of different kinds")
        if copy.index in group.copies:
            failures.append(f"{copy.group}: copy {copy.index} twice")
        group.copies[copy.index] = copy

    for name, group in groups.items():
        if sorted(group.copies) != list(range(COPIES)):
            failures.append(f"{name}: copies {sorted(group.copies)} in the netlist")
        elif len({tuple(sorted(copy.flops)) for copy in group.copies.values()}) != 1:
            failures.append(f"{name}: the copies hold different bits")

    # Every register and segment of the RTL, with all its bits
    for name, width in registers.items():
        group = groups.get(name)
        if group is None:
            failures.append(f"{name}: register of the RTL list missing from the netlist")
            continue
        group.width = width
        for copy in group.copies.values():
            missing = sorted(set(range(width)) - set(copy.flops))
            extra = sorted(set(copy.flops) - set(range(width)))
            if missing:
                failures.append(f"{copy.name}: no flop for bits {missing}")
            if extra:
                failures.append(f"{copy.name}: flops for bits {extra} past its width of {width}")
    for name, segment in segments.items():
        group = groups.get(name)
        if group is None:
            failures.append(f"{name}: weight segment of the RTL list missing from the netlist")
            continue
        group.bank = segment.bank
        group.first_item = segment.first_item
        group.item_width = segment.item_width
        group.masks = segment.masks
        width = next(iter(group.copies.values())).width
        if width != len(segment.masks) * segment.item_width:
            failures.append(f"{name}: {width} bits do not hold {len(segment.masks)} items of {segment.item_width}")
            continue
        stored = segment.stored()
        for copy in group.copies.values():
            missing = sorted(stored - set(copy.flops))
            extra = sorted(set(copy.flops) - stored)
            if missing:
                failures.append(f"{copy.name}: no flop for stored bits {missing}")
            if extra:
                failures.append(f"{copy.name}: flops for bits {extra} that hold no item bit")

    expected = COPIES * (len(registers) + len(segments))
    kept = sum(len(groups[name].copies) for name in list(registers) + list(segments) if name in groups)
    if kept < expected:
        failures.append(f"the netlist holds {kept} of the {expected} copies of the RTL list")

    # Kept copies that the RTL list does not know are flipped as registers
    extra = [name for name in groups if name not in registers and name not in segments]
    for name in extra:
        group = groups[name]
        if group.kind == "segment":
            failures.append(f"{name}: weight segment missing from the RTL list")
        elif group.copies.get(0) and group.copies[0].flops:
            group.width = max(group.copies[0].flops) + 1
    return groups, extra, failures


# Verilator: the injector's access functions on the flattened netlist

def flat_state(path):
    return flat_name(path + (STATE,))


def hierarchical_state(path):
    return f"{icarus_name(path)}.{STATE}"


def state_read(state_name, copy, bit):
    name, inverted = copy.flops[bit]
    return ("~" if inverted else "") + state_name(copy.path + (name,))


def state_write(state_name, copy, bit, value):
    name, inverted = copy.flops[bit]
    return f"{state_name(copy.path + (name,))} = " + ("~" if inverted else "") + f"{value};"


def case_block(lines, selector, entries, default):
    lines.append(f"  case ({selector})")
    for key, body in entries:
        if len(body) == 1:
            lines.append(f"    {key}: {body[0]}")
        else:
            lines.append(f"    {key}: begin")
            lines += [f"      {statement}" for statement in body]
            lines.append("    end")
    lines.append(f"    default: {default}")
    lines.append("  endcase")


def state_force(state_name, copy, bit, value):
    name, inverted = copy.flops[bit]
    state = state_name(copy.path + (name,))
    return f"if ({value} ^ 1'b{int(inverted)}) force {state} = 1'b1; else force {state} = 1'b0;"


def copy_access(lines, kind, value_type, entries, state_name, forced=False):
    """Read and write functions of one kind of copy, from (bit, value expression) lists per copy.

    With forced, a write is a task that forces the state nets of the PDK's cell models, and the copy is released
    just after its own clock or reset next moves the cells, which then hold the same value."""
    reads = [(key, [f"{value} = {state_read(state_name, copy, bit)};" for bit, value in bits])
             for key, copy, bits in entries]
    lines += [f"function automatic {value_type} {kind}_copy(input int unsigned {kind}, input int unsigned copy);",
              f"  {value_type} value = '0;"]
    case_block(lines, f"{COPIES} * {kind} + copy", reads, ";")
    lines += ["  return value;", "endfunction", ""]
    if not forced:
        writes = [(key, [state_write(state_name, copy, bit, value) for bit, value in bits])
                  for key, copy, bits in entries]
        lines += [f"function automatic void set_{kind}_copy(input int unsigned {kind}, input int unsigned copy,",
                  f"                                         input {value_type} value);"]
        case_block(lines, f"{COPIES} * {kind} + copy", writes, ";")
        lines += ["endfunction", ""]
        return
    held = f"held_{kind}"
    writes = [(key, [state_force(state_name, copy, bit, value) for bit, value in bits] + [f"{held}[{key}] = 1'b1;"])
              for key, copy, bits in entries]
    lines += [f"reg {held}[0:{COPIES * len(entries) - 1}];", ""]
    lines += [f"task automatic set_{kind}_copy(input int unsigned {kind}, input int unsigned copy,",
              f"                              input {value_type} value);"]
    case_block(lines, f"{COPIES} * {kind} + copy", writes, ";")
    lines += ["endtask", ""]
    for key, copy, bits in entries:
        lines.append(f"initial {held}[{key}] = 1'b0;")
        if not copy.flops:
            continue
        if len(copy.clocks) != 1:
            raise NetlistError(f"{copy.name}: flops on {len(copy.clocks)} clocks")
        first = icarus_name(copy.path + (copy.flops[min(copy.flops)][0],))
        lines += [f"always @(posedge {first}.CLK or negedge {first}.RESET_B)",
                  f"  if ({held}[{key}]) begin",
                  "    #0.001;"]
        lines += [f"    release {state_name(copy.path + (name,))};" for name, _ in copy.flops.values()]
        lines += [f"    {held}[{key}] = 1'b0;", "  end", ""]


def cell_state(path):
    return f"{icarus_name(path)}.{CELL_STATE_NET}"


def verilator_targets(groups, source, state_name, forced=False):
    registers = [group for group in groups.values() if group.kind == "register" and group.width]
    segments = [group for group in groups.values() if group.kind == "segment"]
    lines = [f"// Generated by dv/netlist/bae_netlist.py from {source}",
             "",
             f"localparam int unsigned REGISTERS = {len(registers)};",
             f"localparam int unsigned SEGMENT_GROUPS = {len(segments)};",
             f"localparam int unsigned SEGMENT_SLOTS = {len(segments[0].masks)};",
             f"localparam int unsigned REGISTER_BITS = {max(group.width for group in registers)};",
             "",
             "typedef logic [REGISTER_BITS-1:0] register_value_t;",
             "typedef bae_item_t [ITEMS_PER_SEGMENT-1:0] segment_value_t;",
             ""]

    lines += ["function automatic string register_name(input int unsigned register);"]
    case_block(lines, "register", [(index, [f'return "{group.name}";']) for index, group in enumerate(registers)],
               'return "";')
    lines += ["endfunction", ""]
    lines += ["function automatic int unsigned register_width(input int unsigned register);"]
    case_block(lines, "register", [(index, [f"return {group.width};"]) for index, group in enumerate(registers)],
               "return 0;")
    lines += ["endfunction", ""]
    copy_access(lines, "register", "register_value_t",
                [(COPIES * index + number, group.copies[number],
                  [(bit, f"value[{bit}]") for bit in sorted(group.copies[number].flops)])
                 for index, group in enumerate(registers) for number in range(COPIES)], state_name, forced)

    lines += ["function automatic int unsigned segment_bank(input int unsigned segment);"]
    case_block(lines, "segment", [(index, [f"return {group.bank};"]) for index, group in enumerate(segments)],
               "return 0;")
    lines += ["endfunction", ""]
    lines += ["function automatic int unsigned segment_first_item(input int unsigned segment);"]
    case_block(lines, "segment", [(index, [f"return {group.first_item};"]) for index, group in enumerate(segments)],
               "return 0;")
    lines += ["endfunction", ""]
    lines += ["function automatic segment_value_t segment_mask(input int unsigned segment);"]
    case_block(lines, "segment", [(index, ["return {" + ", ".join(f"{group.item_width}'h{mask:x}"
                                                               for mask in reversed(group.masks)) + "};"])
                                  for index, group in enumerate(segments)], "return '0;")
    lines += ["endfunction", ""]

    # A segment value is an array of items, so copy bit k is bit k % ITEM_W of item k / ITEM_W
    copy_access(lines, "segment", "segment_value_t",
                [(COPIES * index + number, group.copies[number],
                  [(bit, "value[{}][{}]".format(*divmod(bit, group.item_width)))
                   for bit in sorted(group.copies[number].flops)])
                 for index, group in enumerate(segments) for number in range(COPIES)], state_name, forced)
    if not forced:
        lines += bae_upset_targets.ACCESS_CLASS.split("\n")
    return "\n".join(lines)


def check_flat(groups, flat_path):
    """Every flop state that the include names must be a register of the flattened netlist."""
    try:
        text = Path(flat_path).read_text(encoding="utf-8")
    except OSError as error:
        raise NetlistError(f"cannot read {flat_path}: {error}") from None
    registers = set(re.findall(r"^\s*reg\s+(?:\[\d+:\d+\]\s+)?\\(\S+)\s*;", text, re.MULTILINE))
    missing = [dotted(copy.path + (name, STATE)) for group in groups.values() for copy in group.copies.values()
               for name, _ in copy.flops.values() if dotted(copy.path + (name, STATE)) not in registers]
    if missing:
        raise NetlistError(f"{flat_path}: {len(missing)} flop states not found, first {missing[0]}")


def check_flattened(groups, flattened):
    """Every copy flop must keep its cell in the netlist that OpenROAD flattened."""
    kinds = {cell.name: cell.kind for cell in flattened[TOP].cells}
    missing = [sta_name(copy.path + (name,)) for group in groups.values() for copy in group.copies.values()
               for name, _ in copy.flops.values() if not FLOP_CELL.match(kinds.get(sta_name(copy.path + (name,)), ""))]
    if missing:
        raise NetlistError(f"{len(missing)} copy flops missing from the flattened netlist, first {missing[0]}")


# Icarus: weight preload on the PDK's cell models, and the nets make power reads

def dump_lines(modules, flattened):
    """Nets of the flat netlist's top, and the output pins that drive an output port.

    Icarus takes one $dumpvars call per pin ever more slowly, so the nets go in one call, and
    dv/power/vcd_pins.py renames each after its driver. A port bit cannot be renamed that way."""
    if not flattened:
        return ["    $dumpvars(0, dut);"]
    top = modules[TOP]
    lines = ["    $dumpvars(1, dut);"]
    for cell in top.cells:
        if cell.kind in modules:
            raise NetlistError(f"{cell.name}: a hierarchy in the flattened netlist")
        for pin, text in cell.pins.items():
            bits = top.bits(text) if pin in OUTPUT_PINS else []
            if len(bits) == 1 and bits[0] and top.directions.get(bits[0].split("[")[0]) == "output":
                lines.append(f"    $dumpvars(0, {flattened_name((cell.name,))}.{pin});")
    return lines


def icarus_access(groups, ports, build, source, modules, flattened):
    segments = [group for group in groups.values() if group.kind == "segment"]
    held = COPIES * len(segments)
    cell_name = flattened_name if flattened else icarus_name
    lines = [f"// Generated by dv/netlist/bae_netlist.py from {source}",
             "",
             f"localparam integer LANES = {ports['lane_word_i'] // 32};",
             f"localparam integer LINK_W = {ports['link_word_o']};",
             f"localparam integer ITEMS = {build.items};",
             "",
             f"reg preload_held[0:{held - 1}];",
             "integer preload_index;",
             "",
             f"initial for (preload_index = 0; preload_index < {held}; preload_index = preload_index + 1)",
             "  preload_held[preload_index] = 1'b0;",
             ""]

    # The cell model keeps its state in a UDP, which takes no deposit, so
    # the state net is forced until the flop's own clock or reset next moves
    # the cell, which then holds the same value
    forces = []
    releases = []
    for index, group in enumerate(segments):
        for number in range(COPIES):
            copy = group.copies[number]
            if not copy.flops:
                continue
            if len(copy.clocks) != 1:
                raise NetlistError(f"{copy.name}: flops on {len(copy.clocks)} clocks")
            for bit in sorted(copy.flops):
                slot, position = divmod(bit, group.item_width)
                name, inverted = copy.flops[bit]
                state = f"{cell_name(copy.path + (name,))}.{CELL_STATE_NET}"
                value = f"preload_value[{group.bank}][{group.first_item + slot}][{position}]"
                forces.append(f"if ({value} ^ 1'b{int(inverted)}) force {state} = 1'b1; else force {state} = 1'b0;")
            flag = f"preload_held[{COPIES * index + number}]"
            forces.append(f"{flag} = 1'b1;")
            first = cell_name(copy.path + (copy.flops[min(copy.flops)][0],))
            releases += [f"always @(posedge {first}.CLK or negedge {first}.RESET_B)",
                         f"  if ({flag}) begin",
                         "    #0.001;"]
            releases += [f"    release {cell_name(copy.path + (name,))}.{CELL_STATE_NET};"
                         for name, _ in copy.flops.values()]
            releases += [f"    {flag} = 1'b0;", "  end", ""]
    lines += ["task preload_all;", "  begin"]
    lines += [f"    {statement}" for statement in forces]
    lines += ["  end", "endtask", ""]
    lines += releases
    lines += ["task dump_activity;", "  begin"] + dump_lines(modules, flattened) + ["  end", "endtask", ""]
    return "\n".join(lines)


# Units for the power split

def unit_of(name):
    head = re.split(r"[./]", name, maxsplit=1)[0]
    return head if head.startswith("u_") and head != name else None


def cell_units(modules):
    """Unit of every leaf cell, keyed by its OpenSTA name, with how it was found.

    A cell inside a kept hierarchy belongs to the unit that the hierarchy's name starts with. A cell of
    the top takes the unit its own name or its output net's name starts with, or else that of the nearest
    such cell downstream, found by one walk backwards from all of them at once, and failing that of the
    nearest one upstream."""
    top = modules[TOP]
    driver = {}
    inputs = {}
    outputs = {}
    for cell in top.cells:
        definition = modules.get(cell.kind)
        inputs[cell.name] = []
        outputs[cell.name] = []
        for pin, text in cell.pins.items():
            bits = [bit for bit in top.bits(text) if bit is not None]
            direction = definition.directions.get(pin) if definition else None
            if direction == "output" or (definition is None and pin in OUTPUT_PINS):
                outputs[cell.name] += bits
                for bit in bits:
                    driver[bit] = cell.name
            else:
                inputs[cell.name] += bits
    loads = {}
    for name, bits in inputs.items():
        for bit in bits:
            loads.setdefault(bit, []).append(name)

    units = {}
    for cell in top.cells:
        unit = unit_of(cell.name) or (cell.name if cell.kind in modules and cell.name.startswith("u_") else None)
        if unit:
            units[cell.name] = (unit, "hierarchy" if cell.kind in modules else "name")
            continue
        for bit in outputs[cell.name]:
            if unit_of(bit):
                units[cell.name] = (unit_of(bit), "net")
                break

    # Downstream, from every named cell back to the drivers of its inputs
    queue = deque(units)
    while queue:
        name = queue.popleft()
        for bit in inputs[name]:
            source = driver.get(bit)
            if source is not None and source not in units:
                units[source] = (units[name][0], "downstream")
                queue.append(source)

    # Upstream, for cells that feed nothing named
    queue = deque(units)
    while queue:
        name = queue.popleft()
        for bit in outputs[name]:
            for load in loads.get(bit, []):
                if load not in units:
                    units[load] = (units[name][0], "upstream")
                    queue.append(load)

    leaves = {}
    for path, cell in instances(modules):
        if cell.kind not in modules:
            leaves[sta_name(path)] = units.get(path[0], ("top", "none"))
    return leaves


def main(arguments=None):
    global TOP
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", help="synthesized netlist (1_2_yosys.v)")
    parser.add_argument("--top", default=TOP, help="top module (bae_top or bae_classifier)")
    parser.add_argument("--build", choices=list(bae_model.SHAPES), help="autoencoder build, needed for --icarus")
    parser.add_argument("--file-list", required=True, help="RTL file list to compare the copies with")
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("--flat", help="flattened netlist, checked for every flop state the include names")
    parser.add_argument("--targets", help="write the upset injector's include for the flattened netlist")
    parser.add_argument("--icarus-targets",
                        help="write the copy access of the Icarus upset bench, which runs on the PDK's cell models and "
                             "cannot compile bae_pkg")
    parser.add_argument("--hierarchical", action="store_true",
                        help="name the flop states in --targets through the netlist's hierarchy, for a bench that "
                             "runs the netlist unflattened on the Liberty cell models")
    parser.add_argument("--flattened", help="the same netlist flattened by OpenROAD (syn/place_start.tcl); --icarus "
                        "and --units are then written for it, with the copies found in the synthesized netlist")
    parser.add_argument("--icarus", help="write the include of the Icarus bench")
    parser.add_argument("--units", help="write the unit of every cell, for make power")
    options = parser.parse_args(arguments)
    TOP = options.top

    try:
        modules = read_netlist(options.netlist)
        copies, others = find_copies(modules)
        build = bae_model.Build(options.build) if options.build else None
        registers, segments = rtl_list(options.file_list, options.verilator)
        groups, extra, failures = compare(copies, registers, segments)

        segment_groups = sum(group.kind == "segment" for group in groups.values())
        print(f"bae_netlist: {len(copies)} copies in {len(groups)} groups ({segment_groups} weight segments), "
              f"{sum(len(copy.flops) for copy in copies)} flops")
        print(f"bae_netlist: the RTL list has {len(registers)} registers and {len(segments)} weight segments, "
              f"{COPIES * (len(registers) + len(segments))} copies")
        if others:
            print(f"bae_netlist: {len(others)} other kept hierarchies: {', '.join(others)}")
        for name in extra:
            print(f"bae_netlist: {name} is kept in the netlist but missing from the RTL list, flipped as a register")
        for failure in failures:
            print(f"bae_netlist: error: {failure}")
        if failures or not copies:
            raise NetlistError(f"{len(failures)} copy errors" if failures else "no copies in the netlist")

        source = Path(options.netlist).name
        flattened = None
        if options.flattened:
            flattened = read_netlist(options.flattened)
            check_flattened(groups, flattened)
            source = Path(options.flattened).name
        if options.targets:
            if options.flat:
                check_flat(groups, options.flat)
            state_name = hierarchical_state if options.hierarchical else flat_state
            Path(options.targets).write_text(verilator_targets(groups, source, state_name) + "\n")
        if options.icarus_targets:
            top = modules[TOP]
            ports = {name: abs(top.ranges[name][0] - top.ranges[name][1]) + 1 if name in top.ranges else 1
                     for name in top.directions}
            segments = [group for group in groups.values() if group.kind == "segment"]
            item_width = max(group.item_width for group in segments)
            header, rest = verilator_targets(groups, source, cell_state, forced=True).split("\n", 1)
            widths = []
            if "lane_word_i" in ports:
                widths.append(f"localparam int unsigned LANES = {ports['lane_word_i'] // 32};")
            link = "link_word_o" if "link_word_o" in ports else "link_word_i"
            widths.append(f"localparam int unsigned LINK_W = {ports[link]};")
            if "decision_o" in ports:
                widths.append(f"localparam int unsigned DECISION_W = {ports['decision_o']};")
            Path(options.icarus_targets).write_text("\n".join([
                header, ""] + widths + [
                f"localparam int unsigned ITEMS_PER_SEGMENT = {len(segments[0].masks)};",
                f"typedef logic [{item_width - 1}:0] bae_item_t;", rest]) + "\n")
        if options.icarus:
            if build is None:
                raise NetlistError("--icarus needs --build")
            top = (flattened or modules)[TOP]
            ports = {name: abs(top.ranges[name][0] - top.ranges[name][1]) + 1 if name in top.ranges else 1
                     for name in top.directions}
            Path(options.icarus).write_text(icarus_access(groups, ports, build, source, flattened or modules,
                                                          flattened is not None) + "\n")
        if options.units:
            units = cell_units(flattened or modules)
            with open(options.units, "w") as file:
                for name, (unit, how) in sorted(units.items()):
                    file.write(f"{name} {unit} {how}\n")
            counts = Counter(how for _, how in units.values())
            print(f"bae_netlist: {len(units)} cells given a unit, "
                  + ", ".join(f"{count} by {how}" for how, count in sorted(counts.items())))
    except NetlistError as error:
        print(f"bae_netlist: error: {error}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())

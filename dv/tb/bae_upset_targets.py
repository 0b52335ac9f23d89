#!/usr/bin/env python3
"""Generates the upset injector's list of protected copies from the elaborated design."""

import argparse
import json
import re
import subprocess
import sys
import tempfile
from pathlib import Path

COPIES = 3
REGISTER_MODULE = "bae_tmr_copy"
SEGMENT_MODULE = "bae_weight_copy"
COPY_INSTANCE = "u_copy"
COPY_SCOPE = re.compile(r"g_copy\[(\d+)\]$")
BANK_SCOPE = re.compile(r"g_bank\[(\d+)\]$")
SEGMENT_SCOPE = re.compile(r"g_segment\[(\d+)\]$")
CONSTANT = re.compile(r"\d*'s?([hdb])([0-9a-fA-F]+)$")
BASES = {"h": 16, "d": 10, "b": 2}


class TargetError(Exception):
    pass


def elaborate(verilator, file_list, top):
    with tempfile.TemporaryDirectory() as folder:
        tree = Path(folder) / "tree.json"
        command = [verilator, "--json-only", "-f", file_list, "--top-module", top, "-Mdir", folder,
                   "--json-only-output", str(tree)]
        result = subprocess.run(command, capture_output=True, text=True)
        if result.returncode:
            raise TargetError(f"{' '.join(command)} failed\n{result.stdout}{result.stderr}")
        with open(tree) as file:
            return json.load(file)


def cells(node, scope, found):
    """Instances directly below node, each with the generate scopes that hold it."""
    if isinstance(node, list):
        for child in node:
            cells(child, scope, found)
        return
    if not isinstance(node, dict):
        return
    if node.get("type") == "CELL":
        found.append((scope + [node["name"]], node["modp"]))
        return
    if node.get("type") == "GENBLOCK" and node.get("name"):
        scope = scope + [node["name"]]
    for value in node.values():
        if isinstance(value, (list, dict)):
            cells(value, scope, found)


def instances(tree, top):
    """Every instance below top as (path, module node), in source order."""
    modules = {module["addr"]: module for module in tree["modulesp"]}
    roots = [module for module in tree["modulesp"] if module["name"] == top]
    if not roots:
        raise TargetError(f"no module {top} in the elaborated design")
    found = []

    def walk(module, path):
        below = []
        cells(module.get("stmtsp", []), [], below)
        for scope, address in below:
            child = modules[address]
            found.append((path + scope, child))
            walk(child, path + scope)

    walk(roots[0], [])
    return found


def parameter(module, name):
    for statement in module.get("stmtsp", []):
        if statement.get("type") == "VAR" and statement.get("name") == name and statement.get("valuep"):
            match = CONSTANT.match(statement["valuep"][0]["name"])
            if match:
                return int(match.group(2), BASES[match.group(1)])
    raise TargetError(f"module {module['name']} has no constant parameter {name}")


def split_copy(path):
    """Register name and copy index. A copy inside a bae_tmr_reg is named after that register."""
    for index in range(len(path) - 1, -1, -1):
        match = COPY_SCOPE.match(path[index])
        if match:
            name = path[:index] + path[index + 1:]
            if name[-1] == COPY_INSTANCE:
                name = name[:-1]
            return tuple(name), int(match.group(1))
    raise TargetError(f"{'.'.join(path)} sits in no g_copy scope")


def group(found, module_name, describe):
    """Copies of one kind, grouped by the protected register they belong to."""
    groups = {}
    for path, module in found:
        if module.get("origName") != module_name:
            continue
        name, copy = split_copy(path)
        groups.setdefault(name, {})[copy] = (".".join(path), describe(path, module))
    for name, copies in groups.items():
        if sorted(copies) != list(range(COPIES)):
            raise TargetError(f"{'.'.join(name)} has copies {sorted(copies)}")
        if len({detail for _, detail in copies.values()}) != 1:
            raise TargetError(f"the copies of {'.'.join(name)} differ")
    return groups


def scope_index(path, scope, what):
    found = [int(match.group(1)) for match in map(scope.match, path) if match]
    if len(found) != 1:
        raise TargetError(f"cannot tell the {what} of {'.'.join(path)}")
    return found[0]


class Segment:
    """One weight segment as its copies store it: bank, first item, item width and the bits each item keeps."""

    def __init__(self, bank, index, item_width, masks):
        self.bank = bank
        self.index = index
        self.item_width = item_width
        self.masks = masks
        self.first_item = index * len(masks)

    def __eq__(self, other):
        return vars(self) == vars(other)

    def __hash__(self):
        return hash((self.bank, self.index))

    def stored(self):
        """Bit positions of the copy value that hold an item bit."""
        return {slot * self.item_width + bit for slot, mask in enumerate(self.masks)
                for bit in range(self.item_width) if mask >> bit & 1}


def segment_detail(path, module):
    """A weight copy's segment, from the store's generate scopes and the copy's parameters."""
    item_width = parameter(module, "ITEM_W")
    count = parameter(module, "ITEM_COUNT")
    mask = parameter(module, "ITEM_MASK")
    masks = [(mask >> (slot * item_width)) & ((1 << item_width) - 1) for slot in range(count)]
    return Segment(scope_index(path, BANK_SCOPE, "bank"), scope_index(path, SEGMENT_SCOPE, "segment"),
                   item_width, masks)


def design_list(verilator, file_list, top):
    """Protected registers (name to width) and weight segments (name to Segment) of the elaborated design."""
    found = instances(elaborate(verilator, file_list, top), top)
    registers = group(found, REGISTER_MODULE, lambda path, module: parameter(module, "WIDTH"))
    segments = group(found, SEGMENT_MODULE, segment_detail)
    if not registers or not segments:
        raise TargetError(f"found {len(registers)} registers and {len(segments)} weight segments in {top}")
    return registers, segments


# bae_upset_pkg::upset_targets on the functions above, and the flips that its
# injector picks, shared by the injectors of both blocks
ACCESS_CLASS = """
class upset_access extends bae_upset_pkg::upset_targets;
  virtual function int unsigned registers();
    return REGISTERS;
  endfunction

  virtual function string register_label(input int unsigned register);
    return register_name(register);
  endfunction

  virtual function int unsigned register_bits(input int unsigned register);
    return register_width(register);
  endfunction

  virtual function bae_upset_pkg::upset_register_t read_register(input int unsigned register,
                                                                 input int unsigned copy);
    return bae_upset_pkg::upset_register_t'(register_copy(register, copy));
  endfunction

  virtual function int unsigned segments();
    return SEGMENT_GROUPS;
  endfunction

  virtual function int unsigned slots();
    return SEGMENT_SLOTS;
  endfunction

  virtual function int unsigned bank_of(input int unsigned segment);
    return segment_bank(segment);
  endfunction

  virtual function int unsigned first_item_of(input int unsigned segment);
    return segment_first_item(segment);
  endfunction

  virtual function bae_upset_pkg::upset_item_t stored_mask(input int unsigned segment,
                                                           input int unsigned slot);
    segment_value_t mask = segment_mask(segment);
    return bae_upset_pkg::upset_item_t'(mask[slot]);
  endfunction

  virtual function bae_upset_pkg::upset_item_t read_item(input int unsigned segment,
                                                         input int unsigned slot,
                                                         input int unsigned copy);
    segment_value_t value = segment_copy(segment, copy);
    return bae_upset_pkg::upset_item_t'(value[slot]);
  endfunction

endclass

// A flip picked by bae_upset_pkg's injector, made from the module's own
// process; returns whether the copy changed as asked
function automatic logic flip_copy(input bae_upset_pkg::upset_t upset);
  register_value_t register_value;
  segment_value_t  segment_value;

  if (upset.kind == bae_upset_pkg::UPSET_REGISTER) begin
    register_value = register_copy(upset.target, upset.copy);
    set_register_copy(upset.target, upset.copy,
                      register_value ^ (register_value_t'(1) << upset.bit_index));
    return register_copy(upset.target, upset.copy) != register_value;
  end
  segment_value = segment_copy(upset.target, upset.copy);
  segment_value[upset.slot][upset.bit_index] = !segment_value[upset.slot][upset.bit_index];
  set_segment_copy(upset.target, upset.copy, segment_value);
  return segment_copy(upset.target, upset.copy) == segment_value;
endfunction"""


def case_lines(entries, indent):
    return [f"{indent}{key}: {text};" for key, text in entries]


def function_lines(header, selector, entries, default):
    """A function of the list: one case per register, segment or copy."""
    return header + [f"  case ({selector})"] + case_lines(entries, "    ") + \
        [f"    default: {default};", "  endcase", "endfunction", ""]


def render(registers, segments, instance, source, item_type="bae_item_t",
           items_per_segment="ITEMS_PER_SEGMENT"):
    widest = max(width for copies in registers.values() for _, width in copies.values())
    slots = {len(copies[0][1].masks) for copies in segments.values()}
    if len(slots) != 1:
        raise TargetError(f"weight segments of {sorted(slots)} items")
    lines = [f"// Generated by dv/tb/bae_upset_targets.py from {source}",
             "",
             f"localparam int unsigned REGISTERS = {len(registers)};",
             f"localparam int unsigned SEGMENT_GROUPS = {len(segments)};",
             f"localparam int unsigned SEGMENT_SLOTS = {slots.pop()};",
             f"localparam int unsigned REGISTER_BITS = {widest};",
             "",
             "typedef logic [REGISTER_BITS-1:0] register_value_t;",
             f"typedef {item_type} [{items_per_segment}-1:0] segment_value_t;",
             ""]

    # Registers
    names = []
    widths = []
    reads = []
    writes = []
    for index, (name, copies) in enumerate(registers.items()):
        width = copies[0][1]
        names.append((index, f'return "{".".join(name)}"'))
        widths.append((index, f"return {width}"))
        for copy in range(COPIES):
            path = f"{instance}.{copies[copy][0]}.q_q"
            reads.append((COPIES * index + copy, f"return register_value_t'({path})"))
            writes.append((COPIES * index + copy, f"{path} = value[{width - 1}:0]"))

    lines += function_lines(["function automatic string register_name(input int unsigned register);"],
                            "register", names, 'return ""')
    lines += function_lines(["function automatic int unsigned register_width(input int unsigned register);"],
                            "register", widths, "return 0")
    lines += function_lines(["function automatic register_value_t register_copy(input int unsigned register,",
                             "                                                  input int unsigned copy);"],
                            f"{COPIES} * register + copy", reads, "return '0")
    lines += function_lines(["function automatic void set_register_copy(input int unsigned register, "
                             "input int unsigned copy,",
                             "                                         input register_value_t value);"],
                            f"{COPIES} * register + copy", writes, "")

    # Weight segments
    banks = []
    firsts = []
    masks = []
    reads = []
    writes = []
    for index, copies in enumerate(segments.values()):
        segment = copies[0][1]
        banks.append((index, f"return {segment.bank}"))
        firsts.append((index, f"return {segment.first_item}"))
        masks.append((index, "return {" + ", ".join(f"{segment.item_width}'h{mask:x}"
                                                     for mask in reversed(segment.masks)) + "}"))
        for copy in range(COPIES):
            path = f"{instance}.{copies[copy][0]}.item_q"
            reads.append((COPIES * index + copy, f"return {path}"))
            writes.append((COPIES * index + copy, f"{path} = value"))

    lines += function_lines(["function automatic int unsigned segment_bank(input int unsigned segment);"],
                            "segment", banks, "return 0")
    lines += function_lines(["function automatic int unsigned segment_first_item(input int unsigned segment);"],
                            "segment", firsts, "return 0")
    lines += function_lines(["function automatic segment_value_t segment_mask(input int unsigned segment);"],
                            "segment", masks, "return '0")
    lines += function_lines(["function automatic segment_value_t segment_copy(input int unsigned segment,",
                             "                                                input int unsigned copy);"],
                            f"{COPIES} * segment + copy", reads, "return '0")
    lines += function_lines(["function automatic void set_segment_copy(input int unsigned segment, "
                             "input int unsigned copy,",
                             "                                        input segment_value_t value);"],
                            f"{COPIES} * segment + copy", writes, "")
    lines += ACCESS_CLASS.strip("\n").split("\n")
    return "\n".join(lines) + "\n"


def main(arguments=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("file_list", help="file list of one build (rtl/bae_large.f or rtl/bae_small.f)")
    parser.add_argument("output", help="include file to write")
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("--top", default="bae_top")
    parser.add_argument("--instance", default="dut", help="instance name of the top in the testbench")
    parser.add_argument("--item-type", default="bae_item_t", help="type of one stored item")
    parser.add_argument("--items-per-segment", default="ITEMS_PER_SEGMENT",
                        help="constant that gives the items of one segment")
    options = parser.parse_args(arguments)

    try:
        registers, segments = design_list(options.verilator, options.file_list, options.top)
    except TargetError as error:
        print(f"bae_upset_targets: {error}", file=sys.stderr)
        return 1

    output = Path(options.output)
    output.parent.mkdir(parents=True, exist_ok=True)
    output.write_text(render(registers, segments, options.instance, Path(options.file_list).name,
                             options.item_type, options.items_per_segment))
    print(f"bae_upset_targets: {len(registers)} registers, {len(segments)} weight segments, "
          f"{COPIES} copies each")
    return 0


if __name__ == "__main__":
    sys.exit(main())

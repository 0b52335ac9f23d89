#!/usr/bin/env python3
"""Splits the MAC array's power per instance from syn/power.tcl into the parts of its datapath and control."""

import argparse
import re
import sys
from collections import Counter, defaultdict, deque
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "netlist"))
sys.path.insert(0, str(ROOT / "dv" / "model"))
import bae_model  # noqa: E402
import bae_netlist  # noqa: E402

UNIT = "u_mac_array"
TAPS = 9
WEIGHT_W = 6
ACT_W = 8
SHIFT_W = 5

# Parts in the order of the table
PARTS = (
    ("conv_select", "conv weight row select"),
    ("conv_mult", "conv multipliers"),
    ("conv_tree", "conv trees"),
    ("conv_regs", "conv sums and requantization"),
    ("activation", "activation registers"),
    ("dense_mux", "dense weight multiplexers"),
    ("dense_mult", "dense multipliers"),
    ("dense_tree", "dense row trees"),
    ("held", "held row sums"),
    ("acc", "accumulators and rotation"),
    ("late", "late weight copy"),
    ("shift", "latent shift copy"),
    ("latent", "latent requantization"),
    ("lines", "phase and record lines"),
    ("control", "control copies"),
    ("gates", "clock gates"),
    ("reset", "reset buffers"),
    ("unattributed", "unattributed"),
)

# Registers, clock gates and copies of the MAC array by name, below the layer's
# hierarchy. A cell inside a copy belongs to its register.
LAYER = re.compile(r"^u_mac_array\.(u_conv_layer|u_dense_layer)/(.*)$")
REGISTERS = {
    "u_conv_layer": (
        (r"^g_issue_gate\[\d+\]\.u_issue\.(q_o|live_o)", "conv_sum"),
        (r"^u_tree\.(q_o|live_o)", "requant"),
        (r"^g_result\[\d+\]\.u_result\.q_o", "activation"),
    ),
    "u_dense_layer": (
        (r"^g_issue_gate\[\d+\]\.u_issue\.(q_o|live_o)", "dense_issue"),
        (r"^g_tree_gate\[\d+\]\.u_tree\.(q_o|live_o)", "dense_held"),
        (r"^g_acc_gate\[\d+\]\.u_acc\.q_o", "acc"),
        (r"^g_late\[\d+\]\.u_late\.q_o", "late"),
        (r"^u_latent_shift\.q_o", "shift"),
        (r"^g_latent\[\d+\]\.u_latent\.q_o", "latent"),
    ),
}
LINE_COPY = re.compile(r"^(g_phase|g_record)\[\d+\]\.")
COPY = re.compile(r"\.g_copy\[\d+\]\.u_copy/")
GATE = re.compile(r"\.u_gate\.u_cell$")
REPAIR_BUFFER = re.compile(r"^sg13g2_(buf|inv)_")
ABC_NAME = re.compile(r"_\d+_$")
BANK_NET = re.compile(r"^bank\[(\d+)\]$")
OPERAND_NET = re.compile(r"^operand\[(\d+)\]$")
ACTIVATION_NET = re.compile(r"^u_mac_array\.conv_activation\[(\d+)\]$")

# Sources and sinks of the cones, one bit each
KINDS = ("operand", "conv_weight", "dense_weight", "conv_shift", "dense_shift", "outside", "lines", "control",
         "conv_sum", "requant", "activation", "nonzero", "dense_issue", "dense_held", "acc", "late", "shift",
         "latent", "gate", "reset", "clock")
BIT = {kind: 1 << index for index, kind in enumerate(KINDS)}


def mask(*kinds):
    value = 0
    for kind in kinds:
        value |= BIT[kind]
    return value


def only(value, allowed):
    return value != 0 and value & ~allowed == 0


class Bank:
    """Field of every bit of the top's bank nets, bae_bank_t [1:0]."""

    def __init__(self, build):
        self.dense_base = 2 * SHIFT_W
        self.conv_base = self.dense_base + build.latents * build.conv_outputs * WEIGHT_W
        self.calib_base = self.conv_base + build.filters * TAPS * WEIGHT_W
        self.width = self.calib_base + build.channels * 3

    def source(self, index):
        """Kind and conv tap of one bank bit."""
        offset = index % self.width
        if offset < SHIFT_W:
            return BIT["dense_shift"], 0
        if offset < self.dense_base:
            return BIT["conv_shift"], 0
        if offset < self.conv_base:
            return BIT["dense_weight"], 0
        if offset < self.calib_base:
            return BIT["conv_weight"], 1 << (((offset - self.conv_base) // WEIGHT_W) % TAPS)
        return BIT["outside"], 0


def read_instances(path):
    cells = {}
    with open(path) as file:
        for line in file:
            if line.startswith("#"):
                continue
            name, kind, unit, internal, switching, leakage, clock = line.split()
            cells[name] = (kind, unit, float(internal), float(switching), float(leakage), float(clock))
    return cells


def register_kind(name, kind):
    """Kind of a named register, gate or copy cell of the MAC array, or None for plain logic."""
    match = LAYER.match(name)
    if not match:
        return None
    layer, rest = match.groups()
    if COPY.search(rest):
        return "lines" if layer == "u_dense_layer" and LINE_COPY.match(rest) else "control"
    if GATE.search(rest) and kind.startswith("sg13g2_lgcp"):
        return "gate"
    if bae_netlist.FLOP_CELL.match(kind):
        for pattern, register in REGISTERS[layer]:
            if re.match(pattern, rest):
                return register
        return "unknown"
    return None


def split(netlist_path, instances, build):
    bae_netlist.TOP = "bae_top"
    top = bae_netlist.read_netlist(netlist_path)["bae_top"]
    bank = Bank(build)

    # Connections of every cell
    driver = {}
    inputs = {}
    loads = defaultdict(list)
    kinds = {}
    for cell in top.cells:
        kinds[cell.name] = cell.kind
        inputs[cell.name] = []
        for pin, text in cell.pins.items():
            for net in top.bits(text):
                if net is None:
                    continue
                if pin in bae_netlist.OUTPUT_PINS:
                    driver[net] = cell.name
                else:
                    inputs[cell.name].append((pin, net))
                    loads[net].append((cell.name, pin))
    outputs = defaultdict(list)
    for net, name in driver.items():
        outputs[name].append(net)

    mac = {name for name, row in instances.items() if row[1] == UNIT}
    missing = [name for name in mac if name not in kinds]
    if missing:
        raise bae_netlist.NetlistError(f"{len(missing)} cells of the power report not in {netlist_path}, "
                                       f"such as {missing[0]}")
    named = {name: register_kind(name, kinds[name]) for name in mac}
    logic = [name for name in mac if named[name] is None]
    logic_set = set(logic)

    def repair_buffer(name):
        return name in logic_set and REPAIR_BUFFER.match(kinds[name]) and not ABC_NAME.search(name)

    # Nets driven outside the array, traced back through buffers and
    # inverters to the bank and operand nets of the top
    outside_cache = {}

    def outside_source(net):
        if net in outside_cache:
            return outside_cache[net]
        seen = net
        result = (BIT["outside"], 0)
        for _ in range(64):
            match = BANK_NET.match(net)
            if match:
                result = bank.source(int(match.group(1)))
                break
            if OPERAND_NET.match(net):
                result = (BIT["operand"], 0)
                break
            source = driver.get(net)
            if source is None or not REPAIR_BUFFER.match(kinds[source]):
                break
            net = next((text for pin, text in inputs[source] if pin == "A"), None)
            if net is None:
                break
        outside_cache[seen] = result
        return result

    # Sources: kind, conv taps and dense activations behind every net
    features = {}
    taps = {}
    activations = {}

    def net_source(net):
        name = driver.get(net)
        if name is None:
            return 0, 0, 0
        if name not in mac:
            kind, tap = outside_source(net)
            return kind, tap, 0
        if named[name] is None:
            return features[name], taps[name], activations[name]
        register = named[name]
        if register == "activation":
            match = ACTIVATION_NET.match(net)
            if match:
                return BIT["activation"], 0, 1 << (int(match.group(1)) // ACT_W)
            return BIT["nonzero"], 0, 0
        if register in ("gate", "unknown"):
            return BIT["gate"] if register == "gate" else BIT["outside"], 0, 0
        return BIT[register], 0, 0

    # Logic in topological order, from the registers and the array's inputs
    pending = {}
    users = defaultdict(list)
    for name in logic:
        count = 0
        for _, net in inputs[name]:
            source = driver.get(net)
            if source in logic_set:
                count += 1
                users[source].append(name)
        pending[name] = count
    order = []
    queue = deque(name for name in logic if pending[name] == 0)
    while queue:
        name = queue.popleft()
        order.append(name)
        for user in users[name]:
            pending[user] -= 1
            if pending[user] == 0:
                queue.append(user)
    looped = [name for name in logic if pending[name] > 0]
    for name in order:
        kind = tap = active = 0
        for _, net in inputs[name]:
            a, b, c = net_source(net)
            kind |= a
            tap |= b
            active |= c
        features[name], taps[name], activations[name] = kind, tap, active

    # Sinks: the registers, gates and ports that every cell's output reaches
    sinks = {}

    def load_sink(load, pin):
        if load not in mac:
            return BIT["outside"]
        if named[load] is None:
            return sinks.get(load, 0)
        register = named[load]
        if register == "gate":
            return BIT["gate"] if pin == "GATE" else BIT["clock"]
        if register in ("lines", "control"):
            return BIT[register]
        if register == "unknown":
            return BIT["outside"]
        if pin == "D":
            return BIT[register]
        return BIT["clock"] if pin == "CLK" else BIT["reset"]

    for name in reversed(order):
        reach = 0
        for net in outputs[name]:
            for load, pin in loads[net]:
                reach |= load_sink(load, pin)
        sinks[name] = reach

    # Rules
    datapath = mask("operand", "conv_weight", "dense_weight", "conv_shift", "dense_shift", "conv_sum", "requant",
                    "activation", "nonzero", "dense_issue", "dense_held", "acc", "late", "shift", "latent")

    def logic_part(name):
        kind, sink = features[name], sinks[name]
        if sink == 0:
            return "unattributed"
        if only(sink, BIT["reset"]):
            return "reset"
        if only(kind, BIT["lines"]) or (only(kind, mask("lines", "outside")) and only(sink, BIT["lines"])):
            return "lines"
        if only(sink, mask("gate", "clock")):
            return "gates"
        if only(kind, mask("lines", "control", "outside")):
            return "control"
        if sink & BIT["conv_sum"]:
            if kind & BIT["operand"]:
                return "conv_tree" if bin(taps[name]).count("1") >= 2 else "conv_mult"
            if kind & BIT["conv_weight"]:
                return "conv_select"
            return "unattributed"
        if sink & BIT["dense_issue"]:
            count = bin(activations[name]).count("1")
            if count >= 2:
                return "dense_tree"
            if count == 1:
                return "dense_mult"
            if kind & mask("dense_weight", "late", "nonzero"):
                return "dense_mux"
            return "unattributed"
        for stage, part in (("dense_held", "held"), ("late", "late"), ("acc", "acc"), ("shift", "shift"),
                            ("latent", "latent"), ("requant", "conv_regs"), ("activation", "conv_regs")):
            if sink & BIT[stage]:
                return part
        if sink & BIT["outside"] and kind & BIT["latent"]:
            return "latent"
        return "unattributed"

    register_parts = {"conv_sum": "conv_regs", "requant": "conv_regs", "activation": "activation",
                      "dense_issue": "held", "dense_held": "held", "acc": "acc", "late": "late", "shift": "shift",
                      "latent": "latent", "lines": "lines", "control": "control", "gate": "gates",
                      "unknown": "unattributed"}
    parts = {}
    for name in mac:
        if named[name] is not None:
            parts[name] = register_parts[named[name]]
    for name in order:
        if not repair_buffer(name):
            parts[name] = logic_part(name)
    for name in looped:
        parts[name] = "unattributed"

    # A buffer or inverter that repair_design inserted counts with the cell at
    # the root of its tree, if that cell is in the array
    for name in order:
        if name in parts:
            continue
        root = name
        while repair_buffer(root):
            net = next((text for pin, text in inputs[root] if pin == "A"), None)
            root = driver.get(net)
            if root is None:
                break
        if root is not None and root in mac and root in parts:
            parts[name] = parts[root]
        else:
            parts[name] = logic_part(name)

    notes = {name: (features.get(name, 0), sinks.get(name, 0)) for name in mac if parts[name] == "unattributed"}
    return parts, notes, len(looped)


def describe(value):
    return "+".join(kind for kind in KINDS if value & BIT[kind]) or "none"


def main(arguments=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", help="the flat netlist that OpenSTA measured")
    parser.add_argument("instances", help="power per instance, as syn/power.tcl writes it with BAE_INSTANCE_POWER")
    parser.add_argument("output")
    parser.add_argument("--build", required=True, choices=sorted(bae_model.SHAPES))
    parser.add_argument("--label", default="placement start")
    options = parser.parse_args(arguments)

    try:
        instances = read_instances(options.instances)
        parts, notes, looped = split(options.netlist, instances, bae_model.Build(options.build))
    except (OSError, ValueError, bae_netlist.NetlistError) as error:
        print(f"mac_split: error: {error}")
        return 1

    sums = defaultdict(lambda: [0, 0.0, 0.0, 0.0])
    for name, part in parts.items():
        _, _, internal, switching, leakage, clock = instances[name]
        row = sums[part]
        row[0] += 1
        row[1] += internal + switching + leakage
        row[2] += clock
        row[3] += internal + switching - clock

    lines = [f"MAC array power per part (mW), {options.build} build, {options.label}. Clock is the dynamic "
             "power left with every data pin still, data the rest.",
             f"{'part':32} {'cells':>7} {'total':>8} {'clock':>8} {'data':>8}"]
    total = [0, 0.0, 0.0, 0.0]
    for key, title in PARTS:
        row = sums.get(key, [0, 0.0, 0.0, 0.0])
        lines.append(f"{title:32} {row[0]:7d} {row[1] * 1e3:8.3f} {row[2] * 1e3:8.3f} {row[3] * 1e3:8.3f}")
        total = [a + b for a, b in zip(total, row)]
    lines.append(f"{'total':32} {total[0]:7d} {total[1] * 1e3:8.3f} {total[2] * 1e3:8.3f} {total[3] * 1e3:8.3f}")

    if notes:
        lines += ["", "Unattributed cells by the sources and sinks of their cones:"]
        groups = Counter((describe(kind), describe(sink)) for kind, sink in notes.values())
        for (kind, sink), count in groups.most_common(20):
            example = next(name for name, value in notes.items() if (describe(value[0]), describe(value[1])) ==
                           (kind, sink))
            lines.append(f"  {count:6d} from {kind} to {sink}, such as {example}")
    if looped:
        lines.append(f"{looped} cells in combinational loops, unattributed")

    text = "\n".join(lines) + "\n"
    with open(options.output, "w") as file:
        file.write(text)
    print(text, end="")
    print(f"mac split {options.build}, {options.label}: {total[0]} cells, {total[1] * 1e3:.3f} mW, "
          f"{sums['unattributed'][0]} cells unattributed ({sums['unattributed'][1] * 1e3:.3f} mW)")
    return 0


if __name__ == "__main__":
    sys.exit(main())

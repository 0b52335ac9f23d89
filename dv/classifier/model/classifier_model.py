#!/usr/bin/env python3
"""Trigger classifier reference model, checked against a testbench trace cycle by cycle."""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
import bae_model  # noqa: E402

# Builds: features, trees, link word bits
SHAPES = {"large": (16, 32, 20), "small": (8, 16, 12)}
DEPTH = 3
NODES = 7
LEAVES = 8
TREE_ITEMS = 2 * NODES + LEAVES
INDEX_BITS = 4
WORDS_PER_FRAME = 8
SYNC = 0b1010

# Schedule, from the cycle S of a frame's start of frame
LAST_WORD = WORDS_PER_FRAME - 1
LATENCY = 5
START_TO_DECISION = LAST_WORD + LATENCY
LATEST_BANK_STEP = LAST_WORD + 2
ENABLE_STEP = LAST_WORD + 4
IN_FLIGHT = range(1, START_TO_DECISION)
STRAY_DELAY = 1

# Reset: the first word is taken, and the bus watched, from R + 2, and
# the scrubber visits segment 0 in that cycle
RELEASE_CYCLES = bae_model.RELEASE_CYCLES
SEGMENTS = 32
COPIES = 3

SCORE_MIN = -(1 << 15)
SCORE_MAX = (1 << 15) - 1
COUNTER_MAX = 0xFFFF

# Register map
ID_VALUE = 0xBC
VERSION_VALUE = 0x10
REG_ID = 0x0000
REG_VERSION = 0x0001
REG_BUILD_FEATURES = 0x0002
REG_BUILD_TREES = 0x0003
REG_BUILD_DEPTH = 0x0004
REG_BUILD_LATENCY = 0x0005
REG_CONTROL = 0x0010
REG_STATUS = 0x0011
REG_STICKY = 0x0012
REG_CLEAR = 0x0013
REG_FRAMES = 0x0020
REG_TRIGGERS = 0x0024
REG_ERROR_FRAMES = 0x0030
REG_STRAY_WORDS = 0x0032
REG_UPSETS = 0x0034
REG_BANK_BASE = (0x1000, 0x2000)
WINDOW_SIZE = 0x1000

CONTROL_TRIGGER_ENABLE = 1 << 0
STICKY_WRITE_REFUSED = 1 << 0
STICKY_SYNC_ERROR = 1 << 1
STICKY_CRC_ERROR = 1 << 2
STICKY_CUT_FRAME = 1 << 3
CLEAR_COUNTERS = 1 << 0
CLEAR_UPSETS = 1 << 1

# Decision word at the port, bit 36 down to 0
DECISION_FIELDS = (("valid", 36, 1), ("trigger", 35, 1), ("error", 34, 1), ("lane_error", 33, 1),
                   ("bank", 32, 1), ("score", 16, 16), ("counter", 0, 16))
DECISION_BITS = 37

ModelError = bae_model.ModelError


class Shape:
    def __init__(self, name):
        if name not in SHAPES:
            raise ModelError(f"unknown build {name}")
        self.name = name
        self.features, self.trees, self.link_width = SHAPES[name]
        self.encoder = bae_model.Build(name)
        if self.encoder.link_width != self.link_width or self.encoder.latents != self.features:
            raise ModelError(f"the {name} build does not match the autoencoder's link")
        self.word_mask = (1 << self.link_width) - 1
        self.word_digits = -(-self.link_width // 4)
        self.idle_word = self.encoder.idle_word
        self.frame_bits = WORDS_PER_FRAME * self.link_width
        self.bias_item = TREE_ITEMS * self.trees
        self.threshold_item = self.bias_item + 2
        self.items = self.bias_item + 4
        self.items_per_segment = -(-self.items // SEGMENTS)

    def item_bits(self, item):
        if item < self.bias_item and item % TREE_ITEMS < 2 * NODES and item % 2 == 0:
            return INDEX_BITS
        return 8

    def stored(self, item, value):
        return value & ((1 << self.item_bits(item)) - 1)


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def item_node_index(tree, node):
    return TREE_ITEMS * tree + 2 * node


def item_node_threshold(tree, node):
    return TREE_ITEMS * tree + 2 * node + 1


def item_leaf(tree, leaf):
    return TREE_ITEMS * tree + 2 * NODES + leaf


class Trees:
    """Numbers of one bank, decoded from its stored items."""

    def __init__(self, shape, items):
        items = [int(value) for value in items]
        self.index = np.zeros((shape.trees, NODES), dtype=np.int64)
        self.threshold = np.zeros((shape.trees, NODES), dtype=np.int64)
        self.leaf = np.zeros((shape.trees, LEAVES), dtype=np.int64)
        for tree in range(shape.trees):
            for node in range(NODES):
                self.index[tree, node] = items[item_node_index(tree, node)] & 0xF
                self.threshold[tree, node] = signed(items[item_node_threshold(tree, node)], 8)
            for leaf in range(LEAVES):
                self.leaf[tree, leaf] = signed(items[item_leaf(tree, leaf)], 8)
        self.bias = signed(items[shape.bias_item] | (items[shape.bias_item + 1] << 8), 16)
        self.decision_threshold = signed(items[shape.threshold_item] | (items[shape.threshold_item + 1] << 8), 16)


def leaf_numbers(shape, trees, features):
    """Leaf reached in every tree; an index past the last feature selects 0."""
    padded = np.zeros(16, dtype=np.int64)
    padded[:shape.features] = np.asarray(features, dtype=np.int64)
    leaves = np.zeros(shape.trees, dtype=np.int64)
    for tree in range(shape.trees):
        node = 0
        number = 0
        for _ in range(DEPTH):
            right = int(padded[trees.index[tree, node]] > trees.threshold[tree, node])
            number = 2 * number + right
            node = 2 * node + 1 + right
        leaves[tree] = number
    return leaves


def raw_score(shape, trees, features):
    leaves = leaf_numbers(shape, trees, features)
    return trees.bias + int(sum(trees.leaf[tree, leaves[tree]] for tree in range(shape.trees)))


def score(shape, trees, features):
    return min(SCORE_MAX, max(SCORE_MIN, raw_score(shape, trees, features)))


class Bank:
    """Item bytes of one bank as a case builds it, stored bits only."""

    def __init__(self, shape):
        self.shape = shape
        self.values = [0] * shape.items

    def items(self):
        return list(self.values)

    def set_item(self, item, value):
        self.values[item] = self.shape.stored(item, int(value))

    def set_node(self, tree, node, index, threshold):
        self.set_item(item_node_index(tree, node), index)
        self.set_item(item_node_threshold(tree, node), threshold & 0xFF)

    def set_leaves(self, tree, leaves):
        for leaf, value in enumerate(leaves):
            self.set_item(item_leaf(tree, leaf), int(value) & 0xFF)

    def set_bias(self, value):
        self.set_item(self.shape.bias_item, value & 0xFF)
        self.set_item(self.shape.bias_item + 1, (value >> 8) & 0xFF)

    def set_threshold(self, value):
        self.set_item(self.shape.threshold_item, value & 0xFF)
        self.set_item(self.shape.threshold_item + 1, (value >> 8) & 0xFF)

    def trees(self):
        return Trees(self.shape, self.values)

    def randomize(self, random, samples, trigger_fraction=0.3, index_limit=None):
        """Node thresholds drawn from the sample latents, so that the paths vary, and a decision
        threshold that triggers about trigger_fraction of the samples."""
        shape = self.shape
        samples = np.asarray(samples, dtype=np.int64).reshape(-1, shape.features)
        limit = shape.features if index_limit is None else index_limit
        for tree in range(shape.trees):
            for node in range(NODES):
                index = int(random.integers(0, limit))
                column = samples[:, index] if index < shape.features else np.zeros(1, dtype=np.int64)
                threshold = int(random.choice(column)) - int(random.integers(0, 2))
                self.set_node(tree, node, index, max(-128, min(127, threshold)))
            self.set_leaves(tree, random.integers(-128, 128, LEAVES))
        self.set_bias(int(random.integers(-2000, 2000)))
        self.set_threshold(0)
        scores = sorted(score(shape, self.trees(), latents) for latents in samples)
        position = min(len(scores) - 1, int(len(scores) * (1 - trigger_fraction)))
        self.set_threshold(scores[position] if scores else 0)


# Link frames


def frame_bits(shape, words):
    bits = []
    for word in words:
        bits += bae_model.number_bits(word, shape.link_width)
    return bits


bits_value = bae_model.bits_value


class Frame:
    def __init__(self, shape, start, word):
        self.start = start
        self.words = [word]
        self.bank = (word >> (shape.link_width - 5)) & 1
        self.sync_error = (word >> (shape.link_width - 4)) != SYNC
        self.cut = False
        self.crc_error = False
        self.features = None
        self.counter = 0
        self.lane_error = 0
        self.trees = None
        self.enable = 0
        self.decision = None

    @property
    def decision_cycle(self):
        return self.start + START_TO_DECISION

    def complete(self, shape):
        bits = frame_bits(shape, self.words)
        self.crc_error = bae_model.crc8(bits[:-8]) != bits_value(bits[-8:])
        self.lane_error = bits[5]
        self.counter = bits_value(bits[8:24])
        self.features = [signed(bits_value(bits[24 + 8 * j:32 + 8 * j]), 8) for j in range(shape.features)]

    @property
    def error(self):
        return self.sync_error or self.crc_error or self.cut

    def decide(self, shape):
        if self.error:
            return {"valid": 1, "trigger": 0, "error": 1, "lane_error": 0, "bank": 0, "score": 0, "counter": 0}
        value = score(shape, self.trees, self.features)
        return {"valid": 1, "trigger": int(bool(self.enable) and value >= self.trees.decision_threshold),
                "error": 0, "lane_error": self.lane_error, "bank": self.bank, "score": value,
                "counter": self.counter}


def decision_word(fields):
    word = 0
    for name, low, width in DECISION_FIELDS:
        word |= (fields[name] & ((1 << width) - 1)) << low
    return word


def decision_fields(word):
    return {name: (word >> low) & ((1 << width) - 1) for name, low, width in DECISION_FIELDS}


# Tree store: the autoencoder's voted copies and scrubber, at this item map


class StoreShape:
    def __init__(self, shape):
        self.items = shape.items
        self.items_per_segment = shape.items_per_segment


class Requests:
    def __init__(self):
        self.control = None
        self.clear = 0
        self.sticky_clear = 0
        self.sticky_set = 0
        self.item_writes = []
        self.snapshots = []


class Block:
    """The classifier cycle by cycle. advance() takes one cycle's inputs, decision() and
    sda_oe() give its outputs, and the registers hold every counter and flag."""

    def __init__(self, shape, preloads=(), flips=None, log=None):
        self.shape = shape
        self.preloads = list(preloads)
        self.flips = flips or {}
        self.log = log
        self.store = bae_model.WeightStore(StoreShape(shape))
        self.i2c = bae_model.I2cTarget(self)
        self.decisions = []
        self.seen = set()
        self.cycle = None
        self.hold_until = None
        self.release = 0
        self.reset_state()

    def note(self, cycle, text):
        if self.log:
            self.log.write(f"{cycle}: {text}\n")

    def reset_state(self):
        self.store.reset(self.preloads)
        self.i2c.reset()
        self.control = 0
        self.sticky = 0
        self.frames_count = 0
        self.triggers = 0
        self.error_frames = 0
        self.stray_words = 0
        self.upsets = 0
        self.snapshots = {}
        self.latest_bank = 0
        self.next_latest_bank = 0
        self.receiving = None
        self.flight = []
        self.events = {}
        self.output = 0
        self.requests = Requests()

    def apply_reset(self, cycle):
        """rst_ni low in this cycle."""
        # A decision due in this cycle is lost, because reset clears the output at once
        self.decisions = [(decided, frame) for decided, frame in self.decisions if decided < cycle]
        self.seen = {entry for entry in self.seen if entry[0] < cycle}
        self.reset_state()
        self.cycle = cycle
        self.hold_until = cycle + RELEASE_CYCLES
        self.release = self.hold_until

    def raise_event(self, cycle, kind):
        self.events.setdefault(cycle, []).append(kind)
        self.seen.add((cycle, kind))

    # Banks in use

    def in_use(self, bank, cycle):
        if self.latest_bank == bank:
            return True
        return any(frame.bank == bank and cycle - frame.start in IN_FLIGHT for frame in self.flight)

    # Register file

    def counter_read(self, name, value, bytes_):
        self.requests.snapshots.append((name, [(value >> (8 * index)) & 0xFF for index in range(1, bytes_)]))
        return value & 0xFF

    def snapshot(self, name, index):
        return self.snapshots.get(name, [0, 0, 0])[index - 1]

    def read(self, address, cycle):
        shape = self.shape
        value = 0
        counters32 = {REG_FRAMES: ("frames", self.frames_count), REG_TRIGGERS: ("triggers", self.triggers)}
        counters16 = {REG_ERROR_FRAMES: ("error_frames", self.error_frames),
                      REG_STRAY_WORDS: ("stray_words", self.stray_words), REG_UPSETS: ("upsets", self.upsets)}
        fixed = {REG_ID: ID_VALUE, REG_VERSION: VERSION_VALUE, REG_BUILD_FEATURES: shape.features,
                 REG_BUILD_TREES: shape.trees, REG_BUILD_DEPTH: DEPTH, REG_BUILD_LATENCY: LATENCY}
        if address in fixed:
            value = fixed[address]
        elif address == REG_CONTROL:
            value = self.control
        elif address == REG_STATUS:
            value = self.latest_bank | (int(self.in_use(0, cycle)) << 1) | (int(self.in_use(1, cycle)) << 2)
        elif address == REG_STICKY:
            value = self.sticky
        elif any(base <= address < base + 4 for base in counters32):
            base = address & ~3
            name, count = counters32[base]
            value = self.counter_read(name, count, 4) if address == base else self.snapshot(name, address - base)
        elif any(base <= address < base + 2 for base in counters16):
            base = address & ~1
            name, count = counters16[base]
            value = self.counter_read(name, count, 2) if address == base else self.snapshot(name, 1)
        else:
            for bank, base in enumerate(REG_BANK_BASE):
                if base <= address < base + shape.items:
                    value = self.store.read(bank, address - base)
        self.note(cycle, f"i2c read {address:#06x} = {value:#04x}")
        self.seen.add((cycle, "fetch", address))
        return value

    def write(self, address, value, cycle):
        shape = self.shape
        requests = self.requests
        self.note(cycle, f"i2c write {address:#06x} = {value:#04x}")
        self.seen.add((cycle, "commit", address))
        if address == REG_CONTROL:
            requests.control = value & CONTROL_TRIGGER_ENABLE
        elif address == REG_STICKY:
            requests.sticky_clear |= value
        elif address == REG_CLEAR:
            requests.clear |= value
        for bank, base in enumerate(REG_BANK_BASE):
            if base <= address < base + shape.items:
                item = address - base
                if self.in_use(bank, cycle):
                    requests.sticky_set |= STICKY_WRITE_REFUSED
                    self.note(cycle, f"write to bank {bank} item {item} refused")
                    self.seen.add((cycle, "refused", address))
                    return 0
                requests.item_writes.append((bank, item, shape.stored(item, value)))
        return 1

    def update_registers(self, cycle):
        """Loads the register file of the next cycle from this cycle's requests and events."""
        requests = self.requests
        events = self.events.pop(cycle, [])

        # Sticky flags, set wins over clear
        sticky = (self.sticky & ~requests.sticky_clear) | requests.sticky_set
        for kind, flag in (("sync_error", STICKY_SYNC_ERROR), ("crc_error", STICKY_CRC_ERROR),
                           ("cut", STICKY_CUT_FRAME)):
            if kind in events:
                sticky |= flag
        self.sticky = sticky

        # Counters, clear wins over increment
        for name, high in requests.snapshots:
            self.snapshots[name] = high + [0] * (3 - len(high))
        if requests.clear & CLEAR_COUNTERS:
            for name in ("frames", "triggers", "error_frames", "stray_words"):
                self.snapshots.pop(name, None)
            self.frames_count = self.triggers = self.error_frames = self.stray_words = 0
        else:
            self.frames_count = (self.frames_count + events.count("decided")) & 0xFFFFFFFF
            self.triggers = (self.triggers + events.count("trigger")) & 0xFFFFFFFF
            self.error_frames = min(COUNTER_MAX, self.error_frames + events.count("error_frame"))
            self.stray_words = min(COUNTER_MAX, self.stray_words + events.count("stray"))
        if requests.clear & CLEAR_UPSETS:
            self.snapshots.pop("upsets", None)
            self.upsets = 0
        else:
            self.upsets = min(COUNTER_MAX, self.upsets + int("upset" in events))

        if requests.control is not None:
            self.control = requests.control
        self.requests = Requests()

    # Link receiver

    def end_frame(self, cycle, frame):
        """The frame's last cycle was this one: complete with its word 7, or cut."""
        self.receiving = None
        if not frame.cut:
            frame.complete(self.shape)
        self.note(cycle, f"frame of {frame.start} ends after {len(frame.words)} words"
                         f"{', cut' if frame.cut else ''}{', bad sync' if frame.sync_error else ''}"
                         f"{', bad CRC' if frame.crc_error else ''}")

    def receive(self, cycle, valid, sof, word):
        frame = self.receiving
        if valid and sof:
            if frame is not None:
                frame.cut = True
                self.end_frame(cycle, frame)
            frame = Frame(self.shape, cycle, word)
            self.receiving = frame
            self.flight.append(frame)
        elif valid and frame is not None:
            frame.words.append(word)
            if len(frame.words) == WORDS_PER_FRAME:
                self.end_frame(cycle, frame)
        elif valid:
            self.raise_event(cycle + STRAY_DELAY, "stray")
            self.note(cycle, f"stray word {word:#x}")
        elif frame is not None:
            frame.cut = True
            self.end_frame(cycle, frame)

    # Decision sequencer and datapath

    def sequence(self, cycle):
        """Frame steps in this cycle, after the receiver has taken its word."""
        for frame in self.flight:
            step = cycle - frame.start
            if frame.cut or frame.features is None:
                continue
            if step == LAST_WORD + 1:
                frame.trees = Trees(self.shape, self.store.voted[frame.bank])
            if step == LATEST_BANK_STEP - 1 and not frame.error:
                self.next_latest_bank = frame.bank
            if step == ENABLE_STEP:
                frame.enable = self.control & CONTROL_TRIGGER_ENABLE

    def decide(self, cycle):
        """Decision of the frame whose decision cycle is the next one, if any."""
        decided = [frame for frame in self.flight if frame.decision_cycle == cycle + 1]
        self.flight = [frame for frame in self.flight if frame.decision_cycle > cycle + 1]
        if len(decided) > 1:
            raise ModelError(f"cycle {cycle + 1}: two decisions")
        if not decided:
            return 0
        frame = decided[0]
        fields = frame.decide(self.shape)
        frame.decision = fields
        self.decisions.append((cycle + 1, frame))
        self.raise_event(cycle + 1, "decided")
        if fields["trigger"]:
            self.raise_event(cycle + 1, "trigger")
        if fields["error"]:
            self.raise_event(cycle + 1, "error_frame")
        for kind in ("sync_error", "crc_error", "cut"):
            if getattr(frame, kind):
                self.raise_event(cycle + 1, kind)
        self.note(cycle + 1, "decision " + " ".join(f"{name} {value}" for name, value in fields.items()))
        return decision_word(fields)

    # One clock edge

    def advance(self, cycle, valid, sof, word, scl=1, sda=1, address=0):
        """Evaluates this cycle with its inputs and loads the next one."""
        if self.cycle is not None and cycle != self.cycle:
            raise ModelError(f"cycle {cycle} given, model at {self.cycle}")
        following = cycle + 1
        if self.hold_until is not None and following <= self.hold_until:
            self.cycle = following
            return

        # Upsets in tree copies
        for bank, item, copy, bit in self.flips.get(cycle, []):
            self.store.flip(bank, item, copy, bit)
            self.note(cycle, f"flip bank {bank} item {item} copy {copy} bit {bit}")

        self.receive(cycle, valid, sof, word & self.shape.word_mask)
        self.sequence(cycle)
        self.i2c.advance(cycle, scl, sda, address)

        # Scrub and item writes
        item_writes = self.requests.item_writes
        segment = (cycle - self.release) % SEGMENTS
        clocked = {(bank, segment) for bank in (0, 1)}
        clocked |= {(bank, item // self.shape.items_per_segment) for bank, item, _ in item_writes}
        corrected = [self.store.clock_segment(bank, index) for bank, index in sorted(clocked)]
        for bank, item, value in item_writes:
            self.store.write(bank, item, value)
        if any(corrected):
            self.raise_event(cycle, "upset")

        self.output = self.decide(cycle)
        self.update_registers(cycle)
        self.latest_bank = self.next_latest_bank
        self.cycle = following

    def decision(self):
        return self.output

    def sda_oe(self):
        return self.i2c.sda_oe


# Scenario and trace files

EVENT_FIELDS = {"i2c_write": None, "i2c_read": 2, "i2c_address": 1, "reset": 1, "flip": 4}
EXPECT_FIELDS = {"fetch": 1, "commit": 1, "refused": 1, "decided": 0, "stray": 0, "upset": 0}


class Scenario:
    def __init__(self, path):
        self.shape = None
        self.cycles = None
        self.preloads = []
        self.link = {}
        self.flips = {}
        self.events = []
        self.expectations = []
        self.read(path)

    def read(self, path):
        for line_number, words, _ in bae_model.read_items(path):
            try:
                self.item(words)
            except ModelError as error:
                raise ModelError(f"{path}:{line_number}: {error}") from None
        if self.shape is None or self.cycles is None:
            raise ModelError(f"{path}: build and cycles are required")

    def link_at(self, cycle):
        """Link inputs in cycle; the autoencoder's idle word where the scenario gives none."""
        return self.link.get(cycle, (0, 0, self.shape.idle_word))

    @staticmethod
    def expect(words, count):
        if len(words) != count:
            raise ModelError(f"{words[0]} takes {count - 1} fields")

    def item(self, words):
        number = bae_model.number
        kind = words[0]
        if kind == "build":
            self.expect(words, 2)
            self.shape = Shape(words[1])
        elif kind == "cycles":
            self.expect(words, 2)
            self.cycles = number(words[1])
        elif kind == "i2c_timing":
            self.expect(words, 5)
            for text in words[1:]:
                number(text)
        elif kind == "i2c_strap":
            self.expect(words, 2)
            if not 0 <= bae_model.hex_number(words[1]) < 0x80:
                raise ModelError(f"i2c_strap {words[1]} is no 7-bit address")
        elif kind == "preload":
            self.expect(words, 4)
            bank, item, value = number(words[1]), number(words[2]), bae_model.hex_number(words[3])
            if self.shape is None or bank not in (0, 1) or not 0 <= item < self.shape.items or value > 0xFF:
                raise ModelError(f"preload {bank} {item} {value:#x} does not fit the bank")
            self.preloads.append((bank, item, self.shape.stored(item, value)))
        elif kind == "link":
            self.expect(words, 5)
            cycle, valid, sof = number(words[1]), number(words[2]), number(words[3])
            self.link[cycle] = (valid, sof, bae_model.hex_number(words[4]))
        elif kind == "expect":
            if len(words) < 3 or words[2] not in EXPECT_FIELDS:
                raise ModelError(f"unknown expectation {' '.join(words[2:3])}")
            if len(words) != 3 + EXPECT_FIELDS[words[2]]:
                raise ModelError(f"expect {words[2]} takes {EXPECT_FIELDS[words[2]]} fields")
            fields = tuple(number(text) for text in words[3:])
            self.expectations.append((number(words[1]), words[2]) + fields)
        elif kind == "event":
            if len(words) < 3 or words[2] not in EVENT_FIELDS:
                raise ModelError(f"unknown event {' '.join(words[2:3])}")
            fields = EVENT_FIELDS[words[2]]
            if fields is not None and len(words) != 3 + fields:
                raise ModelError(f"event {words[2]} takes {fields} fields")
            cycle = number(words[1])
            self.events.append((cycle, words[2], words[3:]))
            if words[2] == "flip":
                bank, item, copy, bit = (number(text) for text in words[3:])
                if self.shape is None or bank not in (0, 1) or not 0 <= item < self.shape.items or \
                        copy not in range(COPIES) or not 0 <= bit < self.shape.item_bits(item):
                    raise ModelError(f"flip {bank} {item} {copy} {bit} names no tree copy bit")
                self.flips.setdefault(cycle, []).append((bank, item, copy, bit))
        else:
            raise ModelError(f"unknown item {kind}")


class TraceLine:
    __slots__ = ("cycle", "reset_n", "valid", "sof", "word", "scl", "sda", "address", "decision", "sda_oe",
                 "text")


TRACE_FIELDS = 10


def read_trace(path):
    trace = []
    for cycle, reset_n, values, text in bae_model.read_trace_values(path, TRACE_FIELDS):
        entry = TraceLine()
        entry.cycle, entry.reset_n, entry.text = cycle, reset_n, text
        (entry.valid, entry.sof, entry.word, entry.scl, entry.sda, entry.address, entry.decision,
         entry.sda_oe) = values
        trace.append(entry)
    return trace


def check(scenario, trace, log=None, block=None):
    """Runs the model, or the given block, over the trace; returns the block and every output mismatch."""
    if block is None:
        block = Block(scenario.shape, scenario.preloads, scenario.flips, log)
    mismatches = []
    released = False
    previous = None
    for line in trace:
        if previous is not None and line.cycle != previous + 1:
            raise ModelError(f"trace cycle {line.cycle} follows {previous}")
        previous = line.cycle

        # The testbench must have played the scenario's link words
        if line.cycle >= 0 and (line.valid, line.sof, line.word) != scenario.link_at(line.cycle):
            raise ModelError(f"cycle {line.cycle}: the trace's link inputs differ from the scenario")

        if line.reset_n == 0:
            block.apply_reset(line.cycle)
        elif line.reset_n != 1:
            raise ModelError(f"cycle {line.cycle}: rst_ni {line.reset_n}")
        released = released or line.reset_n == 1
        if released:
            expected = (block.decision(), block.sda_oe())
            got = (line.decision, line.sda_oe)
            for name, want_value, seen in zip(("decision", "sda_oe"), expected, got):
                if want_value != seen:
                    mismatches.append((line.cycle, name, want_value, seen))
        block.advance(line.cycle, line.valid, line.sof, line.word, line.scl, line.sda, line.address)
    return block, mismatches


def describe(word):
    return " ".join(f"{name} {value:#x}" for name, value in decision_fields(word).items())


def main(arguments=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("scenario")
    parser.add_argument("trace")
    parser.add_argument("--log", action="store_true", help="print the model's events")
    options = parser.parse_args(arguments)

    try:
        scenario = Scenario(options.scenario)
        trace = read_trace(options.trace)
        if trace[-1].cycle != scenario.cycles - 1:
            raise ModelError(f"{options.trace} ends at cycle {trace[-1].cycle}, "
                             f"the scenario runs to {scenario.cycles - 1}")
        block, mismatches = check(scenario, trace, sys.stdout if options.log else None)
    except ModelError as error:
        print(f"classifier_model: error: {error}")
        return 2

    # Decisions at their cycle, field by field
    by_cycle = {line.cycle: line for line in trace}
    late = 0
    fields_wrong = 0
    compared = [(cycle, frame) for cycle, frame in block.decisions if cycle in by_cycle]
    for cycle, frame in compared:
        seen = by_cycle[cycle]
        if not decision_fields(seen.decision)["valid"]:
            late += 1
        elif seen.decision != decision_word(frame.decision):
            fields_wrong += 1
    triggered = sum(frame.decision["trigger"] for _, frame in compared)
    errors = sum(frame.decision["error"] for _, frame in compared)
    print(f"classifier_model: {scenario.shape.name} build, {len(trace)} trace lines, "
          f"{len(compared)} decisions ({triggered} triggers, {errors} errors)")
    print(f"classifier_model: {len(compared) - late} decisions at {LATENCY} cycles after word 7, "
          f"{len(compared) - late - fields_wrong} with every field as expected")

    failed = False
    if late or fields_wrong:
        failed = True
        print(f"classifier_model: {late} decisions not at {LATENCY} cycles after word 7, "
              f"{fields_wrong} with wrong fields")
    if mismatches:
        failed = True
        print(f"classifier_model: {len(mismatches)} output mismatches, first at cycle {mismatches[0][0]}")
        for cycle, name, want, seen in mismatches[:10]:
            if name == "decision":
                print(f"  cycle {cycle}: decision expected {describe(want)}")
                print(f"  {'':{len(str(cycle)) + 7}} got {'':6}{describe(seen)}")
            else:
                print(f"  cycle {cycle}: {name} expected {want:#x} got {seen:#x}")
    for expectation in scenario.expectations:
        if expectation not in block.seen:
            failed = True
            print(f"classifier_model: expected {' '.join(str(field) for field in expectation[1:])} "
                  f"in cycle {expectation[0]}, which did not happen")
    print("classifier_model: FAIL" if failed else "classifier_model: PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

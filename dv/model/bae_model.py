#!/usr/bin/env python3
"""Baelo-AE reference model, checked against a testbench trace cycle by cycle."""

import argparse
import sys

import numpy as np

# Lane words
START_HEADER = 0b1010
NEXT_HEADER = 0b0101
WORDS_PER_FRAME = 8
CHANNELS_PER_LANE = 16
WORD_MASK = 0xFFFFFFFF
SAMPLE_MASK = 0xFFF
LOCK_HEADERS = 16
UNLOCK_HEADERS = 4
UNLOCK_FRAMES = 4

# Schedule, in cycles after a frame's phase 0
LATENCY = 40
LAST_WORD_TO_PHASE0 = 5
CAPTURE_DONE = 8
OUTPUT_START = LATENCY + LAST_WORD_TO_PHASE0
IN_USE_CYCLES = 24

# Fast commands
FCMD_IDLE = 0x5A
FCMD_RESET = 0x81
FCMD_RESYNC = 0x37
FCMD_FRAME_ZERO = 0xEC
FCMD_LOCK_WORDS = 4
FCMD_UNLOCK_WORDS = 8
FCMD_EFFECT_DELAY = 4
FCMD_ERROR_DELAY = 3
FCMD_STATUS_DELAY = 3
FAST_RESET_CYCLES = 16

# Reset synchronizer: state holds its reset value up to this many cycles
# after the last cycle with rst_ni low
RELEASE_CYCLES = 3

# Registers in the injector's log. The reset synchronizers are voted but
# report no correction. The sequencer state is one-hot (ACQUIRE 01, RUN 10),
# so the same bit flipped in two copies gives an illegal encoding.
RESET_SYNCHRONIZERS = ("u_cfg_reset.", "u_core_reset.")
SEQUENCER_STATE = "u_sequencer.u_state"

# I2C
FILTER_SAMPLES = 5
SYNC_STAGES = 2
CONDITION_DELAY = 8
ID_VALUE = 0xBA
VERSION_VALUE = 0x10

# Register map
REG_ID = 0x0000
REG_VERSION = 0x0001
REG_BUILD_LANES = 0x0002
REG_BUILD_LATENTS = 0x0003
REG_CONTROL = 0x0010
REG_STATUS = 0x0011
REG_STICKY = 0x0012
REG_LANE_ENABLE = 0x0013
REG_LANE_LOCK = 0x0014
REG_LANE_DESKEW = 0x0015
REG_LANE_BASE = 0x0020
REG_LANE_STRIDE = 4
REG_FCMD_ERRORS = 0x0030
REG_UPSETS = 0x0032
REG_BANK_BASE = (0x1000, 0x2000)

CONTROL_SWAP = 1 << 0
CONTROL_CLEAR_COUNTERS = 1 << 1
CONTROL_CLEAR_UPSETS = 1 << 2
STICKY_WRITE_REFUSED = 1 << 0
STICKY_LANE_ERROR = 1 << 1
STICKY_LANE_LOSS = 1 << 2
STICKY_FCMD_INVALID = 1 << 3
STICKY_REPHASE = 1 << 4

# Weight store
TAPS = 9
SEGMENTS = 32
COPIES = 3
CALIB_BITS = 3
WEIGHT_BITS = 6
SHIFT_BITS = 5

SHAPES = {"large": (8, 6, 8, 16), "small": (4, 4, 4, 8)}


class ModelError(Exception):
    pass


class Build:
    def __init__(self, name):
        if name not in SHAPES:
            raise ModelError(f"unknown build {name}")
        self.name = name
        self.map_width, self.map_height, self.filters, self.latents = SHAPES[name]
        self.channels = self.map_width * self.map_height
        self.lanes = self.channels // CHANNELS_PER_LANE
        self.conv_width = self.map_width // 2
        self.conv_height = self.map_height // 2
        self.positions = self.conv_width * self.conv_height
        self.conv_outputs = self.filters * self.positions
        self.conv_base = self.channels
        self.dense_base = self.conv_base + TAPS * self.filters
        self.conv_shift_item = self.dense_base + self.latents * self.conv_outputs
        self.dense_shift_item = self.conv_shift_item + 1
        self.items = self.dense_shift_item + 1
        self.items_per_segment = -(-self.items // SEGMENTS)
        self.link_width = 4 + self.latents
        self.idle_word = NEXT_HEADER << self.latents

    def item_bits(self, item):
        if item < self.conv_base:
            return CALIB_BITS
        if item < self.conv_shift_item:
            return WEIGHT_BITS
        return SHIFT_BITS

    def item_readback(self, item, value):
        if self.conv_base <= item < self.conv_shift_item and value >> (WEIGHT_BITS - 1):
            return value | (0xFF ^ ((1 << WEIGHT_BITS) - 1))
        return value


# Arithmetic


def to_signed(values, bits):
    values = np.asarray(values, dtype=np.int64)
    return np.where(values >= 1 << (bits - 1), values - (1 << bits), values)


def calibrate(samples, shifts):
    samples = np.asarray(samples, dtype=np.int64)
    return np.minimum(255, samples >> np.asarray(shifts, dtype=np.int64))


def convolve(build, activations, weights):
    """Conv accumulators in filter-major order; weights has shape (filters, TAPS)."""
    grid = np.zeros((build.map_height + 2, build.map_width + 2), dtype=np.int64)
    grid[1:build.map_height + 1, 1:build.map_width + 1] = np.asarray(
        activations, dtype=np.int64).reshape(build.map_height, build.map_width)
    patches = np.empty((build.positions, TAPS), dtype=np.int64)
    for oy in range(build.conv_height):
        for ox in range(build.conv_width):
            patches[oy * build.conv_width + ox] = grid[2 * oy:2 * oy + 3, 2 * ox:2 * ox + 3].reshape(TAPS)
    return (np.asarray(weights, dtype=np.int64) @ patches.T).reshape(-1)


def round_shift(values, shift):
    values = np.asarray(values, dtype=np.int64)
    if shift == 0:
        return values
    return (values + (1 << (shift - 1))) >> shift


def requantize_conv(accumulators, shift):
    return np.minimum(255, round_shift(np.maximum(accumulators, 0), shift))


def dense_layer(activations, weights):
    return np.asarray(weights, dtype=np.int64) @ np.asarray(activations, dtype=np.int64)


def requantize_latent(accumulators, shift):
    return np.clip(round_shift(accumulators, shift), -128, 127)


def crc8(bits):
    crc = 0
    for bit in bits:
        feedback = ((crc >> 7) & 1) ^ bit
        crc = ((crc << 1) & 0xFF) ^ (0x07 if feedback else 0)
    return crc


def number_bits(value, width):
    return [(value >> (width - 1 - k)) & 1 for k in range(width)]


def frame_string(build, bank, lane_error, counter, latents):
    bits = number_bits((START_HEADER << 4) | (bank << 3) | (lane_error << 2), 8)
    bits += number_bits(counter, 16)
    for latent in latents:
        bits += number_bits(int(latent) & 0xFF, 8)
    return bits + number_bits(crc8(bits), 8)


def bits_value(bits):
    value = 0
    for bit in bits:
        value = (value << 1) | bit
    return value


def frame_words(build, bits):
    width = build.link_width
    return [bits_value(bits[index * width:(index + 1) * width]) for index in range(WORDS_PER_FRAME)]


class BankView:
    """Numeric configuration decoded from the voted items of one bank."""

    def __init__(self, build, items):
        items = np.asarray(items, dtype=np.int64)
        self.calib = items[:build.conv_base]
        self.conv = to_signed(items[build.conv_base:build.dense_base], WEIGHT_BITS).reshape(build.filters, TAPS)
        self.dense = to_signed(items[build.dense_base:build.conv_shift_item],
                               WEIGHT_BITS).reshape(build.latents, build.conv_outputs)
        self.conv_shift = int(items[build.conv_shift_item])
        self.dense_shift = int(items[build.dense_shift_item])


def encode(build, view, channels):
    """Latents of one frame of channel sums."""
    activations = calibrate(channels, view.calib)
    conv = requantize_conv(convolve(build, activations, view.conv), view.conv_shift)
    return requantize_latent(dense_layer(conv, view.dense), view.dense_shift)


# Scenario and trace files


def read_items(path):
    """Line numbers and words of the lines of a scenario or trace file that hold more than a comment."""
    try:
        with open(path) as file:
            lines = file.read().splitlines()
    except OSError as error:
        raise ModelError(f"cannot read {path}: {error}") from None
    for line_number, text in enumerate(lines, 1):
        words = text.split("#")[0].split()
        if words:
            yield line_number, words, text


def read_trace_values(path, fields):
    """Trace lines from the first cycle in reset, as cycle, rst_ni, the other values and the text.

    A value that is not a number is None until rst_ni is first released, and an error after."""
    trace = []
    released = False
    for line_number, words, text in read_items(path):
        if len(words) != fields:
            raise ModelError(f"{path}:{line_number}: {len(words)} fields, expected {fields}")
        try:
            cycle = int(words[0], 16)
            reset_n = int(words[1], 16)
        except ValueError:
            raise ModelError(f"{path}:{line_number}: bad cycle or rst_ni") from None

        # The block is undefined until rst_ni has been asserted once, so the
        # cycles before that are not part of the run
        if not trace and reset_n != 0:
            continue
        released = released or reset_n == 1
        values = []
        for word in words[2:]:
            try:
                values.append(int(word, 16))
            except ValueError:
                if released:
                    raise ModelError(f"{path}:{line_number}: unknown value {word}") from None
                values.append(None)
        trace.append((cycle, reset_n, values, text))
    if not trace:
        raise ModelError(f"{path}: rst_ni is never asserted")
    if not released:
        raise ModelError(f"{path}: rst_ni is never released")
    return trace


def number(text):
    try:
        if text.startswith("-"):
            return -number(text[1:])
        if text.startswith("0x"):
            return int(text[2:], 16)
        if not text.isdigit():
            raise ValueError
        return int(text)
    except ValueError:
        raise ModelError(f"bad number {text}") from None


def hex_number(text):
    try:
        return int(text[2:] if text.startswith("0x") else text, 16)
    except ValueError:
        raise ModelError(f"bad hex number {text}") from None


EVENT_FIELDS = {
    "lane_delay": 2,
    "lane_enable": 1,
    "fcmd": 1,
    "fcmd_slip": 1,
    "i2c_write": None,
    "i2c_read": 2,
    "i2c_raw": None,
    "reset": 1,
    "flip": 4,
    "upset": None,
}


# Things a case expects in a given cycle, checked against the model's own
# record so that a case cannot drift off the cycle it means to test
EXPECT_FIELDS = {
    "fetch": 1,
    "commit": 1,
    "phase0": 0,
    "lock": 1,
    "lane_error": 1,
    "lane_loss": 1,
    "fcmd_invalid": 0,
    "fcmd_lock": 0,
    "fcmd_loss": 0,
    "rephase": 0,
    "upset": 0,
}


class Scenario:
    def __init__(self, path):
        self.build = None
        self.cycles = None
        self.frames = []
        self.preloads = []
        self.flips = {}
        self.register_flips = set()
        self.illegal_states = set()
        self.delay_changes = {}
        self.events = []
        self.expectations = []
        self.read(path)

    def read(self, path):
        raw_frames = []
        for line_number, words, _ in read_items(path):
            try:
                self.item(words, raw_frames)
            except ModelError as error:
                raise ModelError(f"{path}:{line_number}: {error}") from None
        if self.build is None or self.cycles is None:
            raise ModelError(f"{path}: build and cycles are required")
        for frame in raw_frames:
            if len(frame) != self.build.channels:
                raise ModelError(f"{path}: frame of {len(frame)} channels")
            self.frames.append(np.array([hex_number(text) & SAMPLE_MASK for text in frame]))

    def expect(self, words, count):
        if len(words) != count:
            raise ModelError(f"{words[0]} takes {count - 1} fields")

    def item(self, words, raw_frames):
        kind = words[0]
        if kind == "build":
            self.expect(words, 2)
            self.build = Build(words[1])
        elif kind == "cycles":
            self.expect(words, 2)
            self.cycles = number(words[1])
        elif kind == "lane":
            self.expect(words, 4)
            for text in words[1:]:
                number(text)
        elif kind == "frame":
            raw_frames.append(words[1:])
        elif kind == "reserved":
            # The lane words come from the trace, so the reserved field only needs to be valid here
            self.expect(words, WORDS_PER_FRAME + 1)
            if any(hex_number(text) > 0xF for text in words[1:]):
                raise ModelError("reserved values are 4-bit")
        elif kind == "preload":
            self.expect(words, 4)
            self.preloads.append((number(words[1]), number(words[2]), hex_number(words[3])))
        elif kind == "fcmd_phase":
            self.expect(words, 2)
            number(words[1])
        elif kind == "i2c_timing":
            self.expect(words, 5)
            for text in words[1:]:
                number(text)
        elif kind == "expect":
            if len(words) < 3 or words[2] not in EXPECT_FIELDS:
                raise ModelError(f"unknown expectation {' '.join(words[2:3])}")
            if len(words) != 3 + EXPECT_FIELDS[words[2]]:
                raise ModelError(f"expect {words[2]} takes {EXPECT_FIELDS[words[2]]} fields")
            self.expectations.append((number(words[1]), words[2], tuple(number(text) for text in words[3:])))
        elif kind == "event":
            if len(words) < 3 or words[2] not in EVENT_FIELDS:
                raise ModelError(f"unknown event {' '.join(words[2:3])}")
            fields = EVENT_FIELDS[words[2]]
            if fields is not None and len(words) != 3 + fields:
                raise ModelError(f"event {words[2]} takes {fields} fields")
            cycle = number(words[1])
            self.events.append((cycle, words[2], words[3:]))
            if words[2] == "lane_delay":
                self.delay_changes.setdefault(number(words[3]), []).append(cycle)
            if words[2] == "flip":
                bank, item, copy, bit = (number(text) for text in words[3:])
                self.flips.setdefault(cycle, []).append((bank, item, copy, bit))
        else:
            raise ModelError(f"unknown item {kind}")

    def read_upsets(self, path):
        """Flips made by the testbench's injector; weight flips join the scenario's own."""
        try:
            with open(path) as file:
                lines = file.read().splitlines()
        except OSError as error:
            raise ModelError(f"cannot read {path}: {error}") from None
        copies = {}
        for line_number, line in enumerate(lines, 1):
            words = line.split("#")[0].split()
            if not words:
                continue
            if len(words) == 5 and words[1] == "register":
                cycle, name, copy, bit = number(words[0]), words[2], number(words[3]), number(words[4])
                copies.setdefault((cycle, name, bit), set()).add(copy)
                if not name.startswith(RESET_SYNCHRONIZERS):
                    self.register_flips.add(cycle)
            elif len(words) == 6 and words[1] == "weight":
                bank, item, copy, bit = (number(text) for text in words[2:])
                self.flips.setdefault(number(words[0]), []).append((bank, item, copy, bit))
            else:
                raise ModelError(f"{path}:{line_number}: not an upset")

        # A bit flipped in two copies changes the voted value, which the
        # specification defines only for an illegal sequencer encoding
        for (cycle, name, bit), flipped in sorted(copies.items()):
            if len(flipped) < 2:
                continue
            if name != SEQUENCER_STATE or len(flipped) != 2:
                raise ModelError(f"cycle {cycle}: {len(flipped)} copies of bit {bit} of {name} flipped, "
                                 f"which the model cannot predict")
            self.illegal_states.add(cycle)

    def check(self):
        build = self.build
        for bank, item, value in self.preloads:
            if bank not in (0, 1) or not 0 <= item < build.items or value >> build.item_bits(item):
                raise ModelError(f"preload {bank} {item} {value:#x} does not fit the bank")
        for flips in self.flips.values():
            for bank, item, copy, bit in flips:
                if bank not in (0, 1) or not 0 <= item < build.items or copy not in range(COPIES) or \
                        not 0 <= bit < build.item_bits(item):
                    raise ModelError(f"flip {bank} {item} {copy} {bit} names no weight copy bit")


class TraceLine:
    __slots__ = ("cycle", "reset_n", "lane_words", "fcmd", "scl", "sda", "address", "link_word", "sof",
                 "valid", "sda_oe", "text")


def read_trace(path, build):
    trace = []
    for cycle, reset_n, values, text in read_trace_values(path, build.lanes + 10):
        entry = TraceLine()
        entry.cycle, entry.reset_n, entry.text = cycle, reset_n, text
        entry.lane_words = values[:build.lanes]
        (entry.fcmd, entry.scl, entry.sda, entry.address, entry.link_word, entry.sof, entry.valid,
         entry.sda_oe) = values[build.lanes:]
        trace.append(entry)
    return trace


# Weight store


class WeightStore:
    def __init__(self, build):
        self.build = build
        self.reset([])

    def reset(self, preloads):
        self.copies = np.zeros((2, COPIES, self.build.items), dtype=np.int64)
        for bank, item, value in preloads:
            self.copies[bank, :, item] = value
        self.voted = [self.copies[bank, 0].copy() for bank in (0, 1)]
        self.views = [None, None]
        self.mismatched = set()

    def view(self, bank):
        if self.views[bank] is None:
            self.views[bank] = BankView(self.build, self.voted[bank])
        return self.views[bank]

    def vote(self, bank, item):
        first, second, third = (int(self.copies[bank, copy, item]) for copy in range(COPIES))
        value = (first & second) | (second & third) | (first & third)
        if value != self.voted[bank][item]:
            self.voted[bank][item] = value
            self.views[bank] = None
        if first == second == third:
            self.mismatched.discard((bank, item))
        else:
            self.mismatched.add((bank, item))

    def flip(self, bank, item, copy, bit):
        self.copies[bank, copy, item] ^= 1 << bit
        self.vote(bank, item)

    def segment_items(self, segment):
        first = segment * self.build.items_per_segment
        return range(first, min(first + self.build.items_per_segment, self.build.items))

    def clock_segment(self, bank, segment):
        """Rewrites a segment with its voted value; true if a copy disagreed."""
        corrected = False
        for bank_item in [key for key in self.mismatched if key[0] == bank]:
            if bank_item[1] in self.segment_items(segment):
                self.copies[bank, :, bank_item[1]] = self.voted[bank][bank_item[1]]
                self.mismatched.discard(bank_item)
                corrected = True
        return corrected

    def write(self, bank, item, value):
        self.copies[bank, :, item] = value
        self.vote(bank, item)

    def read(self, bank, item):
        return int(self.voted[bank][item])


# Input lane


class Lane:
    def __init__(self):
        self.reset()

    def reset(self):
        self.filling = 2
        self.raw = 0
        self.previous = 0
        self.aligned = 0
        self.aligned_before = 0
        self.offset = 0
        self.locked = False
        self.word = 0
        self.run = []
        self.since_start = None
        self.skip = False
        self.bad_headers = 0
        self.bad_frames = 0
        self.frame_bad = False

    def acceptable(self, header):
        recent = self.run[-(WORDS_PER_FRAME - 1):]
        if header == START_HEADER:
            return START_HEADER not in recent
        if header == NEXT_HEADER:
            return not (len(recent) == WORDS_PER_FRAME - 1 and START_HEADER not in recent)
        return False

    def advance(self, port_word):
        """Checks this cycle's aligned word and loads the next cycle; returns 'lock', 'loss' or None."""
        event = None
        header = self.aligned >> 28
        offset = self.offset

        # Locked: count bad headers and bad frames
        if self.locked:
            bad = header != (START_HEADER if self.word == 0 else NEXT_HEADER)
            self.bad_headers = self.bad_headers + 1 if bad else 0
            self.frame_bad = self.frame_bad or bad
            lost = self.bad_headers >= UNLOCK_HEADERS
            if self.word == WORDS_PER_FRAME - 1:
                self.bad_frames = self.bad_frames + 1 if self.frame_bad else 0
                self.frame_bad = False
                lost = lost or self.bad_frames >= UNLOCK_FRAMES
            if lost:
                self.locked = False
                self.run = []
                self.since_start = None
                event = "loss"
            else:
                self.word = (self.word + 1) % WORDS_PER_FRAME

        # Hunt: only words built from accepted raw words, and one word
        # skipped after every slip
        elif self.filling:
            self.filling -= 1
        elif self.skip:
            self.skip = False
        elif self.acceptable(header):
            self.run.append(header)
            if header == START_HEADER:
                self.since_start = 0
            elif self.since_start is not None:
                self.since_start += 1
            if len(self.run) == LOCK_HEADERS:
                self.locked = True
                self.word = (self.since_start + 1) % WORDS_PER_FRAME
                self.bad_headers = 0
                self.bad_frames = 0
                self.frame_bad = False
                event = "lock"
        else:
            self.offset = (offset + 1) % 32
            self.run = []
            self.since_start = None
            self.skip = True

        # Registers
        pair = (self.previous << 32) | self.raw
        self.aligned_before = self.aligned
        self.aligned = (pair >> offset) & WORD_MASK
        self.previous = self.raw
        self.raw = port_word
        return event


# Fast-command decoder


class FastCommandDecoder:
    def __init__(self):
        self.reset()

    def reset(self):
        self.shift = 0
        self.bits = 0
        self.locked = False
        self.position = 0
        self.idle_runs = [0] * WORDS_PER_FRAME
        self.invalid_run = 0

    def advance(self, cycle, bit):
        """Takes the bit at the port in this cycle; returns the word decoded in it, if any."""
        self.shift = ((self.shift << 1) | bit) & 0xFF
        self.bits += 1
        if self.bits < 8:
            return None
        slot = cycle % 8

        # Hunt at every offset
        if not self.locked:
            self.idle_runs[slot] = self.idle_runs[slot] + 1 if self.shift == FCMD_IDLE else 0
            if self.idle_runs[slot] == FCMD_LOCK_WORDS:
                self.locked = True
                self.position = slot
                self.invalid_run = 0
                return "lock"
            return None
        if slot != self.position:
            return None

        # Locked words
        if self.shift == FCMD_IDLE:
            self.invalid_run = 0
            return None
        if self.shift in (FCMD_RESET, FCMD_RESYNC, FCMD_FRAME_ZERO):
            self.invalid_run = 0
            return {FCMD_RESET: "RESET", FCMD_RESYNC: "RESYNC", FCMD_FRAME_ZERO: "FRAME_ZERO"}[self.shift]
        self.invalid_run += 1
        if self.invalid_run == FCMD_UNLOCK_WORDS:
            self.locked = False
            self.idle_runs = [0] * WORDS_PER_FRAME
            return "invalid_unlock"
        return "invalid"


# I2C target at pin level


class I2cTarget:
    def __init__(self, registers):
        self.registers = registers
        self.reset()

    def reset(self):
        # Pins, synchronizer and filter start at the idle bus level, so an SDA
        # fall that came before release shows up as a START after it
        self.scl_pins = [1] * (FILTER_SAMPLES + SYNC_STAGES)
        self.sda_pins = [1] * (FILTER_SAMPLES + SYNC_STAGES)
        self.scl = [1] * (CONDITION_DELAY + 1)
        self.sda = [1] * (CONDITION_DELAY + 2)
        self.sda_oe = 0
        self.mode = "idle"
        self.stage = None
        self.bits = 0
        self.shift = 0
        self.after_ack = None
        self.master_ack = 1
        self.pointer = 0
        self.transmit = 0
        self.transmit_bit = 0

    @staticmethod
    def filtered(pins, level):
        """New filter level; the oldest pin samples are the ones through the synchronizer."""
        window = pins[:FILTER_SAMPLES]
        return window[0] if all(value == window[0] for value in window) else level

    def fetch(self, cycle):
        value = self.registers.read(self.pointer, cycle)
        self.pointer = (self.pointer + 1) & 0xFFFF
        self.transmit = value
        self.transmit_bit = 7
        self.mode = "transmit"
        return 0 if (value >> 7) & 1 else 1

    def byte_done(self, cycle, address):
        """Handles a received byte in its commit cycle; returns the acknowledge."""
        value = self.shift
        if self.stage == "address":
            if value >> 1 != address or value >> 1 == 0:
                self.mode = "ignore"
                return 0
            self.after_ack = "transmit" if value & 1 else "register_high"
            return 1
        if self.stage == "register_high":
            self.pointer = (value << 8) | (self.pointer & 0xFF)
            self.after_ack = "register_low"
            return 1
        if self.stage == "register_low":
            self.pointer = (self.pointer & 0xFF00) | value
            self.after_ack = "data"
            return 1
        acknowledge = self.registers.write(self.pointer, value, cycle)
        self.pointer = (self.pointer + 1) & 0xFFFF
        self.after_ack = "data"
        if not acknowledge:
            self.mode = "ignore"
        return acknowledge

    def advance(self, cycle, scl_pin, sda_pin, address):
        """Evaluates this cycle's filtered levels and loads the next cycle."""
        scl, sda = self.scl[-1], self.sda[-1]
        scl_before = self.scl[-2]
        delayed, delayed_before = self.sda[-1 - CONDITION_DELAY], self.sda[-2 - CONDITION_DELAY]
        scl_at_edge = self.scl[-1 - CONDITION_DELAY]
        oe = self.sda_oe
        condition = scl and scl_at_edge and delayed != delayed_before

        # START and STOP
        if condition and not delayed:
            self.mode = "receive"
            self.stage = "address"
            self.bits = 0
            self.shift = 0
            oe = 0
        elif condition and delayed:
            self.mode = "idle"
            oe = 0

        # Rising SCL: sample data or the master's acknowledge
        elif scl and not scl_before:
            if self.mode == "receive" and self.bits < 8:
                self.shift = ((self.shift << 1) | sda) & 0xFF
                self.bits += 1
            elif self.mode == "master_ack":
                self.master_ack = sda

        # Falling SCL: commit, acknowledge, next bit
        elif scl_before and not scl:
            if self.mode == "receive" and self.bits == 8:
                oe = self.byte_done(cycle, address)
                if self.mode == "receive":
                    self.mode = "ack"
            elif self.mode == "ack":
                if self.after_ack == "transmit":
                    oe = self.fetch(cycle)
                else:
                    self.mode = "receive"
                    self.stage = self.after_ack
                    self.bits = 0
                    self.shift = 0
                    oe = 0
            elif self.mode == "transmit":
                if self.transmit_bit == 0:
                    self.mode = "master_ack"
                    oe = 0
                else:
                    self.transmit_bit -= 1
                    oe = 0 if (self.transmit >> self.transmit_bit) & 1 else 1
            elif self.mode == "master_ack":
                if self.master_ack == 0:
                    oe = self.fetch(cycle)
                else:
                    self.mode = "ignore"
                    oe = 0

        # Synchronizer, filter and condition delay
        self.sda_oe = oe
        self.scl_pins = self.scl_pins[1:] + [scl_pin]
        self.sda_pins = self.sda_pins[1:] + [sda_pin]
        self.scl = self.scl[1:] + [self.filtered(self.scl_pins, scl)]
        self.sda = self.sda[1:] + [self.filtered(self.sda_pins, sda)]


# Frames


class Frame:
    def __init__(self, build, start, bank, counter, enable, deskew):
        self.start = start
        self.bank = bank
        self.counter = counter
        self.enable = enable
        self.deskew = list(deskew)
        self.dropped = False
        self.good = [True] * build.lanes
        self.words_seen = []
        self.channels = None
        self.lane_error = 0
        self.words = None
        self.reference = None
        self.latents = None

    def capture(self, step, lanes, words):
        for index, lane in enumerate(lanes):
            expected = START_HEADER if step == 0 else NEXT_HEADER
            if not lane.locked or words[index] >> 28 != expected:
                self.good[index] = False
        self.words_seen.append(words)

    def channel_sums(self, build):
        words = np.array(self.words_seen, dtype=np.int64).T
        pairs = np.stack([words & SAMPLE_MASK, (words >> 12) & SAMPLE_MASK], axis=2)
        return pairs.reshape(build.channels)


# Block


class Requests:
    """Register accesses made in one cycle, applied at its end."""

    def __init__(self):
        self.control = 0
        self.sticky_clear = 0
        self.sticky_set = 0
        self.lane_enable = None
        self.item_writes = []
        self.snapshots = []


class Block:
    def __init__(self, scenario, log=None):
        self.build = scenario.build
        self.scenario = scenario
        self.log = log
        self.store = WeightStore(self.build)
        self.lanes = [Lane() for _ in range(self.build.lanes)]
        self.fcmd = FastCommandDecoder()
        self.i2c = I2cTarget(self)
        self.cycle = None
        self.hold_until = None
        self.release = None
        self.frames_sent = []
        self.lane_data = [set() for _ in range(self.build.lanes)]
        for frame in scenario.frames:
            for lane in range(self.build.lanes):
                self.lane_data[lane].add(tuple(frame[CHANNELS_PER_LANE * lane:CHANNELS_PER_LANE * (lane + 1)]))
        self.self_check_failures = []
        self.seen = set()
        self.reset_configuration()
        self.reset_core()

    def note(self, cycle, text):
        if self.log:
            self.log.write(f"{cycle}: {text}\n")

    # Resets

    def reset_configuration(self):
        self.store.reset(self.scenario.preloads)
        self.fcmd.reset()
        self.fcmd_status = False
        self.fcmd_status_changes = {}
        self.i2c.reset()
        self.lane_enable = (1 << self.build.lanes) - 1
        self.marker_enable = self.lane_enable
        self.sticky = 0
        self.lane_errors = [0] * self.build.lanes
        self.lane_losses = [0] * self.build.lanes
        self.fcmd_errors = 0
        self.upsets = 0
        self.snapshots = {}
        self.active_bank = 0
        self.swap_pending = 0
        self.core_hold = set()
        self.counter_hold = set()
        self.events = {}
        self.resyncs = set()
        self.frame_zeros = set()
        self.requests = Requests()

    def reset_core(self):
        for lane in self.lanes:
            lane.reset()
        self.run = False
        self.phase = 0
        self.misses = 0
        self.deskew = [0] * self.build.lanes
        self.off = [0] * self.build.lanes
        self.next_lock = 0
        self.frame_zero_pending = False
        self.last_counter = 0
        self.frames = []
        self.sending = None
        self.link = (self.build.idle_word, 0, 0)

    def apply_reset(self, cycle):
        """rst_ni low in this cycle."""
        self.reset_configuration()
        self.reset_core()
        self.cycle = cycle
        self.hold_until = cycle + RELEASE_CYCLES
        self.release = self.hold_until

    def raise_event(self, cycle, kind, index=None):
        self.events.setdefault(cycle, []).append((kind, index))
        self.seen.add((cycle, kind, () if index is None else (index,)))

    # Register file

    def counter_read(self, value, name):
        self.requests.snapshots.append((name, value >> 8))
        return value & 0xFF

    def read(self, address, cycle):
        build = self.build
        value = 0
        if address == REG_ID:
            value = ID_VALUE
        elif address == REG_VERSION:
            value = VERSION_VALUE
        elif address == REG_BUILD_LANES:
            value = build.lanes
        elif address == REG_BUILD_LATENTS:
            value = build.latents
        elif address == REG_STATUS:
            value = self.active_bank | (self.swap_pending << 1) | (int(self.run) << 2) | (int(self.fcmd_status) << 3)
        elif address == REG_STICKY:
            value = self.sticky
        elif address == REG_LANE_ENABLE:
            value = self.lane_enable
        elif address == REG_LANE_LOCK:
            value = self.next_lock
        elif address == REG_LANE_DESKEW:
            value = sum(bit << index for index, bit in enumerate(self.deskew))
        elif REG_LANE_BASE <= address < REG_LANE_BASE + REG_LANE_STRIDE * build.lanes:
            lane, field = divmod(address - REG_LANE_BASE, REG_LANE_STRIDE)
            if field == 0:
                value = self.counter_read(self.lane_errors[lane], ("lane", lane))
            elif field == 1:
                value = self.snapshots.get(("lane", lane), 0)
            elif field == 2:
                value = self.lane_losses[lane]
        elif address == REG_FCMD_ERRORS:
            value = self.counter_read(self.fcmd_errors, "fcmd")
        elif address == REG_FCMD_ERRORS + 1:
            value = self.snapshots.get("fcmd", 0)
        elif address == REG_UPSETS:
            value = self.counter_read(self.upsets, "upsets")
        elif address == REG_UPSETS + 1:
            value = self.snapshots.get("upsets", 0)
        else:
            for bank, base in enumerate(REG_BANK_BASE):
                if base <= address < base + build.items:
                    item = address - base
                    value = build.item_readback(item, self.store.read(bank, item))
        self.note(cycle, f"i2c read {address:#06x} = {value:#04x}")
        self.seen.add((cycle, "fetch", (address,)))
        return value

    def bank_in_use(self, bank):
        if self.active_bank == bank:
            return True
        return any(frame.bank == bank and not frame.dropped and self.cycle - frame.start < IN_USE_CYCLES
                   for frame in self.frames)

    def write(self, address, value, cycle):
        build = self.build
        requests = self.requests
        self.note(cycle, f"i2c write {address:#06x} = {value:#04x} at phase {self.phase}")
        self.seen.add((cycle, "commit", (address,)))
        if address == REG_CONTROL:
            requests.control |= value
        elif address == REG_STICKY:
            requests.sticky_clear |= value
        elif address == REG_LANE_ENABLE:
            requests.lane_enable = value & ((1 << build.lanes) - 1)
        for bank, base in enumerate(REG_BANK_BASE):
            if base <= address < base + build.items:
                item = address - base
                if self.bank_in_use(bank):
                    requests.sticky_set |= STICKY_WRITE_REFUSED
                    self.note(cycle, f"write to bank {bank} item {item} refused")
                    return 0
                requests.item_writes.append((bank, item, value & ((1 << build.item_bits(item)) - 1)))
        return 1

    def clear_snapshots(self):
        self.snapshots = {name: high for name, high in self.snapshots.items() if name == "upsets"}

    def update_registers(self, cycle):
        """Loads the register file of the next cycle from this cycle's requests and events."""
        build = self.build
        requests = self.requests
        lane_error = [0] * build.lanes
        lane_loss = [0] * build.lanes
        counted = set()
        for kind, index in self.events.pop(cycle, []):
            if kind == "lane_error":
                lane_error[index] = 1
            elif kind == "lane_loss":
                lane_loss[index] = 1
            else:
                counted.add(kind)

        # Sticky flags, set wins over clear
        sticky = (self.sticky & ~requests.sticky_clear) | requests.sticky_set
        sticky |= STICKY_LANE_ERROR if any(lane_error) else 0
        sticky |= STICKY_LANE_LOSS if any(lane_loss) else 0
        sticky |= STICKY_FCMD_INVALID if "fcmd_invalid" in counted else 0
        sticky |= STICKY_REPHASE if "rephase" in counted else 0
        self.sticky = sticky

        # Counters, clear wins over increment
        for name, high in requests.snapshots:
            self.snapshots[name] = high
        clear = bool(requests.control & CONTROL_CLEAR_COUNTERS)
        if clear:
            self.clear_snapshots()
        for lane in range(build.lanes):
            self.lane_errors[lane] = 0 if clear else min(0xFFFF, self.lane_errors[lane] + lane_error[lane])
            self.lane_losses[lane] = 0 if clear else min(0xFF, self.lane_losses[lane] + lane_loss[lane])
        self.fcmd_errors = 0 if clear else min(0xFFFF, self.fcmd_errors + ("fcmd_invalid" in counted))
        if requests.control & CONTROL_CLEAR_UPSETS:
            self.upsets = 0
        else:
            self.upsets = min(0xFFFF, self.upsets + ("upset" in counted))

        # Fast RESET clears the status, and events of held cycles leave nothing
        if cycle in self.counter_hold or cycle + 1 in self.counter_hold:
            self.sticky = 0
            self.lane_errors = [0] * build.lanes
            self.lane_losses = [0] * build.lanes
            self.fcmd_errors = 0
            self.clear_snapshots()

        # Configuration and swap request
        if requests.lane_enable is not None:
            self.lane_enable = requests.lane_enable
        if requests.control & CONTROL_SWAP:
            self.swap_pending = 1
        self.requests = Requests()

    # One clock edge

    def advance(self, line):
        """Evaluates the current cycle with the inputs of its trace line and loads the next one."""
        cycle = self.cycle
        following = cycle + 1
        if following <= self.hold_until:
            self.cycle = following
            return

        # Upset injection
        for bank, item, copy, bit in self.scenario.flips.get(cycle, []):
            self.store.flip(bank, item, copy, bit)
            self.note(cycle, f"flip bank {bank} item {item} copy {copy} bit {bit}")
        if cycle in self.scenario.register_flips:
            self.raise_event(cycle, "upset")
            self.note(cycle, "flip in a self-correcting register")
        if cycle in self.scenario.illegal_states:
            self.illegal_state(cycle)

        # Lanes. They go before the register accesses because LANE_LOCK
        # reports the lock state of the next cycle.
        core_held = following in self.core_hold
        if not core_held:
            for index, lane in enumerate(self.lanes):
                event = lane.advance(line.lane_words[index])
                if event:
                    self.note(cycle, f"lane {index} {event} at offset {lane.offset}")
                    self.seen.add((cycle, event, (index,)))
                if event == "loss" and (self.lane_enable >> index) & 1:
                    self.raise_event(cycle, "lane_loss", index)
        self.next_lock = 0 if core_held else sum(int(lane.locked) << index for index, lane in enumerate(self.lanes))

        # I2C target and register accesses
        self.i2c.advance(cycle, line.scl, line.sda, line.address)

        # Weight store: scrub and item writes
        item_writes = self.requests.item_writes
        segment = (cycle - self.release) % SEGMENTS
        clocked = {(bank, segment) for bank in (0, 1)}
        clocked |= {(bank, item // self.build.items_per_segment) for bank, item, _ in item_writes}
        corrected = [self.store.clock_segment(bank, index) for bank, index in sorted(clocked)]
        for bank, item, value in item_writes:
            self.store.write(bank, item, value)
        if any(corrected):
            self.raise_event(cycle, "upset")

        # Fast commands
        decoded = self.fcmd.advance(cycle, line.fcmd)
        if decoded is not None:
            self.note(cycle, f"fcmd {decoded}")
        if decoded == "RESET":
            self.core_hold |= set(range(cycle + FCMD_EFFECT_DELAY, cycle + FCMD_EFFECT_DELAY + FAST_RESET_CYCLES + 1))
            self.counter_hold |= set(range(cycle + FCMD_EFFECT_DELAY, cycle + FCMD_EFFECT_DELAY + FAST_RESET_CYCLES))
        elif decoded == "RESYNC":
            self.resyncs.add(cycle + FCMD_EFFECT_DELAY)
        elif decoded == "FRAME_ZERO":
            self.frame_zeros.add(cycle + FCMD_EFFECT_DELAY)
        elif decoded in ("invalid", "invalid_unlock"):
            self.raise_event(cycle + FCMD_ERROR_DELAY, "fcmd_invalid")

        # STATUS shows a lock change from c + 3
        if decoded in ("lock", "invalid_unlock"):
            kind = "fcmd_lock" if decoded == "lock" else "fcmd_loss"
            self.seen.add((cycle, kind, ()))
            self.fcmd_status_changes[cycle + FCMD_STATUS_DELAY] = decoded == "lock"

        # Next cycle; the marker of the next cycle still sees this cycle's lane enables
        self.marker_enable = self.lane_enable
        self.update_registers(cycle)
        self.fcmd_status = self.fcmd_status_changes.pop(following, self.fcmd_status)
        self.cycle = following
        if core_held:
            self.reset_core()

            # The last held cycle leads into phase 0, where a waiting swap completes
            if following not in self.counter_hold:
                self.swap(following)
            return
        self.sequence(following)
        self.capture(following)
        self.send(following)

    # Sequencer

    def drop(self, cycle):
        for frame in self.frames:
            if frame.start < cycle and frame.start + OUTPUT_START > cycle and not frame.dropped:
                frame.dropped = True
                self.note(cycle, f"frame of {frame.start} dropped")

    def illegal_state(self, cycle):
        """An illegal sequencer encoding reads as ACQUIRE with no valid frame in this cycle.

        No frame starts in it, every frame whose first word is not yet due is
        dropped, and the next marker starts RUN with counter 0. A frame that
        is being sent completes, as at a RESYNC."""
        self.run = False
        self.misses = 0
        for frame in self.frames:
            if frame.start <= cycle < frame.start + OUTPUT_START and not frame.dropped:
                frame.dropped = True
                self.note(cycle, f"frame of {frame.start} dropped")
        self.note(cycle, "illegal sequencer encoding")

    def set_deskews(self, taking):
        self.deskew = [int(taking[index] and lane.word == 1) for index, lane in enumerate(self.lanes)]
        self.off = [0] * self.build.lanes

    def adjust_deskews(self, cycle):
        for index, lane in enumerate(self.lanes):
            off = lane.locked and ((lane.word == 1 and not self.deskew[index]) or
                                   (lane.word == 0 and self.deskew[index]))
            self.off[index] = self.off[index] + 1 if off else 0
            if self.off[index] == 2:
                self.deskew[index] ^= 1
                self.off[index] = 0
                self.note(cycle, f"lane {index} deskew {self.deskew[index]}")

    def swap(self, cycle):
        if self.swap_pending:
            self.active_bank ^= 1
            self.swap_pending = 0
            self.note(cycle, f"swap to bank {self.active_bank}")

    def sequence(self, cycle):
        taking = [bool((self.marker_enable >> index) & 1) and lane.locked for index, lane in enumerate(self.lanes)]
        marker = any(taking[index] and lane.word == 0 for index, lane in enumerate(self.lanes)) and \
            not any(taking[index] and lane.word == WORDS_PER_FRAME - 1 for index, lane in enumerate(self.lanes))
        phase = (self.phase + 1) % WORDS_PER_FRAME
        new_frame = False
        zero = False
        if cycle in self.frame_zeros:
            self.frame_zero_pending = True

        # Resync, acquisition, run
        if cycle in self.resyncs:
            self.run = False
            self.misses = 0
            self.drop(cycle)
            self.note(cycle, "resync")
        elif not self.run:
            if marker:
                self.run = True
                phase = 0
                self.misses = 0
                self.set_deskews(taking)
                new_frame = zero = True
                self.note(cycle, f"run, deskew {self.deskew}")
        else:
            rephase = False
            if marker and phase == 0:
                self.misses = 0
            elif marker:
                self.misses += 1
                if self.misses == 2:
                    rephase = True
                    phase = 0
                    self.misses = 0
                    self.drop(cycle)
                    self.set_deskews(taking)
                    new_frame = zero = True
                    self.raise_event(cycle, "rephase")
                    self.note(cycle, f"re-phase, deskew {self.deskew}")
            if phase == 0 and not rephase:
                self.adjust_deskews(cycle)
                new_frame = True
                zero = self.frame_zero_pending
        self.phase = phase

        if phase == 0:
            self.swap(cycle)

        # Frame record
        if new_frame:
            self.frame_zero_pending = False
            counter = 0 if zero else (self.last_counter + 1) & 0xFFFF
            self.last_counter = counter
            frame = Frame(self.build, cycle, self.active_bank, counter, self.lane_enable, self.deskew)
            self.seen.add((cycle, "phase0", ()))
            self.frames.append(frame)

    # Capture and frame assembly

    def capture(self, cycle):
        for frame in self.frames:
            step = cycle - frame.start
            if step < WORDS_PER_FRAME:
                words = [lane.aligned_before if self.deskew[index] else lane.aligned
                         for index, lane in enumerate(self.lanes)]
                frame.capture(step, self.lanes, words)
            elif step == CAPTURE_DONE and not frame.dropped:
                self.assemble(cycle, frame)

    def near_delay_change(self, lane, start):
        """A delay change can splice words of one frame and still give valid headers."""
        return any(start - WORDS_PER_FRAME <= change <= start + WORDS_PER_FRAME
                   for change in self.scenario.delay_changes.get(lane, []))

    def assemble(self, cycle, frame):
        build = self.build
        frame.channels = frame.channel_sums(build)
        good = [frame.good[index] and bool((frame.enable >> index) & 1) for index in range(build.lanes)]
        for index in range(build.lanes):
            lane_channels = slice(CHANNELS_PER_LANE * index, CHANNELS_PER_LANE * (index + 1))
            if good[index]:
                if tuple(frame.channels[lane_channels]) not in self.lane_data[index] and \
                        not self.near_delay_change(index, frame.start):
                    self.self_check_failures.append(
                        f"cycle {cycle}: lane {index} is good but carries channels of no scenario frame")
            else:
                frame.channels[lane_channels] = 0
                if (frame.enable >> index) & 1:
                    frame.lane_error = 1
                    self.raise_event(cycle, "lane_error", index)
        frame.good = good
        frame.latents = encode(build, self.store.view(frame.bank), frame.channels)
        frame.words = frame_words(build, frame_string(build, frame.bank, frame.lane_error, frame.counter,
                                                      frame.latents))
        references = [frame.start + LAST_WORD_TO_PHASE0 - frame.deskew[index]
                      for index in range(build.lanes) if good[index]]
        frame.reference = max(references) if references else None
        self.note(cycle, f"frame of {frame.start}: bank {frame.bank}, counter {frame.counter}, "
                         f"lane error {frame.lane_error}, latents {[int(value) for value in frame.latents]}")

    def send(self, cycle):
        if self.sending is None:
            for frame in self.frames:
                if frame.start + OUTPUT_START == cycle and not frame.dropped and frame.words is not None:
                    self.sending = [frame, 0]
                    self.frames_sent.append((frame, cycle))
        self.frames = [frame for frame in self.frames if frame.start + OUTPUT_START > cycle]
        if self.sending is None:
            self.link = (self.build.idle_word, 0, 0)
            return
        frame, index = self.sending
        self.link = (frame.words[index], int(index == 0), 1)
        self.sending = [frame, index + 1] if index + 1 < WORDS_PER_FRAME else None

    def outputs(self):
        word, sof, valid = self.link
        return word, sof, valid, self.i2c.sda_oe


# Checker


SIGNALS = ("link_word", "link_sof", "link_valid", "sda_oe")


def check(scenario, trace, log=None, expected_path=None):
    block = Block(scenario, log)
    mismatches = []
    released = False
    expected_lines = []
    previous = None
    for line in trace:
        if previous is not None and line.cycle != previous + 1:
            raise ModelError(f"trace cycle {line.cycle} follows {previous}")
        previous = line.cycle
        if line.reset_n == 0:
            block.apply_reset(line.cycle)
        elif line.reset_n != 1:
            raise ModelError(f"cycle {line.cycle}: rst_ni {line.reset_n}")
        released = released or line.reset_n == 1
        expected = block.outputs()
        got = (line.link_word, line.sof, line.valid, line.sda_oe)
        if released:
            for name, want, seen in zip(SIGNALS, expected, got):
                if want != seen:
                    mismatches.append((line.cycle, name, want, seen))
        if expected_path:
            fields = line.text.split()
            width = -(-scenario.build.link_width // 4)
            fields[-4:] = [f"{expected[0]:0{width}x}"] + [f"{value:x}" for value in expected[1:]]
            expected_lines.append(" ".join(fields))
        block.advance(line)
    for cycle, kind, fields in scenario.expectations:
        if (cycle, kind, fields) not in block.seen:
            block.self_check_failures.append(
                f"cycle {cycle}: expected {' '.join([kind] + [hex(value) for value in fields])}, which did not happen")
    if expected_path:
        with open(expected_path, "w") as file:
            file.write("\n".join(expected_lines) + "\n")
    return block, mismatches


def latencies(block, trace):
    sofs = {line.cycle for line in trace if line.reset_n == 1 and line.sof == 1}
    measured = []
    missing = 0
    for frame, cycle in block.frames_sent:
        if frame.reference is None:
            continue
        near = [cycle + shift for shift in sorted(range(1 - WORDS_PER_FRAME, WORDS_PER_FRAME), key=abs)
                if cycle + shift in sofs]
        if not near:
            missing += 1
            continue
        # Every good lane at deskew 1 means the latest lane was lost and the re-phase is still to
        # come, so the frame is due one cycle late against the lanes that remain
        late = frame.reference < frame.start + LAST_WORD_TO_PHASE0
        measured.append((near[0] - frame.reference, frame.start, late))
    return measured, missing


def main(arguments=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("scenario")
    parser.add_argument("trace")
    parser.add_argument("--log", action="store_true", help="print the model's events")
    parser.add_argument("--expected", metavar="PATH", help="write the expected trace")
    parser.add_argument("--upsets", metavar="PATH", help="upset log of the testbench's injector")
    options = parser.parse_args(arguments)

    try:
        scenario = Scenario(options.scenario)
        if options.upsets:
            scenario.read_upsets(options.upsets)
        elif any(kind == "upset" for _, kind, _ in scenario.events):
            raise ModelError("the scenario has upset events, so the injector's log (--upsets) is needed")
        scenario.check()
        trace = read_trace(options.trace, scenario.build)
        if trace[-1].cycle != scenario.cycles - 1:
            raise ModelError(f"{options.trace} ends at cycle {trace[-1].cycle}, "
                             f"the scenario runs to {scenario.cycles - 1}")
        block, mismatches = check(scenario, trace, sys.stdout if options.log else None, options.expected)
    except ModelError as error:
        print(f"bae_model: error: {error}")
        return 2

    # Summary
    measured, missing = latencies(block, trace)
    values = [latency for latency, _, _ in measured]
    # Frames left late while the latest lane is lost miss the latency target, but they are what
    # the specification defines, so they are counted and reported without failing the run
    late = [(latency, start) for latency, start, lost in measured if lost and latency == LATENCY + 1]
    unmeasured = len(block.frames_sent) - len(measured) - missing
    print(f"bae_model: {scenario.build.name} build, {len(trace)} trace lines, "
          f"{len(block.frames_sent)} frames compared")
    if values:
        print(f"bae_model: latency {min(values)} to {max(values)} on {len(values)} frames, "
              f"{unmeasured} without a good lane")
    else:
        print(f"bae_model: no latency measured, {unmeasured} frames without a good lane")
    failed = False
    if mismatches:
        failed = True
        print(f"bae_model: {len(mismatches)} output mismatches, first at cycle {mismatches[0][0]}")
        for cycle, name, want, seen in mismatches[:10]:
            print(f"  cycle {cycle}: {name} expected {want:#x} got {seen:#x}")
    if late:
        frames = "frame" if len(late) == 1 else "frames"
        print(f"bae_model: latency target missed on {len(late)} {frames} at {LATENCY + 1} cycles "
              f"while the latest lane is lost, first with phase 0 at cycle {late[0][1]}")
    wrong = [(latency, start) for latency, start, lost in measured
             if latency != (LATENCY + 1 if lost else LATENCY)]
    if wrong or missing:
        failed = True
        print(f"bae_model: {len(wrong)} frames with a latency other than {LATENCY}, {missing} not seen")
        for latency, start in wrong[:5]:
            print(f"  frame with phase 0 at cycle {start}: latency {latency}")
    if block.self_check_failures:
        failed = True
        for text in block.self_check_failures[:5]:
            print(f"bae_model: self-check: {text}")
    print("bae_model: FAIL" if failed else "bae_model: PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Writes the scenario file of one top-level case for one build."""

import argparse
import importlib.util
import os
import re
import sys
from pathlib import Path
from types import SimpleNamespace

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import bae_model  # noqa: E402

FRAME_STREAM_BITS = bae_model.WORDS_PER_FRAME * 32
FIRST_WORD_CYCLE = 2
MAX_DELAY = 95
FCMD_NAMES = ("RESET", "RESYNC", "FRAME_ZERO", "IDLE")

# Fast-mode Plus at 64 MHz: SCL low, SCL high, data delay after SCL falls, SCL/SDA skew
FAST_PLUS_TIMING = (32, 17, 0, 0)

# The master's START hold, repeated START setup, STOP setup and bus free
# time, which stay at the Fast-mode Plus minimum in every bus timing
START_HOLD = 17
START_SETUP = 17
STOP_SETUP = 17
BUS_FREE = 32

# A pin change in cycle x reaches the target's filtered level in cycle x + 7
FILTER_DELAY = 7
BYTE_BITS = 9

# The injector's list of protected copies, generated when the testbench is
# built. BAE_UPSET_TARGETS names another one.
TARGETS_PATH = "build/tb-{build}/bae_upset_targets.svh"
TARGET_CASE = re.compile(r"\s*(\d+): return (.+);$")

# Registers outside the stage controls: units without stage controls, and the
# lane and framer state of the stage units
NO_STAGE_CONTROL = ("u_cfg_reset.", "u_core_reset.", "u_sequencer.", "u_weight_store.", "u_fcmd_decoder.",
                    "u_i2c_target.")
STAGE_STATE = re.compile(r"u_input_capture\.(g_lane\[\d+\]\.u_lane\..+|u_lane_check)$"
                         r"|u_framer\.(u_pointer|u_sending|u_word|u_counter)$")


class CaseError(Exception):
    pass


def read_targets(path):
    """Protected registers of a generated target list, name to width, in list order."""
    try:
        lines = Path(path).read_text().splitlines()
    except OSError as error:
        raise CaseError(f"cannot read the upset target list {path} (build the testbench first): {error}") from None
    tables = {}
    function = None
    for line in lines:
        if line.startswith("function"):
            function = line.split("(")[0].split()[-1]
            tables[function] = {}
        elif function and TARGET_CASE.match(line):
            index, value = TARGET_CASE.match(line).groups()
            tables[function][int(index)] = value
    names = tables.get("register_name", {})
    widths = tables.get("register_width", {})
    if not names or sorted(names) != sorted(widths):
        raise CaseError(f"{path} holds no register names and widths")
    return {names[index].strip('"'): int(widths[index]) for index in sorted(names)}


def stage_controls(registers):
    """The stage control groups among the protected registers."""
    return {name: width for name, width in registers.items()
            if not name.startswith(NO_STAGE_CONTROL) and not STAGE_STATE.match(name)}


class Transfer:
    """Cycles of one I2C transfer as the block sees them."""

    def __init__(self, start):
        self.start = start
        self.restart = None
        self.commits = []
        self.fetches = []
        self.end = start


class Case:
    def __init__(self, build_name, seed, name="case"):
        self.name = name
        self.build = bae_model.Build(build_name)
        self.seed = seed
        self.random = np.random.default_rng([seed, list(bae_model.SHAPES).index(build_name)])
        self.frames = []
        self.delays = [0] * self.build.lanes
        self.enables = [1] * self.build.lanes
        self.reserved = None
        self.items = {}
        self.events = []
        self.expectations = []
        self.fcmd_phase = 0
        self.i2c_timing = FAST_PLUS_TIMING
        self.cycles = None
        self.i2c_free = 0
        self.bus_free = 0
        self.fcmd_free = 0
        self.fcmd_slipped = 0

    # Frames

    def uniform_frames(self, count):
        return [self.random.integers(0, 4096, self.build.channels) for _ in range(count)]

    def shower_frames(self, count):
        """Mostly zero frames with a few clustered deposits and some noise hits."""
        build = self.build
        rows, columns = np.mgrid[0:build.map_height, 0:build.map_width]
        frames = []
        for _ in range(count):
            energy = np.zeros((build.map_height, build.map_width))
            for _ in range(self.random.choice([0, 1, 1, 2, 3])):
                center_x = self.random.uniform(0, build.map_width - 1)
                center_y = self.random.uniform(0, build.map_height - 1)
                width = self.random.uniform(0.5, 1.2)
                peak = self.random.uniform(200, 4095)
                energy += peak * np.exp(-((columns - center_x) ** 2 + (rows - center_y) ** 2) / (2 * width * width))
            noise = self.random.random(energy.shape) < 0.04
            energy[noise] += self.random.integers(1, 40, int(noise.sum()))
            energy[energy < 12] = 0
            frames.append(np.minimum(4095, np.rint(energy)).astype(np.int64).reshape(-1))
        return frames

    def constant_frames(self, count, value):
        return [np.full(self.build.channels, value, dtype=np.int64) for _ in range(count)]

    def add_frames(self, frames):
        self.frames.extend(frames)

    def extend_frames(self, make_frames, cycle):
        """Adds frames from make_frames(count) until the lanes carry traffic up to cycle."""
        needed = -(-(cycle - FIRST_WORD_CYCLE) // bae_model.WORDS_PER_FRAME) + 1
        if needed > len(self.frames):
            self.add_frames(make_frames(needed - len(self.frames)))

    # Weight banks

    def set_item(self, bank, item, value):
        self.items[(bank, item)] = int(value) & ((1 << self.build.item_bits(item)) - 1)

    def set_bank(self, bank, calib, conv, dense, conv_shift, dense_shift):
        build = self.build
        for channel, value in enumerate(np.asarray(calib).reshape(-1)):
            self.set_item(bank, channel, value)
        for index, value in enumerate(np.asarray(conv).reshape(-1)):
            self.set_item(bank, build.conv_base + index, value)
        for index, value in enumerate(np.asarray(dense).reshape(-1)):
            self.set_item(bank, build.dense_base + index, value)
        self.set_item(bank, build.conv_shift_item, conv_shift)
        self.set_item(bank, build.dense_shift_item, dense_shift)

    @staticmethod
    def fitting_shift(values, target):
        """Smallest shift that brings the 90th percentile of values down to target."""
        values = np.asarray(values)
        values = values[values > 0]
        if values.size == 0:
            return 0
        level = np.percentile(values, 90)
        for shift in range(32):
            if bae_model.round_shift(int(level), shift) <= target:
                return shift
        return 31

    def random_bank(self, bank, calib_range=(2, 6), frames=None):
        """Random weights with shifts that keep most outputs inside their range."""
        build = self.build
        frames = self.frames if frames is None else frames
        calib = self.random.integers(calib_range[0], calib_range[1] + 1, build.channels)
        conv = self.random.integers(-32, 32, (build.filters, bae_model.TAPS))
        dense = self.random.integers(-32, 32, (build.latents, build.conv_outputs))
        samples = frames[:64] if frames else self.uniform_frames(16)
        conv_sums = [bae_model.convolve(build, bae_model.calibrate(frame, calib), conv) for frame in samples]
        conv_shift = self.fitting_shift(np.concatenate(conv_sums), 200)
        dense_sums = [bae_model.dense_layer(bae_model.requantize_conv(sums, conv_shift), dense) for sums in conv_sums]
        dense_shift = self.fitting_shift(np.abs(np.concatenate(dense_sums)), 90)
        self.set_bank(bank, calib, conv, dense, conv_shift, dense_shift)

    def extreme_bank(self, bank, conv_shift, dense_shift):
        """Weights only at the ends of their range, no calibration shift."""
        build = self.build
        conv = self.random.choice([-32, 31], (build.filters, bae_model.TAPS))
        dense = self.random.choice([-32, 31], (build.latents, build.conv_outputs))
        self.set_bank(bank, np.zeros(build.channels, dtype=np.int64), conv, dense, conv_shift, dense_shift)

    def alternating_bank(self, bank, sign, conv_shift, dense_shift):
        """Weights at the ends of their range, alternating in sign by filter and by latent, no calibration shift.

        Sign 1 gives filter 0 the weight 31 and latent 0 the weight -32, and sign -1 the other end."""
        build = self.build
        high = (np.arange(build.filters) % 2 == 0) == (sign > 0)
        conv = np.repeat(np.where(high, 31, -32)[:, None], bae_model.TAPS, axis=1)
        low = (np.arange(build.latents) % 2 == 0) == (sign > 0)
        dense = np.repeat(np.where(low, -32, 31)[:, None], build.conv_outputs, axis=1)
        self.set_bank(bank, np.zeros(build.channels, dtype=np.int64), conv, dense, conv_shift, dense_shift)

    def bank_view(self, bank):
        """Numeric configuration of a bank as the case has set it."""
        return bae_model.BankView(self.build, [self.items.get((bank, item), 0) for item in range(self.build.items)])

    # Timing estimates

    def frame_cycle(self, index, lane=0):
        """Cycle in which word 0 of frame index starts at lane's port."""
        return (FRAME_STREAM_BITS * index + self.delays[lane]) // 32 + FIRST_WORD_CYCLE

    def phase_zero(self, index):
        """Phase 0 of frame index, from the latest lane's last raw word of the frame."""
        last_bit = FRAME_STREAM_BITS * (index + 1) - 1
        return max((last_bit + delay) // 32 for delay in self.delays) + FIRST_WORD_CYCLE - bae_model.LAST_WORD_TO_PHASE0

    def first_word(self, index):
        """Cycle of the first output word of frame index."""
        return self.phase_zero(index) + bae_model.OUTPUT_START

    def traffic_end(self):
        """Cycle by which the last frame has left the output."""
        return self.frame_cycle(len(self.frames)) + max(self.delays) // 32 + bae_model.OUTPUT_START + 16

    def i2c_bytes_cycles(self, count):
        """Rough length of a transfer of count bytes, with START and STOP."""
        low, high = self.i2c_timing[:2]
        return (9 * count + 4) * (low + high)

    # Lane stream as the deserializer cuts it

    def raw_word(self, lane, cycle, delay=None):
        """Raw word at lane's port in cycle, at the lane's own delay unless another is given; the stream is
        zero outside the frame list."""
        if cycle < FIRST_WORD_CYCLE:
            return 0
        first_bit = (cycle - FIRST_WORD_CYCLE) * 32 - (self.delays[lane] if delay is None else delay)
        index, shift = divmod(first_bit, 32)
        pair = (self.stream_word(lane, index) << 32) | self.stream_word(lane, index + 1)
        return (pair >> (32 - shift)) & bae_model.WORD_MASK

    def stream_word(self, lane, index):
        if not 0 <= index < len(self.frames) * bae_model.WORDS_PER_FRAME:
            return 0
        frame, word = divmod(index, bae_model.WORDS_PER_FRAME)
        header = bae_model.START_HEADER if word == 0 else bae_model.NEXT_HEADER
        reserved = self.reserved[word] if self.reserved is not None else 0
        channel = bae_model.CHANNELS_PER_LANE * lane + 2 * word
        samples = self.frames[frame]
        return (header << 28) | (reserved << 24) | (int(samples[channel + 1]) << 12) | int(samples[channel])

    def lane_events(self, lane, first, last):
        """Lock and loss cycles of a lane that accepts its first word in cycle first."""
        if any(kind == "lane_delay" for _, kind, _ in self.events):
            raise CaseError("lane_events does not follow delay changes")
        receiver = bae_model.Lane()
        events = []
        for cycle in range(first, last):
            event = receiver.advance(self.raw_word(lane, cycle))
            if event:
                events.append((cycle, event))
        return events

    def predict_lanes(self, changes, last):
        """Runs the model on the lane streams alone up to cycle last and returns what it saw.

        changes maps a lane to its (cycle, delay) changes. The command line stays
        low and the bus idle, so no command or transfer acts."""
        scenario = SimpleNamespace(build=self.build, frames=self.frames, preloads=[], flips={},
                                   register_flips=set(), illegal_states=set(),
                                   delay_changes={lane: [cycle for cycle, _ in steps] for lane, steps in changes.items()})
        block = bae_model.Block(scenario)
        block.apply_reset(-1)
        for cycle in range(-1, last):
            words = []
            for lane in range(self.build.lanes):
                delay = self.delays[lane]
                for change, bits in changes.get(lane, []):
                    if change <= cycle:
                        delay = bits
                words.append(self.raw_word(lane, cycle, delay))
            block.advance(SimpleNamespace(lane_words=words, fcmd=0, scl=1, sda=1, address=0))
        return block.seen

    @staticmethod
    def first_after(cycle, phase_zero):
        """First cycle after cycle whose phase is phase_zero."""
        return cycle + 1 + (phase_zero - cycle - 1) % 8

    def expect(self, cycle, kind, *fields):
        """Something the model must see in cycle, so that a case stays on the cycle it tests."""
        self.expectations.append((int(cycle), kind, [str(field) for field in fields]))

    # Events

    def event(self, cycle, kind, *fields):
        if cycle < 0:
            raise ValueError(f"{kind} event before cycle 0")
        self.events.append((int(cycle), kind, [str(field) for field in fields]))

    def i2c_write(self, cycle, register, *data):
        """Queues a register write; returns the cycle by which the master is free again."""
        self.event(cycle, "i2c_write", f"0x{register:04x}", *(f"{value:02x}" for value in data))
        return self.i2c_queue(cycle, 3 + len(data))

    def i2c_read(self, cycle, register, count=1):
        self.event(cycle, "i2c_read", f"0x{register:04x}", count)
        return self.i2c_queue(cycle, 4 + count)

    def i2c_raw(self, cycle, *tokens):
        """Bus bytes of other targets: a byte ending in + has its ninth bit pulled low, S is a repeated START."""
        for token in tokens:
            if token != "S" and not re.fullmatch(r"[0-9a-f]{2}\+?", token):
                raise ValueError(f"bad I2C token {token}")
        self.event(cycle, "i2c_raw", *tokens)
        return self.i2c_queue(cycle, len(tokens))

    def lane_enable(self, cycle, mask):
        self.event(cycle, "lane_enable", f"0x{mask:x}")
        return self.i2c_queue(cycle, 4)

    def i2c_queue(self, cycle, count):
        self.i2c_free = max(cycle, self.i2c_free) + self.i2c_bytes_cycles(count)
        self.bus_free = max(self.bus_free, self.i2c_free)
        return self.i2c_free

    # Exact transfers
    # These follow the master cycle by cycle. A Transfer holds the commit
    # cycle of every byte written, the fetch cycle of every byte read and the
    # cycle in which the master is free again.

    def bus_clock(self, base, bit):
        """Cycle in which SCL falls at the pin for bit (0 = first bit after the START at base)."""
        low, high = self.i2c_timing[:2]
        return base + START_HOLD + (low + high) * bit

    def filtered_edge(self, cycle):
        """Cycle of the target's filtered SCL edge for a pin edge in cycle."""
        return cycle + FILTER_DELAY + max(0, -self.i2c_timing[3])

    def commit_delay(self, index):
        """Cycles from the START to the commit of data byte index of a write."""
        return self.filtered_edge(self.bus_clock(0, BYTE_BITS * (3 + index) + 8))

    def restart_delay(self):
        """Cycles from the START of a read to its repeated START."""
        return self.bus_clock(0, 3 * BYTE_BITS) + self.i2c_timing[0] + START_SETUP

    def fetch_delay(self, index):
        """Cycles from the START of a read to the fetch of byte index."""
        return self.filtered_edge(self.bus_clock(self.restart_delay(), BYTE_BITS * (1 + index)))

    def bus_start(self, cycle):
        if cycle < self.bus_free:
            raise ValueError(f"I2C transfer at cycle {cycle} while the master is busy until {self.bus_free}")
        return Transfer(cycle)

    def bus_stop(self, transfer, base, bits):
        transfer.end = self.bus_clock(base, bits) + self.i2c_timing[0] + STOP_SETUP + BUS_FREE + 1
        self.bus_free = transfer.end
        self.i2c_free = max(self.i2c_free, transfer.end)
        return transfer

    def write_transfer(self, cycle, register, *data, refused=None):
        """Register write; refused is the index of the data byte the target will not acknowledge."""
        transfer = self.bus_start(cycle)
        self.event(cycle, "i2c_write", f"0x{register:04x}", *(f"{value:02x}" for value in data))
        return self.write_cycles(transfer, len(data) if refused is None else refused + 1)

    def lane_enable_transfer(self, cycle, mask):
        """LANE_ENABLE write that the testbench also follows for its latency checks."""
        transfer = self.bus_start(cycle)
        self.event(cycle, "lane_enable", f"0x{mask:x}")
        return self.write_cycles(transfer, 1)

    def write_cycles(self, transfer, count):
        transfer.commits = [transfer.start + self.commit_delay(index) for index in range(count)]
        return self.bus_stop(transfer, transfer.start, BYTE_BITS * (3 + count))

    def read_transfer(self, cycle, register, count=1):
        transfer = self.bus_start(cycle)
        self.event(cycle, "i2c_read", f"0x{register:04x}", count)
        transfer.restart = cycle + self.restart_delay()
        transfer.fetches = [cycle + self.fetch_delay(index) for index in range(count)]
        return self.bus_stop(transfer, transfer.restart, BYTE_BITS * (1 + count))

    def write_at(self, commit, register, *data, refused=None):
        """Write whose first data byte commits in cycle commit."""
        return self.write_transfer(commit - self.commit_delay(0), register, *data, refused=refused)

    def read_at(self, fetch, register, count=1):
        """Read whose first byte is fetched in cycle fetch."""
        return self.read_transfer(fetch - self.fetch_delay(0), register, count)

    def fcmd(self, cycle, name):
        """Queues a fast command (a name or any code); returns the cycle of its last bit on the line."""
        if isinstance(name, int):
            name = f"0x{name:02x}"
        elif name not in FCMD_NAMES:
            raise ValueError(f"unknown fast command {name}")
        self.event(cycle, "fcmd", name)
        start = self.fcmd_boundary(cycle)
        self.fcmd_free = start + 8
        return start + 7

    def fcmd_boundary(self, cycle):
        """First free word boundary of the command line at or after cycle."""
        start = max(cycle, self.fcmd_free)
        return start + (self.fcmd_phase + self.fcmd_slipped - start) % 8

    def fcmd_slip(self, cycle, bits):
        """Delays the command line by bits; returns the first word boundary after the gap."""
        if not 1 <= bits <= 7:
            raise ValueError(f"slip of {bits} bits")
        self.event(cycle, "fcmd_slip", bits)
        start = self.fcmd_boundary(cycle)
        self.fcmd_free = start + bits
        self.fcmd_slipped += bits
        return self.fcmd_free

    def fcmd_realign(self, cycle, bits):
        """Slips the command line by bits and returns a cycle by which the decoder has locked again.

        The decoder drops its lock after eight invalid words and locks again
        after four IDLE words. The margin keeps the next command clear of both."""
        boundary = self.fcmd_slip(cycle, bits)
        return boundary + 8 * (bae_model.FCMD_UNLOCK_WORDS + bae_model.FCMD_LOCK_WORDS) + 64

    def fast_reset_hold(self, cycle, release):
        """RESET words back to back from cycle on, so that the frame path leaves reset in cycle release."""
        last = release - (bae_model.FCMD_EFFECT_DELAY + bae_model.FAST_RESET_CYCLES)
        first = self.fcmd_boundary(cycle) + 7
        if (last - first) % 8 or last < first:
            raise ValueError(f"no run of RESET words from cycle {cycle} ends the hold in cycle {release}")
        for start in range(first - 7, last, 8):
            self.fcmd(start, "RESET")
        return first

    def lane_delay(self, cycle, lane, bits):
        if not 0 <= bits <= MAX_DELAY:
            raise ValueError(f"lane delay {bits} out of range")
        self.event(cycle, "lane_delay", lane, bits)

    def reset(self, cycle, length):
        self.event(cycle, "reset", length)

    def flip(self, cycle, bank, item, copy, bit):
        self.event(cycle, "flip", bank, item, copy, bit)

    def upset(self, cycle, name, copy, bit):
        """One bit of one copy of a protected register, flipped by the testbench's injector."""
        self.event(cycle, "upset", "register", name, copy, bit)

    def upset_targets(self):
        path = os.environ.get("BAE_UPSET_TARGETS", TARGETS_PATH.format(build=self.build.name))
        return read_targets(path)

    @staticmethod
    def error(message):
        """Stops the case with a message, for a design that it cannot test."""
        raise CaseError(message)

    def stage_control_groups(self):
        """Stage control groups of the design, name to width; an error if it has none."""
        groups = stage_controls(self.upset_targets())
        if not groups:
            self.error("the upset target list holds no stage control group, so the design has no "
                       "triplicated stage controls to flip")
        return groups

    # Output

    def render(self):
        build = self.build
        cycles = self.cycles
        if cycles is None:
            last_event = max([cycle for cycle, _, _ in self.events] + [self.i2c_free, self.fcmd_free])
            cycles = max(self.traffic_end(), last_event + 200)
        lines = [f"# {self.name}, {build.name} build, seed {self.seed}",
                 f"build {build.name}",
                 f"cycles {cycles}",
                 f"fcmd_phase {self.fcmd_phase}",
                 "i2c_timing " + " ".join(str(value) for value in self.i2c_timing)]
        for lane in range(build.lanes):
            lines.append(f"lane {lane} {self.delays[lane]} {self.enables[lane]}")
        if self.reserved is not None:
            lines.append("reserved " + " ".join(f"{value:x}" for value in self.reserved))
        for (bank, item), value in sorted(self.items.items()):
            if value:
                lines.append(f"preload {bank} {item} 0x{value:x}")
        for frame in self.frames:
            lines.append("frame " + " ".join(f"{int(value):03x}" for value in frame))
        return "\n".join(lines + self.render_timed()) + "\n"

    def render_timed(self):
        """Event and expectation lines, each kind in cycle order."""
        lines = []
        for cycle, kind, fields in sorted(self.events, key=lambda entry: entry[0]):
            lines.append(" ".join(["event", str(cycle), kind] + fields))
        for cycle, kind, fields in sorted(self.expectations, key=lambda entry: entry[0]):
            lines.append(" ".join(["expect", str(cycle), kind] + fields))
        return lines


def load_case(path, prefix="case"):
    path = Path(path)
    spec = importlib.util.spec_from_file_location(f"{prefix}_{path.stem}", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def builds_of(module):
    return tuple(getattr(module, "BUILDS", ("large", "small")))


def print_runs(paths, load=load_case, all_builds=tuple(bae_model.SHAPES)):
    """Prints build/case for every build of every case. A case that cannot
    be loaded is listed in every build, where it fails."""
    for path in paths:
        try:
            builds = builds_of(load(path))
        except Exception:
            builds = all_builds
        for build_name in builds:
            print(f"{build_name}/{Path(path).stem}")
    return 0


def write_case(case_class, module, build_name, case_path, output, program):
    """Builds one case in one build and writes its scenario file; 1 if it does not build."""
    if build_name not in builds_of(module):
        print(f"{program}: {case_path} does not run in the {build_name} build")
        return 1
    case = case_class(build_name, module.SEED, Path(case_path).stem)
    try:
        module.build(case)
    except CaseError as error:
        print(f"{program}: {Path(case_path).stem}: {error}")
        return 1
    output = Path(output)
    output.parent.mkdir(parents=True, exist_ok=True)
    output.write_text(case.render())
    return 0


def main(arguments=None):
    arguments = sys.argv[1:] if arguments is None else arguments
    if arguments[:1] == ["--runs"]:
        return print_runs(arguments[1:])

    parser = argparse.ArgumentParser(description=__doc__, epilog="scenario.py --runs CASE... prints build/case for every run of the cases")
    parser.add_argument("case", help="case description (dv/tests/cases/NAME.py)")
    parser.add_argument("build", nargs="?", choices=list(bae_model.SHAPES))
    parser.add_argument("output", nargs="?", help="scenario file to write")
    parser.add_argument("--builds", action="store_true", help="print the builds the case runs in")
    options = parser.parse_args(arguments)

    module = load_case(options.case)
    if options.builds:
        print(" ".join(builds_of(module)))
        return 0
    if options.build is None or options.output is None:
        parser.error("a build and an output file are required")
    return write_case(Case, module, options.build, options.case, options.output, "scenario")


if __name__ == "__main__":
    sys.exit(main())

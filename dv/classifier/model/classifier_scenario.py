#!/usr/bin/env python3
"""Writes the scenario file of one classifier case for one build."""

import argparse
import sys
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1] / "model"))
import bae_model  # noqa: E402
import classifier_model as model  # noqa: E402
import scenario as encoder_scenario  # noqa: E402

CaseError = encoder_scenario.CaseError


class Case(encoder_scenario.Case):
    """A classifier case: link words by cycle, both banks and register accesses.

    The autoencoder's case gives the I2C transfer timing, resets and the
    shower-like frames, and its model encodes them into latents."""

    def __init__(self, build_name, seed, name="case"):
        super().__init__(build_name, seed, name)
        self.shape = model.Shape(build_name)
        self.link = {}
        self.idle_words = {}
        self.banks = [model.Bank(self.shape), model.Bank(self.shape)]
        self.encoder_views = {}
        self.link_end = 0
        self.strap = None

    # Latents

    def encoder_view(self, bank=0, calib_range=(0, 3)):
        """Autoencoder weights of one bank, drawn once from a few shower frames."""
        if bank not in self.encoder_views:
            saved = self.items
            self.items = {}
            samples = self.shower_frames(32)
            self.random_bank(bank, calib_range=calib_range, frames=samples)
            values = np.zeros(self.build.items, dtype=np.int64)
            for (_, item), value in self.items.items():
                values[item] = value
            self.items = saved
            self.encoder_views[bank] = bae_model.BankView(self.build, values)
        return self.encoder_views[bank]

    def shower_latents(self, count, bank=0):
        """Latents of shower-like frames through the autoencoder's model."""
        view = self.encoder_view(bank)
        return [bae_model.encode(self.build, view, frame) for frame in self.shower_frames(count)]

    def uniform_latents(self, count):
        return [self.random.integers(-128, 128, self.shape.features) for _ in range(count)]

    # Link words

    def frame_words(self, latents, bank=0, lane_error=0, counter=0, sync=model.SYNC, reserved=0):
        """Words of one frame. Another sync pattern or reserved bits given here are covered by
        its CRC-8, so that they are the frame's only fault."""
        bits = bae_model.frame_string(self.build, bank, lane_error, counter & 0xFFFF, latents)[:-8]
        bits[0:4] = bae_model.number_bits(sync, 4)
        bits[6:8] = bae_model.number_bits(reserved, 2)
        bits += bae_model.number_bits(bae_model.crc8(bits), 8)
        return bae_model.frame_words(self.build, bits)

    def drive(self, cycle, word, sof=0, valid=1):
        """One link cycle; a cycle driven twice is an error in the case."""
        if cycle in self.link or cycle in self.idle_words:
            raise CaseError(f"link cycle {cycle} driven twice")
        word &= self.shape.word_mask
        if valid:
            self.link[cycle] = (int(sof), word)
        else:
            self.idle_words[cycle] = (int(sof), word)
        self.link_end = max(self.link_end, cycle + 1)

    def send(self, cycle, words, sofs=None):
        """Words in consecutive cycles from cycle, the first with start of frame."""
        for index, word in enumerate(words):
            sof = (index == 0) if sofs is None else sofs[index]
            self.drive(cycle + index, word, sof)
        return cycle + len(words)

    def send_frames(self, cycle, latents_list, bank=0, gap=0, counter=0, lane_error=0):
        """Frames back to back (gap 0) or gap idle cycles apart; returns the next free cycle."""
        banks = bank if isinstance(bank, (list, tuple)) else [bank] * len(latents_list)
        for index, latents in enumerate(latents_list):
            words = self.frame_words(latents, banks[index], lane_error, counter + index)
            cycle = self.send(cycle, words) + gap
        return cycle

    def i2c_address(self, cycle, address):
        """Transfers queued after this one go to another target address."""
        self.event(cycle, "i2c_address", f"0x{address:02x}")

    # Banks

    def random_trees(self, bank, samples, trigger_fraction=0.3, index_limit=None):
        """Random trees whose thresholds come from the sample latents, so that paths vary."""
        self.banks[bank].randomize(self.random, samples, trigger_fraction, index_limit)

    def set_tree(self, bank, tree, indices, thresholds, leaves):
        for node in range(model.NODES):
            self.banks[bank].set_node(tree, node, indices[node], thresholds[node])
        self.banks[bank].set_leaves(tree, leaves)

    def model_raw_score(self, bank, latents):
        return model.raw_score(self.shape, self.banks[bank].trees(), latents)

    def path_nodes(self, bank, latents):
        """(index, threshold, feature) of every node on the path of every tree."""
        trees = self.banks[bank].trees()
        padded = list(latents) + [0] * (16 - len(latents))
        nodes = []
        for tree in range(self.shape.trees):
            node = 0
            for _ in range(model.DEPTH):
                index, threshold = int(trees.index[tree, node]), int(trees.threshold[tree, node])
                nodes.append((index, threshold, int(padded[index])))
                node = 2 * node + 1 + int(padded[index] > threshold)
        return nodes

    def render_banks(self):
        lines = []
        for bank_index, bank in enumerate(self.banks):
            for item, value in enumerate(bank.items()):
                if value:
                    lines.append(f"preload {bank_index} {item} 0x{value:02x}")
        return lines

    # Traffic

    def traffic_end(self):
        return self.link_end + model.LATENCY + 16

    def render(self):
        cycles = self.cycles
        if cycles is None:
            last_event = max([cycle for cycle, _, _ in self.events] + [self.i2c_free, 0])
            cycles = max(self.traffic_end(), last_event + 200)
        lines = [f"# {self.name}, {self.shape.name} build, seed {self.seed}",
                 f"build {self.shape.name}",
                 f"cycles {cycles}",
                 "i2c_timing " + " ".join(str(value) for value in self.i2c_timing)]
        if self.strap is not None:
            lines.append(f"i2c_strap {self.strap:02x}")
        lines += self.render_banks()
        width = self.shape.word_digits
        for cycle in sorted(set(self.link) | set(self.idle_words)):
            if cycle in self.link:
                sof, word = self.link[cycle]
                lines.append(f"link {cycle} 1 {sof} {word:0{width}x}")
            else:
                sof, word = self.idle_words[cycle]
                lines.append(f"link {cycle} 0 {sof} {word:0{width}x}")
        return "\n".join(lines + self.render_timed()) + "\n"


def load_case(path):
    return encoder_scenario.load_case(path, "classifier_case")


builds_of = encoder_scenario.builds_of


def print_runs(paths):
    return encoder_scenario.print_runs(paths, load_case, tuple(model.SHAPES))


def main(arguments=None):
    arguments = sys.argv[1:] if arguments is None else arguments
    if arguments[:1] == ["--runs"]:
        return print_runs(arguments[1:])

    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", help="case description (dv/tests/cases/classifier/NAME.py)")
    parser.add_argument("build", choices=list(model.SHAPES))
    parser.add_argument("output", help="scenario file to write")
    options = parser.parse_args(arguments)

    return encoder_scenario.write_case(Case, load_case(options.case), options.build, options.case,
                                       options.output, "classifier_scenario")


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Quick checks of the classifier model's trees, frames, receiver and registers."""

import sys
import unittest
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import classifier_model as model  # noqa: E402

SMALL = model.Shape("small")
LARGE = model.Shape("large")


def frame_words(shape, latents, bank=0, lane_error=0, counter=0):
    bits = model.bae_model.frame_string(shape.encoder, bank, lane_error, counter, latents)
    return model.bae_model.frame_words(shape.encoder, bits)


def run(block, stream, first=0, cycles=None):
    """Feeds (valid, sof, word) per cycle from cycle first; returns the decision of every cycle."""
    outputs = {}
    last = first + (cycles if cycles is not None else len(stream) + 20)
    for cycle in range(first, last):
        outputs[cycle] = block.decision()
        valid, sof, word = stream.get(cycle, (0, 0, block.shape.idle_word))
        block.advance(cycle, valid, sof, word)
    return outputs


def released_block(shape, preloads=()):
    """A block out of reset at cycle 0, so that it takes link words from cycle 2."""
    block = model.Block(shape, preloads)
    block.apply_reset(-1)
    block.advance(-1, 0, 0, 0)
    return block


class TreeTest(unittest.TestCase):
    def bank(self, shape=SMALL):
        return model.Bank(shape)

    def test_leaf_number_of_the_example_path(self):
        # Right at the root, left at node 2, right at node 5 gives leaf 5
        bank = self.bank()
        bank.set_node(0, 0, 0, -1)
        bank.set_node(0, 2, 1, 10)
        bank.set_node(0, 5, 2, -10)
        leaves = model.leaf_numbers(SMALL, bank.trees(), [0, 10, -9, 0, 0, 0, 0, 0])
        self.assertEqual(leaves[0], 5)

    def test_equal_feature_goes_left(self):
        bank = self.bank()
        for node in range(model.NODES):
            bank.set_node(0, node, 3, 7)
        self.assertEqual(model.leaf_numbers(SMALL, bank.trees(), [0, 0, 0, 7, 0, 0, 0, 0])[0], 0)
        self.assertEqual(model.leaf_numbers(SMALL, bank.trees(), [0, 0, 0, 8, 0, 0, 0, 0])[0], 7)

    def test_index_past_last_feature_reads_zero(self):
        bank = self.bank()
        for node in range(model.NODES):
            bank.set_node(0, node, 8 + node, -1)
        self.assertEqual(model.leaf_numbers(SMALL, bank.trees(), [-100] * 8)[0], 7)
        for node in range(model.NODES):
            bank.set_node(0, node, 15, 0)
        self.assertEqual(model.leaf_numbers(SMALL, bank.trees(), [100] * 8)[0], 0)

    def test_index_keeps_four_bits(self):
        bank = self.bank()
        bank.set_item(model.item_node_index(0, 0), 0xF3)
        self.assertEqual(bank.values[0], 3)
        self.assertEqual(SMALL.item_bits(0), 4)
        self.assertEqual(SMALL.item_bits(1), 8)
        self.assertEqual(SMALL.item_bits(14), 8)
        self.assertEqual(SMALL.item_bits(SMALL.bias_item), 8)

    def test_item_map(self):
        self.assertEqual((SMALL.items, SMALL.bias_item, SMALL.items_per_segment), (356, 352, 12))
        self.assertEqual((LARGE.items, LARGE.bias_item, LARGE.items_per_segment), (708, 704, 23))
        self.assertEqual(model.item_leaf(2, 5), 2 * 22 + 14 + 5)

    def test_score_saturates_both_ways(self):
        for shape in (SMALL, LARGE):
            bank = model.Bank(shape)
            for tree in range(shape.trees):
                bank.set_leaves(tree, [127] * model.LEAVES)
            bank.set_bias(32767 - 100)
            self.assertEqual(model.score(shape, bank.trees(), [0] * shape.features), 32767)
            for tree in range(shape.trees):
                bank.set_leaves(tree, [-128] * model.LEAVES)
            bank.set_bias(-32768 + 100)
            self.assertEqual(model.score(shape, bank.trees(), [0] * shape.features), -32768)
            bank.set_bias(0)
            self.assertEqual(model.raw_score(shape, bank.trees(), [0] * shape.features), -128 * shape.trees)

    def test_bias_and_threshold_bytes(self):
        bank = self.bank()
        bank.set_bias(-2)
        bank.set_threshold(0x1234)
        trees = bank.trees()
        self.assertEqual((trees.bias, trees.decision_threshold), (-2, 0x1234))
        self.assertEqual(bank.values[SMALL.bias_item:SMALL.bias_item + 4], [0xFE, 0xFF, 0x34, 0x12])


class FrameTest(unittest.TestCase):
    def test_fields_of_an_encoder_frame(self):
        latents = [-128, 127, 0, 1, -1, 5, 6, 7]
        frame = model.Frame(SMALL, 0, 0)
        frame.words = frame_words(SMALL, latents, bank=1, lane_error=1, counter=0xBEEF)
        frame.sync_error = False
        frame.complete(SMALL)
        self.assertFalse(frame.crc_error)
        self.assertEqual((frame.counter, frame.lane_error, frame.features), (0xBEEF, 1, latents))
        first = model.Frame(SMALL, 0, frame.words[0])
        self.assertEqual((first.bank, first.sync_error), (1, False))

    def test_decision_word_layout(self):
        word = model.decision_word({"valid": 1, "trigger": 0, "error": 0, "lane_error": 1, "bank": 1,
                                    "score": -1, "counter": 0x1234})
        self.assertEqual(word, (1 << 36) | (1 << 33) | (1 << 32) | (0xFFFF << 16) | 0x1234)


class ReceiverTest(unittest.TestCase):
    def setUp(self):
        self.latents = [3, -4, 5, -6, 7, -8, 9, -10]
        self.words = frame_words(SMALL, self.latents, counter=9)

    def stream(self, start, words, sofs=None):
        return {start + index: (1, int(index == 0) if sofs is None else sofs[index], word)
                for index, word in enumerate(words)}

    def test_decision_twelve_cycles_after_start(self):
        block = released_block(SMALL)
        outputs = run(block, {**self.stream(10, self.words), **self.stream(18, self.words)})
        valid = [cycle for cycle, word in outputs.items() if word >> 36]
        self.assertEqual(valid, [22, 30])
        self.assertEqual(model.decision_fields(outputs[22])["counter"], 9)

    def test_words_before_the_third_cycle_are_not_taken(self):
        block = released_block(SMALL)
        outputs = run(block, self.stream(1, self.words))
        self.assertFalse(any(word for word in outputs.values()))
        self.assertEqual(block.events, {})
        self.assertEqual(block.stray_words, 7)

    def test_reset_in_the_decision_cycle_drops_the_decision(self):
        block = released_block(SMALL)
        run(block, self.stream(10, self.words), cycles=22)
        self.assertEqual(model.decision_fields(block.decision())["valid"], 1)
        block.apply_reset(22)
        self.assertEqual(block.decision(), 0)
        self.assertEqual(block.decisions, [])
        self.assertNotIn((22, "decided"), block.seen)

    def test_bad_crc_and_bad_sync(self):
        block = released_block(SMALL)
        bad_crc = list(self.words)
        bad_crc[7] ^= 1
        bad_sync = list(self.words)
        bad_sync[0] ^= 1 << (SMALL.link_width - 1)
        outputs = run(block, {**self.stream(10, bad_crc), **self.stream(18, bad_sync)})
        error = model.decision_word({"valid": 1, "trigger": 0, "error": 1, "lane_error": 0, "bank": 0,
                                     "score": 0, "counter": 0})
        self.assertEqual((outputs[22], outputs[30]), (error, error))
        self.assertEqual(block.sticky, model.STICKY_CRC_ERROR | model.STICKY_SYNC_ERROR)
        self.assertEqual((block.frames_count, block.error_frames), (2, 2))

    def test_cuts_and_strays(self):
        block = released_block(SMALL)
        stream = self.stream(10, self.words[:3])
        stream.update(self.stream(14, self.words[1:4], sofs=[0, 0, 0]))
        stream.update(self.stream(20, self.words[:2]))
        stream.update(self.stream(22, self.words))
        stream[40] = (0, 1, self.words[0])
        outputs = run(block, stream)
        decided = {cycle: model.decision_fields(word) for cycle, word in outputs.items() if word >> 36}
        self.assertEqual(sorted(decided), [22, 32, 34])
        self.assertEqual([decided[cycle]["error"] for cycle in (22, 32, 34)], [1, 1, 0])
        self.assertEqual(block.stray_words, 3)
        self.assertEqual(block.sticky, model.STICKY_CUT_FRAME)


class RegisterTest(unittest.TestCase):
    def test_snapshot_belongs_to_the_low_byte(self):
        block = released_block(SMALL)
        block.frames_count = 0x123456FF
        self.assertEqual(block.read(model.REG_FRAMES, 5), 0xFF)
        block.raise_event(5, "decided")
        block.update_registers(5)
        self.assertEqual(block.frames_count, 0x12345700)
        self.assertEqual([block.read(model.REG_FRAMES + index, 6) for index in (1, 2, 3)], [0x56, 0x34, 0x12])

    def test_sixteen_bit_counters_saturate_and_clear_wins(self):
        block = released_block(SMALL)
        block.error_frames = 0xFFFF
        block.raise_event(5, "error_frame")
        block.update_registers(5)
        self.assertEqual(block.error_frames, 0xFFFF)
        block.write(model.REG_CLEAR, model.CLEAR_COUNTERS, 6)
        block.raise_event(6, "error_frame")
        block.raise_event(6, "decided")
        block.update_registers(6)
        self.assertEqual((block.error_frames, block.frames_count), (0, 0))

    def test_sticky_set_wins_over_clear(self):
        block = released_block(SMALL)
        block.sticky = model.STICKY_CUT_FRAME | model.STICKY_SYNC_ERROR
        block.write(model.REG_STICKY, 0xFF, 7)
        block.raise_event(7, "cut")
        block.update_registers(7)
        self.assertEqual(block.sticky, model.STICKY_CUT_FRAME)

    def test_latest_bank_refused_other_accepted(self):
        block = released_block(SMALL)
        self.assertEqual(block.write(model.REG_BANK_BASE[0] + 5, 0x11, 3), 0)
        self.assertEqual(block.write(model.REG_BANK_BASE[1] + 5, 0x11, 3), 1)
        self.assertEqual(block.write(model.REG_BANK_BASE[0] + 0xFFF, 0x11, 3), 1)
        self.assertEqual(block.requests.sticky_set, model.STICKY_WRITE_REFUSED)

    def test_bank_in_flight_and_latest_bank_step(self):
        words = frame_words(SMALL, [0] * 8, bank=1)
        stream = {10 + index: (1, int(index == 0), word) for index, word in enumerate(words)}
        block = released_block(SMALL)
        in_use = {}
        for cycle in range(0, 26):
            in_use[cycle] = (block.in_use(0, cycle), block.in_use(1, cycle), block.latest_bank)
            block.advance(cycle, *stream.get(cycle, (0, 0, SMALL.idle_word)))
        self.assertEqual(in_use[10], (True, False, 0))
        self.assertEqual(in_use[11], (True, True, 0))
        self.assertEqual(in_use[18], (True, True, 0))
        self.assertEqual(in_use[19], (False, True, 1))
        self.assertEqual(in_use[22], (False, True, 1))


class TraceTest(unittest.TestCase):
    def test_model_trace_passes_and_a_flipped_bit_fails(self):
        random = np.random.default_rng(7)
        bank = model.Bank(SMALL)
        samples = [random.integers(-128, 128, 8) for _ in range(40)]
        bank.randomize(random, samples)
        preloads = [(1, item, value) for item, value in enumerate(bank.items())]

        class Scenario:
            pass

        scenario = Scenario()
        scenario.shape = SMALL
        scenario.preloads = preloads
        scenario.flips = {}
        scenario.link = {}
        for index, latents in enumerate(samples):
            for word_index, word in enumerate(frame_words(SMALL, latents, bank=1, counter=index)):
                scenario.link[20 + 8 * index + word_index] = (1, int(word_index == 0), word)
        scenario.link_at = lambda cycle: scenario.link.get(cycle, (0, 0, SMALL.idle_word))

        reference = model.Block(SMALL, preloads)
        trace = []
        for cycle in range(-3, 400):
            line = model.TraceLine()
            line.cycle, line.reset_n = cycle, int(cycle >= 0)
            line.valid, line.sof, line.word = scenario.link_at(cycle) if cycle >= 0 else (0, 0, SMALL.idle_word)
            line.scl, line.sda, line.address = 1, 1, 0x2B
            if not line.reset_n:
                reference.apply_reset(cycle)
            line.decision, line.sda_oe = reference.decision(), reference.sda_oe()
            reference.advance(cycle, line.valid, line.sof, line.word)
            trace.append(line)
        self.assertEqual(len(reference.decisions), 40)

        _, mismatches = model.check(scenario, trace)
        self.assertEqual(mismatches, [])
        decided = next(line for line in trace if line.decision)
        decided.decision ^= 1 << 20
        _, mismatches = model.check(scenario, trace)
        self.assertEqual([(cycle, name) for cycle, name, _, _ in mismatches], [(decided.cycle, "decision")])


if __name__ == "__main__":
    unittest.main()

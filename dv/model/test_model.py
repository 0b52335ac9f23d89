"""Quick checks of the model's arithmetic, CRC, lane alignment and decoders."""

import sys
import tempfile
import unittest
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import bae_model as model  # noqa: E402


class ArithmeticTest(unittest.TestCase):
    def test_calibration_floors_and_saturates(self):
        activations = model.calibrate([0xFFF, 0x123, 0x123, 7], [0, 2, 7, 1])
        self.assertEqual(list(activations), [255, 0x48, 2, 3])

    def test_round_half_up(self):
        self.assertEqual(int(model.round_shift(5, 1)), 3)
        self.assertEqual(int(model.round_shift(-5, 1)), -2)
        self.assertEqual(int(model.round_shift(-6, 2)), -1)
        self.assertEqual(int(model.round_shift(7, 0)), 7)
        self.assertEqual(int(model.round_shift(1 << 30, 31)), 1)
        self.assertEqual(int(model.round_shift((1 << 30) - 1, 31)), 0)

    def test_requantization(self):
        self.assertEqual(list(model.requantize_conv([-7, 1000, 1023, 1021], 2)), [0, 250, 255, 255])
        self.assertEqual(list(model.requantize_latent([-300, 1000, -3, 254, 255], [0, 0, 1, 1, 1][0])),
                         [-128, 127, -3, 127, 127])
        self.assertEqual(list(model.requantize_latent([-3, 254, 255, -257], 1)), [-1, 127, 127, -128])

    def test_convolution_padding(self):
        build = model.Build("small")
        weights = np.zeros((build.filters, 9), dtype=np.int64)
        weights[0] = 1
        weights[1, 8] = 1
        weights[2, 0] = -2
        activations = np.arange(build.channels)
        result = model.convolve(build, np.ones(build.channels), weights)
        self.assertEqual(list(result[0:4]), [4, 6, 6, 9])

        # Tap (2, 2) of position (oy, ox) reads channel (2 oy + 1) * 4 + 2 ox + 1
        result = model.convolve(build, activations, weights)
        self.assertEqual(list(result[4:8]), [5, 7, 13, 15])

        # Tap (0, 0) reads the padding except at position (1, 1)
        self.assertEqual(list(result[8:12]), [0, 0, 0, -2 * 5])

    def test_large_conv_order_is_filter_major(self):
        build = model.Build("large")
        weights = np.zeros((build.filters, 9), dtype=np.int64)
        weights[3, 4] = 1
        activations = np.arange(build.channels)
        result = model.convolve(build, activations, weights)
        centre = [2 * oy * 8 + 2 * ox for oy in range(3) for ox in range(4)]
        self.assertEqual(list(result[3 * 12:4 * 12]), centre)
        self.assertEqual(int(np.abs(result).sum()), sum(centre))

    def test_dense_layer(self):
        weights = np.array([[1, -2, 3], [-32, 31, 0]])
        self.assertEqual(list(model.dense_layer([10, 20, 30], weights)), [60, 300])


class FrameTest(unittest.TestCase):
    def test_crc(self):
        self.assertEqual(model.crc8(model.number_bits(0x01, 8)), 0x07)
        self.assertEqual(model.crc8(model.number_bits(0x0100, 16)), 0x15)
        self.assertEqual(model.crc8([0] * 96), 0x00)
        check = [bit for byte in b"123456789" for bit in model.number_bits(byte, 8)]
        self.assertEqual(model.crc8(check), 0xF4)

    def test_frame_layout(self):
        build = model.Build("small")
        latents = [1, -1, 0, 0, 0, 0, 0, -128]
        bits = model.frame_string(build, 1, 1, 0x0102, latents)
        self.assertEqual(len(bits), 96)
        payload = [0xAC, 0x01, 0x02, 0x01, 0xFF, 0, 0, 0, 0, 0, 0x80]
        expected = [bit for byte in payload for bit in model.number_bits(byte, 8)]
        self.assertEqual(bits[:88], expected)
        words = model.frame_words(build, bits)
        self.assertEqual(words[0], 0xAC0)
        self.assertEqual(words[1], 0x102)
        self.assertEqual(words[2], 0x01F)
        self.assertEqual(build.idle_word, 0x500)


class LaneTest(unittest.TestCase):
    @staticmethod
    def stream(channel_value, frames):
        words = []
        for _ in range(frames):
            for index in range(model.WORDS_PER_FRAME):
                header = model.START_HEADER if index == 0 else model.NEXT_HEADER
                words.append((header << 28) | (channel_value << 12) | channel_value)
        return words

    @staticmethod
    def raw_words(words, delay):
        bits = [0] * delay + [bit for word in words for bit in model.number_bits(word, 32)]
        return [int("".join(str(bit) for bit in bits[32 * m:32 * m + 32]).ljust(32, "0"), 2)
                for m in range(len(bits) // 32)]

    def lock(self, channel_value, delay):
        """Feeds a clean stream; returns the lane and the raw words after its lock."""
        lane = model.Lane()
        raw = self.raw_words(self.stream(channel_value, 40), delay)
        for cycle, word in enumerate(raw):
            if lane.advance(word) == "lock":
                return lane, raw[cycle + 1:]
        self.fail("lane never locked")

    def follows_the_stream(self, lane, raw):
        for word in raw[:24]:
            self.assertTrue(lane.locked)
            expected = model.START_HEADER if lane.word == 0 else model.NEXT_HEADER
            self.assertEqual(lane.aligned >> 28, expected)
            lane.advance(word)

    def test_locks_at_the_true_offset(self):
        for delay in (0, 1, 13, 31):
            lane, raw = self.lock(0x3C5, delay)
            self.assertEqual(lane.offset, (32 - delay) % 32)
            self.follows_the_stream(lane, raw)

    def test_hunt_starts_with_the_first_accepted_word(self):
        lane = model.Lane()
        raw = self.raw_words(self.stream(0x3C5, 4), 0)
        events = [lane.advance(word) for word in raw]
        self.assertEqual(events.index("lock"), 2 + model.LOCK_HEADERS - 1)
        self.assertEqual(lane.offset, 0)

    def test_steady_data_never_fools_the_hunt(self):
        lane, raw = self.lock(0xA28, 5)
        self.assertEqual(lane.offset, 27)
        self.follows_the_stream(lane, raw)

        # Hunt started anywhere inside the stream, as after a fast RESET
        raw = self.raw_words(self.stream(0xA28, 40), 5)
        for start in range(1, 17):
            lane = model.Lane()
            for index, word in enumerate(raw[start:]):
                if lane.advance(word) == "lock":
                    break
            self.assertEqual(lane.offset, 27)
            self.follows_the_stream(lane, raw[start + index + 1:])


class DecoderTest(unittest.TestCase):
    def test_fast_command_lock_and_decode(self):
        decoder = model.FastCommandDecoder()
        results = []
        codes = [model.FCMD_IDLE] * 5 + [model.FCMD_RESYNC, 0x00]
        for cycle, bit in enumerate(bit for code in codes for bit in model.number_bits(code, 8)):
            result = decoder.advance(cycle, bit)
            if result:
                results.append((cycle, result))
        self.assertEqual(results, [(31, "lock"), (47, "RESYNC"), (55, "invalid")])

    def test_i2c_filter_delay(self):
        target = model.I2cTarget(None)
        levels = []
        for cycle in range(12):
            levels.append(target.scl[-1])
            target.advance(cycle, 0 if cycle >= 2 else 1, 1, 0x2A)
        self.assertEqual(levels.index(0), 2 + 7)

    def test_i2c_glitch_is_filtered(self):
        target = model.I2cTarget(None)
        for cycle in range(16):
            target.advance(cycle, 0 if cycle in (3, 4, 5, 6) else 1, 1, 0x2A)
            self.assertEqual(target.scl[-1], 1)


class Registers:
    """Register file stand-in that records accesses."""

    def __init__(self, acknowledge=1):
        self.acknowledge = acknowledge
        self.writes = []
        self.reads = []

    def write(self, address, value, cycle):
        self.writes.append((address, value))
        return self.acknowledge

    def read(self, address, cycle):
        self.reads.append(address)
        return 0xA5


class Bus:
    """Fast-mode Plus master at pin level, driving the model's target."""

    def __init__(self, target):
        self.target = target
        self.cycle = 0

    def hold(self, scl, sda, cycles):
        pulled = 0
        for _ in range(cycles):
            pulled |= self.target.sda_oe
            self.target.advance(self.cycle, scl, int(sda and not self.target.sda_oe), 0x2A)
            self.cycle += 1
        return pulled

    def start(self):
        self.hold(1, 1, 40)
        self.hold(1, 0, 17)

    def stop(self):
        self.hold(0, 0, 32)
        self.hold(1, 0, 17)
        self.hold(1, 1, 32)

    def byte(self, value):
        """Sends value; returns the acknowledge."""
        for bit in model.number_bits(value, 8):
            self.hold(0, bit, 32)
            self.hold(1, bit, 17)
        self.hold(0, 1, 32)
        return self.hold(1, 1, 17)


class I2cTest(unittest.TestCase):
    def test_refused_write_ignores_the_rest(self):
        registers = Registers(acknowledge=0)
        bus = Bus(model.I2cTarget(registers))
        bus.start()
        acks = [bus.byte(value) for value in (0x54, 0x10, 0x37, 0x11, 0x22)]
        bus.stop()
        self.assertEqual(acks, [1, 1, 1, 0, 0])
        self.assertEqual(registers.writes, [(0x1037, 0x11)])

    def test_register_high_byte_takes_effect_at_once(self):
        registers = Registers()
        bus = Bus(model.I2cTarget(registers))
        bus.start()
        for value in (0x54, 0x00, 0x13):
            bus.byte(value)
        bus.stop()

        # A transfer that stops after the high byte still moves the address
        bus.start()
        bus.byte(0x54)
        bus.byte(0x20)
        bus.stop()
        bus.start()
        bus.byte(0x55)
        bus.hold(0, 1, 32)
        self.assertEqual(registers.reads, [0x2013])


class BlockTest(unittest.TestCase):
    def block(self):
        with tempfile.TemporaryDirectory() as folder:
            path = Path(folder) / "scenario.txt"
            path.write_text("build small\ncycles 100\n")
            return model.Block(model.Scenario(path))

    @staticmethod
    def line(cycle, fcmd):
        entry = model.TraceLine()
        entry.cycle = cycle
        entry.lane_words = [0]
        entry.fcmd, entry.scl, entry.sda, entry.address = fcmd, 1, 1, 0x2A
        return entry

    def run_commands(self, block, codes):
        """Releases the block and plays command words from cycle 2; returns the cycle after the last."""
        block.apply_reset(-1)
        bits = [bit for code in codes for bit in model.number_bits(code, 8)]
        cycle = -1
        for bit in [1] * 3 + bits:
            block.advance(self.line(cycle, bit))
            cycle += 1
        return cycle

    def run_idle(self, block, end):
        """IDLE words on the command line up to cycle end."""
        while block.cycle < end:
            block.advance(self.line(block.cycle, model.number_bits(model.FCMD_IDLE, 8)[(block.cycle - 2) % 8]))

    def test_swap_waits_for_the_end_of_a_fast_reset(self):
        block = self.block()
        end = self.run_commands(block, [model.FCMD_IDLE] * 5 + [model.FCMD_RESET])
        release = end - 1 + model.FCMD_EFFECT_DELAY + model.FAST_RESET_CYCLES
        self.run_idle(block, end - 1 + model.FCMD_EFFECT_DELAY)
        block.swap_pending = 1
        self.run_idle(block, release - 1)
        self.assertEqual((block.active_bank, block.swap_pending), (0, 1))
        self.run_idle(block, release)
        self.assertEqual((block.active_bank, block.swap_pending, block.phase), (1, 0, 0))

    def test_refused_write_in_a_fast_reset_leaves_no_flag(self):
        block = self.block()
        end = self.run_commands(block, [model.FCMD_IDLE] * 5 + [model.FCMD_RESET])
        last_held = end - 1 + model.FCMD_EFFECT_DELAY + model.FAST_RESET_CYCLES - 1
        self.run_idle(block, last_held)
        self.assertEqual(block.write(0x1000, 0x01, last_held), 0)
        self.run_idle(block, last_held + 2)
        self.assertEqual(block.sticky, 0)

    def test_counter_clear_clears_the_snapshots(self):
        block = self.block()
        block.lane_errors = [0x1234]
        block.upsets = 0x0567
        block.read(model.REG_LANE_BASE, 0)
        block.read(model.REG_UPSETS, 0)
        block.update_registers(0)
        self.assertEqual(block.read(model.REG_LANE_BASE + 1, 1), 0x12)
        block.write(model.REG_CONTROL, model.CONTROL_CLEAR_COUNTERS, 1)
        block.update_registers(1)
        self.assertEqual(block.read(model.REG_LANE_BASE + 1, 2), 0)
        self.assertEqual(block.read(model.REG_UPSETS + 1, 2), 0x05)

    def test_invalid_command_word_shows_from_c_plus_4(self):
        block = self.block()
        end = self.run_commands(block, [model.FCMD_IDLE] * 5 + [0x00])
        last_bit = end - 1
        self.run_idle(block, last_bit + 3)
        self.assertEqual((block.read(model.REG_FCMD_ERRORS, block.cycle), block.sticky), (0, 0))
        self.run_idle(block, last_bit + 4)
        self.assertEqual(block.read(model.REG_FCMD_ERRORS, block.cycle), 1)
        self.assertEqual(block.sticky, model.STICKY_FCMD_INVALID)

    def test_fast_reset_clears_the_snapshot_from_c_plus_4(self):
        block = self.block()
        end = self.run_commands(block, [model.FCMD_IDLE] * 5)
        block.fcmd_errors = 0x1234
        block.read(model.REG_FCMD_ERRORS, block.cycle)
        self.run_idle(block, end + 1)
        end = self.run_commands_from(block, [model.FCMD_RESET])
        last_bit = end - 1
        self.run_idle(block, last_bit + 3)
        self.assertEqual(block.read(model.REG_FCMD_ERRORS + 1, block.cycle), 0x12)
        self.run_idle(block, last_bit + 4)
        self.assertEqual(block.read(model.REG_FCMD_ERRORS + 1, block.cycle), 0)
        self.assertEqual(block.read(model.REG_FCMD_ERRORS, block.cycle), 0)

    def run_commands_from(self, block, codes):
        """Plays command words from the next word boundary; returns the cycle after the last."""
        self.run_idle(block, block.cycle + (2 - block.cycle) % 8)
        for bit in [bit for code in codes for bit in model.number_bits(code, 8)]:
            block.advance(self.line(block.cycle, bit))
        return block.cycle

    def status_lock(self, block, cycle):
        self.run_idle(block, cycle)
        return block.read(model.REG_STATUS, cycle) >> 3 & 1

    def test_decoder_lock_shows_from_c_plus_3(self):
        block = self.block()
        last_bit = self.run_commands(block, []) + 8 * model.FCMD_LOCK_WORDS - 1
        self.assertEqual([self.status_lock(block, last_bit + delay) for delay in (1, 2, 3, 4)], [0, 0, 1, 1])
        self.assertIn((last_bit, "fcmd_lock", ()), block.seen)

        last_bit = self.run_commands_from(block, [0x00] * model.FCMD_UNLOCK_WORDS) - 1
        self.assertEqual([self.status_lock(block, last_bit + delay) for delay in (1, 2, 3, 4)], [1, 1, 0, 0])
        self.assertIn((last_bit, "fcmd_loss", ()), block.seen)

    def test_lane_lock_reports_the_next_cycle(self):
        block = self.block()
        block.apply_reset(-1)
        raw = LaneTest.raw_words(LaneTest.stream(0x3C5, 6), 0) + [0] * 12
        reported = {}
        for word in [0] * 3 + raw:
            cycle = block.cycle
            entry = self.line(cycle, 1)
            entry.lane_words = [word]
            block.advance(entry)
            reported[cycle] = block.next_lock
        lock = [cycle for cycle, kind, _ in block.seen if kind == "lock"]
        loss = [cycle for cycle, kind, _ in block.seen if kind == "loss"]
        self.assertEqual((len(lock), len(loss)), (1, 1))
        self.assertEqual((reported[lock[0] - 1], reported[lock[0]]), (0, 1))
        self.assertEqual((reported[loss[0] - 1], reported[loss[0]]), (1, 0))


if __name__ == "__main__":
    unittest.main()

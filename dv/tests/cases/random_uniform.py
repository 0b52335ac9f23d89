"""Uniformly random channel sums through one random bank, with upsets in the weight copies."""

SEED = 1101


def build(case):
    build = case.build
    case.add_frames(case.uniform_frames(300))
    case.random_bank(0)
    case.random_bank(1)

    # Flips in the active and the idle bank, away from the scrub visit of
    # their segment, which comes at cycles 2 + segment modulo 32
    for cycle, bank, item, copy, bit in ((400, 0, build.dense_base + 7, 1, 5),
                                         (611, 1, 3, 2, 0),
                                         (903, 0, build.conv_shift_item, 0, 4)):
        segment = item // build.items_per_segment
        assert (cycle - 2 - segment) % 32 not in (0, 31)
        case.flip(cycle, bank, item, copy, bit)

    # Status, counters and the upset count while the traffic runs
    free = case.i2c_read(1200, 0x0011, 1)
    free = case.i2c_read(free, 0x0020, 3)
    free = case.i2c_read(free, 0x0032, 2)
    case.extend_frames(case.uniform_frames, free + 100)

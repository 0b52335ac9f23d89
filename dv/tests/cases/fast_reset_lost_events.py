"""Command errors and refused writes whose event cycles fall just inside and just after a fast RESET."""

BUILDS = ("small",)
SEED = 6517

CONTROL = 0x0010
STICKY = 0x0012
FCMD_ERRORS = 0x0030
BANK0 = 0x1000
CLEAR_COUNTERS = 0x02
ALL_FLAGS = 0x1F
INVALID_WORD = 0x00
ERROR_DELAY = 3
LAST_BIT = 7
HOLD_END = 19

# Refused bank writes committed in the cycle before the hold, in its last
# cycle and in the first free cycle
REFUSED_DELAYS = (3, HOLD_END, HOLD_END + 1)


def read_and_clear(case, free):
    free = case.read_transfer(free, FCMD_ERRORS, 2).end
    free = case.read_transfer(free, STICKY).end
    free = case.write_transfer(free, STICKY, ALL_FLAGS).end
    return case.write_transfer(free, CONTROL, CLEAR_COUNTERS).end


def invalid_words(case, reset, count):
    """Invalid words right after a RESET word; returns the last bit of the last one."""
    last_bit = reset
    for _ in range(count):
        last_bit = case.fcmd(last_bit + 1, INVALID_WORD)
        counted = last_bit + ERROR_DELAY > reset + HOLD_END
        case.expect(last_bit + ERROR_DELAY, "fcmd_invalid")
    return last_bit, counted


def build(case):
    case.i2c_timing = (32, 17, 0, -1)
    case.fcmd_phase = 6
    case.add_frames(case.uniform_frames(200))
    case.random_bank(0)
    item = case.build.dense_base + 5
    free = 400

    # Invalid words ending in c + 8 and c + 16 are lost, the one in c + 24 counts
    reset = case.fcmd(free, "RESET")
    last_bit, counted = invalid_words(case, reset, 3)
    assert last_bit == reset + 24 and counted
    free = read_and_clear(case, last_bit + 100)

    # A second RESET in the hold restarts it, so the word of c + 24 is lost too
    reset = case.fcmd(free, "RESET")
    invalid_words(case, reset, 1)
    second = case.fcmd(reset + 1 + 8, "RESET")
    assert second == reset + 16
    last_bit, counted = invalid_words(case, second, 3)
    assert counted and last_bit == second + 24
    free = read_and_clear(case, last_bit + 100)

    # Refused writes to the active bank
    for delay in REFUSED_DELAYS:
        commit = free + case.commit_delay(0) + 200
        commit += (case.fcmd_phase + case.fcmd_slipped + LAST_BIT + delay - commit) % 8
        reset = case.fcmd(commit - delay - LAST_BIT, "RESET")
        assert reset == commit - delay
        case.expect(commit, "commit", BANK0 + item)
        free = case.write_at(commit, BANK0 + item, 0x15, refused=0).end
        free = read_and_clear(case, free)

    case.extend_frames(case.uniform_frames, free + 400)

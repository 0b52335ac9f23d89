"""Fast RESET in the middle of counter reads, with bytes fetched in cycles c + 3 and c + 4."""

BUILDS = ("small",)
SEED = 5231

FCMD_ERRORS = 0x0030
FCMD_ERRORS_HIGH = 0x0031
INVALID_WORD = 0x00
INVALID_RUN = 7
RESET_DELAY = 4
RESET_END = 20


def count_errors(case, free, count):
    """Invalid command words in runs short enough to keep the lock; returns the last bit."""
    last_bit = free
    for index in range(count):
        last_bit = case.fcmd(last_bit, INVALID_WORD)
        if index % INVALID_RUN == INVALID_RUN - 1:
            last_bit = case.fcmd(last_bit, "IDLE")
    return last_bit


def build(case):
    case.add_frames(case.uniform_frames(40))
    case.random_bank(0)
    free = 400

    # Low byte before the reset, snapshot fetched in c + 3 and c + 4. The
    # counter is past 0xFF, so a snapshot that survives reads nonzero.
    spacing = case.fetch_delay(1) - case.fetch_delay(0)
    for delay in (RESET_DELAY, RESET_DELAY - 1):
        last_bit = count_errors(case, free, 0x104)
        reset = case.fcmd(max(last_bit + spacing, free + case.fetch_delay(1)) + 16, "RESET")
        transfer = case.read_at(reset + delay - spacing, FCMD_ERRORS, 2)
        assert transfer.fetches[1] == reset + delay and transfer.fetches[0] > last_bit + 8
        case.expect(reset + delay, "fetch", FCMD_ERRORS_HIGH)
        free = max(transfer.end, reset + RESET_END)

    # Low byte fetched in c + 3 and c + 4, high byte after the reset
    for delay in (RESET_DELAY - 1, RESET_DELAY):
        last_bit = count_errors(case, free, 0x103)
        reset = case.fcmd(last_bit + case.fetch_delay(0) + 16, "RESET")
        transfer = case.read_at(reset + delay, FCMD_ERRORS, 2)
        case.expect(reset + delay, "fetch", FCMD_ERRORS)
        free = max(transfer.end, reset + RESET_END)

    free = case.read_transfer(free, FCMD_ERRORS, 2).end
    case.extend_frames(case.uniform_frames, free + 200)

"""Counter bytes fetched in the event cycle and the one after, and clears that meet an event."""

BUILDS = ("small",)
SEED = 5120

CONTROL = 0x0010
STICKY = 0x0012
LANE_ERRORS = 0x0020
FCMD_ERRORS = 0x0030
CLEAR_COUNTERS = 0x02
LANE_ERROR = 0x02
FCMD_INVALID = 0x08
INVALID_WORD = 0x00
FRAMES = 100
FCMD_ERROR_DELAY = 3
LANE_ERROR_DELAY = 8


def invalid_word(case, free, delay):
    """Invalid command word whose event cycle plus delay is an I2C access; returns its last bit."""
    last_bit = case.fcmd(free + case.fetch_delay(0) + 8, INVALID_WORD)
    case.expect(last_bit + FCMD_ERROR_DELAY, "fcmd_invalid")
    return last_bit


def lane_error_cycle(case, after):
    """A lane-error event cycle at or after cycle after, once the traffic has ended."""
    frame = max(FRAMES + 2, -(-(after - LANE_ERROR_DELAY - case.phase_zero(0)) // 8))
    event = case.phase_zero(frame) + LANE_ERROR_DELAY
    case.expect(event, "lane_error", 0)
    return event


def build(case):
    # The command word boundary is placed so that c + 3 of an invalid word is
    # also the event cycle of a lane error, and one clear meets both counters
    case.add_frames(case.uniform_frames(FRAMES))
    case.random_bank(0)
    case.fcmd_phase = (case.phase_zero(0) - 7 - FCMD_ERROR_DELAY) % 8
    free = case.phase_zero(FRAMES + 4)

    # Lane errors fetched in E and E + 1
    for delay in (0, 1):
        event = lane_error_cycle(case, free + case.fetch_delay(0))
        free = case.read_at(event + delay, LANE_ERRORS).end
        case.expect(event + delay, "fetch", LANE_ERRORS)

    # Command errors and their sticky flag fetched in c + 3 and c + 4
    for delay in (0, 1):
        for register in (FCMD_ERRORS, STICKY):
            free = case.write_transfer(free, STICKY, FCMD_INVALID).end
            event = invalid_word(case, free, delay) + FCMD_ERROR_DELAY
            free = case.read_at(event + delay, register).end
            case.expect(event + delay, "fetch", register)

    # Counter clear committed in the event cycle of both counters
    last_bit = invalid_word(case, free, 0)
    clear = last_bit + FCMD_ERROR_DELAY
    assert lane_error_cycle(case, clear) == clear
    transfer = case.write_at(clear, CONTROL, CLEAR_COUNTERS)
    case.expect(clear, "commit", CONTROL)
    free = case.read_transfer(transfer.end, FCMD_ERRORS, 2).end
    free = case.read_transfer(free, LANE_ERRORS, 2).end

    # Write-1-to-clear committed in the cycle that sets both flags
    last_bit = invalid_word(case, free, 0)
    clear = last_bit + FCMD_ERROR_DELAY
    assert lane_error_cycle(case, clear) == clear
    transfer = case.write_at(clear, STICKY, FCMD_INVALID | LANE_ERROR)
    case.expect(clear, "commit", STICKY)
    free = case.read_transfer(transfer.end, STICKY).end

    # And one cycle later, which clears the command flag
    last_bit = invalid_word(case, free, 0)
    transfer = case.write_at(last_bit + FCMD_ERROR_DELAY + 1, STICKY, FCMD_INVALID)
    free = case.read_transfer(transfer.end, STICKY).end
    case.cycles = free + 200

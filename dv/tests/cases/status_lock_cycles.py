"""STATUS fetched in c + 1 to c + 4 of the command decoder's loss of lock and of its lock."""

BUILDS = ("small",)
SEED = 6633

STATUS = 0x0011
INVALID_WORD = 0x00
LOCK_WORDS = 4
UNLOCK_WORDS = 8
MARGIN = 40


def invalid_words(case, cycle, count):
    """Invalid words back to back from the first word boundary at or after cycle; returns the last bit."""
    last_bit = cycle - 1
    for _ in range(count):
        last_bit = case.fcmd(last_bit + 1, INVALID_WORD)
    return last_bit


def build(case):
    case.fcmd_phase = 5
    case.add_frames(case.uniform_frames(40))
    case.random_bank(0)
    free = 300

    for delay in (1, 2, 3, 4):
        # Loss: the eighth invalid word ends in c
        loss = invalid_words(case, free + case.fetch_delay(0) + MARGIN, UNLOCK_WORDS)
        case.expect(loss, "fcmd_loss")
        case.expect(loss + delay, "fetch", STATUS)
        free = case.read_at(loss + delay, STATUS).end

        # Lock: the line stays invalid until four IDLE words end in c
        lock = invalid_words(case, loss + 1, (free + case.fetch_delay(0) + MARGIN - loss) // 8)
        lock += 8 * LOCK_WORDS
        case.expect(lock, "fcmd_lock")
        case.expect(lock + delay, "fetch", STATUS)
        free = case.read_at(lock + delay, STATUS).end

    case.extend_frames(case.uniform_frames, free + 400)

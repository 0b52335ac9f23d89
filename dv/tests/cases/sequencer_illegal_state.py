"""Two copies of the sequencer state flipped to an illegal encoding, in RUN and in ACQUIRE."""

SEED = 5202

STATUS = 0x0011
STICKY = 0x0012
UPSETS = 0x0032

# The state is one-hot (ACQUIRE 01, RUN 10), so the same bit flipped in two
# copies makes the vote 00 or 11
STATE = "u_sequencer.u_state"
WORDS_PER_FRAME = 8


def illegal(case, cycle, copies, bit):
    for copy in copies:
        case.upset(cycle, STATE, copy, bit)


def build(case):
    case.i2c_timing = (32, 17, 0, 2)
    case.add_frames(case.uniform_frames(400))
    case.random_bank(0)
    first_word = case.first_word(0)

    # In RUN, in the cycle before a frame's first word is due, with the
    # sequencer state read back in the following ACQUIRE cycles
    before_word = case.fetch_delay(0) + 300
    before_word += (first_word - 1 - before_word) % WORDS_PER_FRAME
    read = case.read_at(before_word + 2, STATUS)
    illegal(case, before_word, (0, 1), 0)

    # At the phase 0 of the second frame after the re-acquisition. No frame is
    # being sent then, and the one in flight drops with the frame that would
    # have started.
    frame_start = before_word + 4 + WORDS_PER_FRAME
    illegal(case, frame_start, (1, 2), 1)

    # In ACQUIRE, which reads as ACQUIRE
    illegal(case, frame_start + 3, (0, 2), 0)

    # Once more in RUN, with the state read in the cycle itself
    before_word = read.end + case.fetch_delay(0) + 100
    before_word += (first_word - 1 - before_word) % WORDS_PER_FRAME
    read = case.read_at(before_word, STATUS)
    illegal(case, before_word, (0, 2), 1)

    # Counted corrections and no re-phase
    free = case.read_transfer(read.end + 100, UPSETS, 2).end
    free = case.read_transfer(free, STICKY).end
    case.extend_frames(case.uniform_frames, free + 300)

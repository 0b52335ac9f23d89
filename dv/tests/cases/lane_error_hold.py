"""Lane-error flag in traffic: one bad frame, two in a row, and the last frame sent before a RESYNC."""

SEED = 4417
EFFECT_DELAY = 4
LANE_ERRORS = 0x0020
STICKY = 0x0012


def garble(case, index):
    # Two words of the frame arrive one bit late, so their headers are bad,
    # while the lane stays locked
    start = case.frame_cycle(index) + 3
    case.lane_delay(start, 0, 1)
    case.lane_delay(start + 2, 0, 0)


def build(case):
    case.enables = [1] + [0] * (case.build.lanes - 1)
    case.add_frames(case.uniform_frames(300))
    case.random_bank(0)

    garble(case, 60)
    garble(case, 90)
    garble(case, 91)

    # A RESYNC whose effect falls in the cycle of a frame's first output word,
    # so that frame is the last one sent and the next is dropped
    first_word = case.first_word(0)
    case.fcmd_phase = (first_word - 7 - EFFECT_DELAY) % 8
    effect = case.fcmd(case.frame_cycle(140), "RESYNC") + EFFECT_DELAY
    last_sent = (effect - first_word) // 8
    assert case.first_word(last_sent) == effect
    garble(case, last_sent)

    free = case.i2c_read(case.frame_cycle(250), LANE_ERRORS, 2)
    free = case.i2c_read(free, STICKY, 1)
    case.extend_frames(case.uniform_frames, free + 200)

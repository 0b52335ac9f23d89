"""Bad lane headers in one frame, in two frames in a row and in the last frames before a RESYNC."""

SEED = 6107

STICKY = 0x0012
LANE_ERRORS = 0x0020
LANE_ERROR = 0x02
EFFECT_DELAY = 4
LAST_BIT = 7
ERROR_DELAY = 8
FIRST_WORD = 45
WORD_END = 7


def next_frame(case, cycle):
    """First frame whose words all reach the lanes after cycle."""
    frame = 0
    while min(case.frame_cycle(frame, lane) for lane in range(case.build.lanes)) < cycle:
        frame += 1
    case.extend_frames(case.uniform_frames, case.frame_cycle(frame + 12))
    return frame


def bad_header(case, late, frame, lane, word, counted=True):
    """Marks one raw word of the lane to be sent one bit late, which spoils one header of the frame.

    The lanes sit at bit offset 0, where the aligned word is the raw word alone,
    so only that word's header and channels are spoiled."""
    late.add((lane, case.frame_cycle(frame, lane) + word))
    if counted:
        case.expect(case.phase_zero(frame) + ERROR_DELAY, "lane_error", lane)


def send_late(case, late):
    for lane, cycle in sorted(late):
        if (lane, cycle - 1) not in late:
            case.lane_delay(cycle, lane, case.delays[lane] + 1)
        if (lane, cycle + 1) not in late:
            case.lane_delay(cycle + 1, lane, case.delays[lane])


def next_phase_zero(case, cycle):
    frame = 0
    while case.phase_zero(frame) <= cycle:
        frame += 1
    return case.phase_zero(frame)


def resync_at(case, ready, frame_age):
    """Slips the command line so that a RESYNC can take effect frame_age cycles after a phase 0.

    Returns the cycle from which the command can be sent."""
    boundary = (case.phase_zero(0) + frame_age - EFFECT_DELAY - LAST_BIT) % 8
    slip = (boundary - case.fcmd_boundary(ready)) % 8
    return case.fcmd_realign(ready, slip) if slip else ready


def resync(case, frame, frame_age):
    effect = case.fcmd(case.phase_zero(frame) + frame_age - EFFECT_DELAY - LAST_BIT, "RESYNC") + EFFECT_DELAY
    assert effect == case.phase_zero(frame) + frame_age, "RESYNC off its cycle"
    return effect


def read_counters(case, free):
    free = case.read_transfer(free, LANE_ERRORS, 4 * case.build.lanes - 1).end
    free = case.read_transfer(free, STICKY).end
    return case.write_transfer(free, STICKY, LANE_ERROR).end


def build(case):
    lanes = case.build.lanes

    # Lane 0 a word ahead of the others in the large build
    case.delays = [0] if lanes == 1 else [0, 32, 32]
    case.fcmd_phase = (case.phase_zero(0) + FIRST_WORD - EFFECT_DELAY - LAST_BIT) % 8
    case.add_frames(case.uniform_frames(60))
    case.random_bank(0)
    free = read_counters(case, 400)
    late = set()

    # One bad frame, at word 7
    frame = next_frame(case, free)
    bad_header(case, late, frame, 0, WORD_END)
    free = read_counters(case, case.phase_zero(frame + 2))

    # Two bad frames in a row
    lane = 1 % lanes
    frame = next_frame(case, free)
    bad_header(case, late, frame, lane, WORD_END)
    bad_header(case, late, frame + 1, lane, 0)
    case.expect(case.phase_zero(frame + 1), "phase0")
    free = read_counters(case, case.phase_zero(frame + 3))

    # Last frame sent before a RESYNC
    lane = 2 % lanes
    frame = next_frame(case, free)
    bad_header(case, late, frame, lane, 3)
    effect = resync(case, frame, FIRST_WORD)
    case.expect(next_phase_zero(case, effect), "phase0")
    free = read_counters(case, effect + 16)

    # Last frame captured before a RESYNC. A RESYNC in P + 8 drops it without a
    # lane error, and one in P + 9 drops it after its error has counted.
    for frame_age, counted in ((ERROR_DELAY, False), (ERROR_DELAY + 1, True)):
        ready = resync_at(case, free, frame_age)
        frame = next_frame(case, ready + 8)
        bad_header(case, late, frame, 0, 0, counted)
        effect = resync(case, frame, frame_age)
        case.expect(next_phase_zero(case, effect), "phase0")
        free = read_counters(case, case.phase_zero(frame + 3))

    send_late(case, late)
    case.extend_frames(case.uniform_frames, free + 200)

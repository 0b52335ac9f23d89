"""A lane's bad headers just short of and just at both loss-of-lock rules, across and inside frame boundaries."""

SEED = 6915

STICKY = 0x0012
LANE_ERRORS = 0x0020
ALIGNED_DELAY = 2
WORD_DELAY = 32
GAP = 30

# Bad headers as (frame, word) pairs counted from the round's first frame,
# and the word at which the lane loses lock, if it does
ROUNDS = (
    (((0, 5), (0, 6), (0, 7)), None),
    (((0, 6), (0, 7), (1, 0), (1, 1)), (1, 1)),
    (((0, 0), (1, 3), (2, 7)), None),
    (((0, 2), (1, 5), (2, 0), (3, 7)), (3, 7)),
    (((0, 4), (0, 5), (0, 6), (0, 7)), (0, 7)),
    (((0, 7), (1, 0), (1, 1), (2, 4), (3, 6)), (3, 7)),
)


def build(case):
    build = case.build
    lane = 1 % build.lanes
    case.delays = [WORD_DELAY] * build.lanes
    case.add_frames(case.uniform_frames(GAP * (len(ROUNDS) + 2)))
    case.random_bank(0)

    # The lanes sit at offset 0, so a raw word sent one bit early spoils that
    # word's header alone. Early rather than late keeps the last bit of every
    # frame in its raw word, where the latency check counts from.
    late = []
    frame = GAP
    for spoiled, loss in ROUNDS:
        for index, word in spoiled:
            late.append(case.frame_cycle(frame + index, lane) + word)
        if loss:
            case.expect(case.frame_cycle(frame + loss[0], lane) + loss[1] + ALIGNED_DELAY, "lane_loss", lane)
        frame += GAP
    for cycle in late:
        if cycle - 1 not in late:
            case.lane_delay(cycle, lane, WORD_DELAY - 1)
        if cycle + 1 not in late:
            case.lane_delay(cycle + 1, lane, WORD_DELAY)

    free = case.read_transfer(case.frame_cycle(frame), LANE_ERRORS, 4 * build.lanes - 1).end
    free = case.read_transfer(free, STICKY).end
    case.extend_frames(case.uniform_frames, free + 200)

"""Frames leave the framer's buffer in order after a re-phase, a RESYNC over a full buffer and a FRAME_ZERO."""

SEED = 4418


def build(case):
    case.delays = [40] * case.build.lanes
    case.add_frames(case.uniform_frames(400))
    case.random_bank(0)
    case.random_bank(1)

    # Every lane one word early, so the marker comes one cycle before phase 0
    # and the sequencer re-phases
    for lane in range(case.build.lanes):
        case.lane_delay(case.frame_cycle(60) + 3, lane, 8)

    # A RESYNC while the buffer holds a frame of age 36, between its assembly
    # at age 30 and its send decision at age 44
    case.fcmd_phase = 1
    ready = case.frame_cycle(150)
    case.fcmd(ready, "RESYNC")

    # Then a swap and a FRAME_ZERO in traffic
    free = case.i2c_write(case.frame_cycle(200), 0x0010, 0x01)
    case.fcmd(case.frame_cycle(260) + 5, "FRAME_ZERO")
    case.extend_frames(case.uniform_frames, free + 2000)

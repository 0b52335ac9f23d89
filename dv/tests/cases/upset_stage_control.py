"""Every copy of every stage control group flipped at every phase, under shower traffic with a bank swap."""

SEED = 5303

CONTROL = 0x0010
UPSETS = 0x0032
WORDS_PER_FRAME = 8
COPIES = 3


def build(case):
    groups = case.stage_control_groups()
    case.i2c_timing = (32, 17, 0, 0)
    case.add_frames(case.shower_frames(200))
    case.random_bank(0, calib_range=(0, 3))
    case.random_bank(1, calib_range=(0, 3))

    # A counter read, a swap and a clear while the flips go on
    free = case.read_transfer(700, UPSETS, 2).end
    free = case.write_transfer(free, CONTROL, 0x01).end
    free = case.write_transfer(free, CONTROL, 0x04).end

    # One flip in every cycle. Each pass gives every group eight flips in a
    # row, one per phase, and the copies rotate, so that three passes flip
    # every copy at every phase. The passes go on until the bus is done.
    cycle = 600
    rotation = 0
    while rotation < COPIES or cycle < free:
        for name, width in groups.items():
            for phase in range(WORDS_PER_FRAME):
                case.upset(cycle, name, (phase + rotation) % COPIES, int(case.random.integers(width)))
                cycle += 1
        rotation += 1

    free = case.read_transfer(cycle + 100, UPSETS, 2).end
    case.extend_frames(case.shower_frames, free + 300)

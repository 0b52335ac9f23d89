"""rst_ni in the middle of traffic, followed by accesses in its first free cycle."""

SEED = 4212

CONTROL = 0x0010
STATUS = 0x0011
STICKY = 0x0012
LANE_ENABLE = 0x0013
FCMD_ERRORS = 0x0030
BANK1 = 0x2000
LOCK_DELAY = 20


def build(case):
    build = case.build
    lanes = build.lanes
    case.i2c_timing = (32, 17, 0, 3)
    case.fcmd_phase = 1
    case.delays = [32] * lanes
    case.add_frames(case.uniform_frames(1200))
    case.random_bank(0)
    case.random_bank(1)

    free = 300
    for delay, word in ((32, 0), (0, 1)):
        # State to clear
        free = case.write_transfer(free, CONTROL, 0x01).end
        case.fcmd(free, 0x00)

        # rst_ni while SCL is low, so the released SDA is no bus error
        read = case.read_transfer(free + 100, BANK1 + build.dense_base, 4)
        start = case.bus_clock(read.restart, 9 * 3 + 4) + 8
        start += (case.fcmd_boundary(start) + 4 - start) % 8
        case.fcmd(start - 4, "RESYNC")

        # Ignored in reset
        write = case.write_transfer(read.end, LANE_ENABLE, 0x00)
        case.fcmd(write.start, "RESET")
        for lane in range(lanes):
            case.lane_delay(start + 10, lane, delay)

        release = write.end + 50
        release += (case.fcmd_phase - release) % 8
        phase_zero = case.phase_zero(0) - (case.delays[0] - delay) // 32
        assert (release + LOCK_DELAY - phase_zero) % 8 == word
        case.reset(start, release - start)

        # Accesses in the first free cycle
        case.fcmd(release, "RESET")
        free = case.read_transfer(release, STATUS).end
        free = case.read_transfer(free, STICKY).end
        free = case.read_transfer(free, FCMD_ERRORS, 2).end
        free = case.read_transfer(free, LANE_ENABLE).end

    case.extend_frames(case.uniform_frames, free + 400)

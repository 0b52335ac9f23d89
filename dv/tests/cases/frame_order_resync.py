"""A re-phase one cycle early, then RESYNCs while frames wait in the framer's buffer, each followed by FRAME_ZERO."""

SEED = 6212

CONTROL = 0x0010
SWAP = 0x01
EFFECT_DELAY = 4
COMMAND_BITS = 8

# Ages of the youngest frame at least 31 cycles past its phase 0 in the cycle
# of the RESYNC effect. The next older frame is then 39 to 46 cycles old, so
# the ages 31 to 44 of a waiting frame, the completing frame at 45 and a frame
# being sent are all met.
WAITING_AGES = range(31, 39)


def build(case):
    lanes = case.build.lanes
    case.add_frames(case.uniform_frames(600))
    case.random_bank(0)
    case.random_bank(1)

    # The lane moves one word earlier. In the large build it is the latest lane,
    # and the other two sit at deskew 1 until the re-phase clears them.
    case.delays = [8] if lanes == 1 else [40, 8, 8]
    change = case.frame_cycle(60) + 3
    changes = {0: [(change, 0 if lanes == 1 else 8)]}
    case.lane_delay(change, 0, changes[0][0][1])
    seen = case.predict_lanes(changes, change + 400)
    rephase = min(cycle for cycle, kind, _ in seen if kind == "rephase" and cycle > change)
    assert (rephase - case.phase_zero(0)) % 8 == 7, "the re-phase is not one cycle early"
    case.expect(rephase, "rephase")
    phase_zero = rephase % 8

    # Command words aimed at the first age
    effect = case.fcmd_boundary(0) + COMMAND_BITS - 1 + EFFECT_DELAY
    case.fcmd_phase = (case.fcmd_phase + phase_zero + WAITING_AGES[0] - effect) % 8

    # A bank swap lands among the RESYNCs, so that the bank bit changes too
    ready = rephase + 200
    case.write_transfer(ready, CONTROL, SWAP)

    # RESYNC at each age, FRAME_ZERO in the next command word, and a one-bit
    # slip of the command line between them
    for age in WAITING_AGES:
        effect = case.fcmd(ready, "RESYNC") + EFFECT_DELAY
        assert (effect - phase_zero - age) % 8 == 0, "RESYNC off its phase"
        case.expect(case.first_after(effect, phase_zero), "phase0")
        case.fcmd(ready, "FRAME_ZERO")
        ready = case.fcmd_realign(effect + 100, 1)

    case.extend_frames(case.uniform_frames, ready + 300)

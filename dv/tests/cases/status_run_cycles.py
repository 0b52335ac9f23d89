"""STATUS fetched in the cycles in which the sequencer leaves RUN at a RESYNC or fast RESET and enters it again."""

BUILDS = ("small",)
SEED = 6402

STATUS = 0x0011
EFFECT_DELAY = 4
LAST_BIT = 7
MARGIN = 60


def command_fetch(case, free, name, offset):
    """Command whose effect cycle e is followed by a STATUS fetch in e + offset; returns the free cycle and e."""
    effect = case.fcmd(free + case.fetch_delay(0) + MARGIN, name) + EFFECT_DELAY
    case.expect(effect + offset, "fetch", STATUS)
    return case.read_at(effect + offset, STATUS).end, effect


def build(case):
    case.add_frames(case.uniform_frames(80))
    case.random_bank(0)
    phase_zero = case.phase_zero(0) % 8

    # RESYNC effect on a phase 0, whose marker is ignored, so RUN returns
    # with the next marker 8 cycles later
    case.fcmd_phase = (phase_zero - EFFECT_DELAY - LAST_BIT) % 8
    free = 300
    for offset in (-1, 0, 7, 8):
        free, effect = command_fetch(case, free, "RESYNC", offset)
        assert (effect - phase_zero) % 8 == 0
        case.expect(effect + 8, "phase0")

    # RESYNC effect three cycles after a phase 0, with the marker 5 cycles later
    free = case.fcmd_realign(free, 3)
    for offset in (4, 5):
        free, effect = command_fetch(case, free, "RESYNC", offset)
        assert (effect - phase_zero) % 8 == 3
        case.expect(effect + 5, "phase0")

    # Fast RESET: RUN until the hold starts
    for offset in (-1, 0):
        free, _ = command_fetch(case, free, "RESET", offset)

    case.extend_frames(case.uniform_frames, free + 400)

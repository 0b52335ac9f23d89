"""RESYNC in every cycle of an output frame, which completes while the later ones drop."""

SEED = 3808
EFFECT_DELAY = 4


def build(case):
    case.fcmd_phase = 1
    case.add_frames(case.uniform_frames(400))
    case.random_bank(0)
    first_word = case.first_word(0) % 8

    # A one-bit slip of the command line moves the next effect one cycle
    # later against the frames
    ready = 300
    positions = set()
    for step in range(8):
        effect = case.fcmd(ready, "RESYNC") + EFFECT_DELAY
        positions.add((effect - first_word) % 8)
        ready = case.fcmd_realign(effect + 100, 1)
    assert len(positions) == 8

    free = case.read_transfer(ready, 0x0012).end
    case.extend_frames(case.uniform_frames, free + 300)

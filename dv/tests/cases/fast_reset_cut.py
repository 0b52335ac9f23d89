"""Fast RESET cutting an output frame after each of its eight words, and in the idle cycle before it."""

SEED = 4010
EFFECT_DELAY = 4


def build(case):
    case.fcmd_phase = 6
    case.add_frames(case.uniform_frames(400))
    case.random_bank(0)
    case.random_bank(1)
    first_word = case.first_word(0) % 8

    # Cut after every word
    ready = 400
    cuts = set()
    for step in range(8):
        effect = case.fcmd(ready, "RESET") + EFFECT_DELAY
        cuts.add((effect - first_word) % 8)
        ready = case.fcmd_realign(effect + 150, 1)
    assert len(cuts) == 8

    # Active bank kept
    free = case.write_transfer(ready, 0x0010, 0x01).end
    case.fcmd(free + 100, "RESET")
    free = case.read_transfer(free + 300, 0x0011).end
    case.extend_frames(case.uniform_frames, free + 300)

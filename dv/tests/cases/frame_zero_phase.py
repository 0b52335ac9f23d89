"""FRAME_ZERO taking effect in every cycle of the frame slot, including phase 0 itself."""

SEED = 3909
EFFECT_DELAY = 4


def build(case):
    case.fcmd_phase = 4
    case.add_frames(case.uniform_frames(400))
    case.random_bank(0)
    phase_zero = case.phase_zero(0) % 8

    # Effect at every phase
    ready = 300
    phases = set()
    for step in range(8):
        effect = case.fcmd(ready, "FRAME_ZERO") + EFFECT_DELAY
        phases.add((effect - phase_zero) % 8)
        ready = case.fcmd_realign(effect + 60, 1)
    assert len(phases) == 8

    case.extend_frames(case.uniform_frames, ready + 300)

"""All-zero frames, which skip every multiply and still give zero latents."""

SEED = 1404


def build(case):
    case.add_frames(case.constant_frames(200, 0))
    case.random_bank(0, frames=case.uniform_frames(16))

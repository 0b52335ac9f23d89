"""CONTROL.SWAP committed at each phase, with banks that show every stage's bank in the latents."""

import numpy as np

import bae_model

SEED = 5101

CONTROL = 0x0010
STATUS = 0x0011

# The order puts the commit in the cycle before phase 0 first and last
COMMIT_PHASES = (7, 0, 1, 2, 3, 4, 5, 6, 7)


def mixed_latents(case, frame, banks, stages):
    """Latents of frame when each stage reads the bank given for it."""
    build = case.build
    views = [bae_model.BankView(build, [case.items.get((bank, item), 0) for item in range(build.items)])
             for bank in (0, 1)]
    calib, conv, dense = (views[banks[stage]] for stage in stages)
    activations = bae_model.calibrate(frame, calib.calib)
    sums = bae_model.convolve(build, activations, conv.conv)
    outputs = bae_model.requantize_conv(sums, conv.conv_shift)
    return bae_model.requantize_latent(bae_model.dense_layer(outputs, dense.dense), dense.dense_shift)


def check_visible(case, index, new):
    """A stage that kept the old bank for frame index would change its latents."""
    frame = case.frames[index]
    banks = {"new": new, "old": 1 - new}
    right = mixed_latents(case, frame, banks, ("new", "new", "new"))
    for stages in (("old", "new", "new"), ("new", "old", "new"), ("new", "new", "old")):
        if np.array_equal(right, mixed_latents(case, frame, banks, stages)):
            raise ValueError(f"frame {index}: the bank of stage {stages.index('old')} does not show")


def build(case):
    build = case.build
    case.i2c_timing = (32, 17, 0, 1)
    case.add_frames(case.uniform_frames(200))
    case.random_bank(0)
    case.random_bank(1)

    # The shifts differ too, so that each layer's shift comes from its own bank
    for item in (build.conv_shift_item, build.dense_shift_item):
        if case.items.get((0, item), 0) == case.items.get((1, item), 0):
            case.set_item(1, item, case.items.get((1, item), 0) + 1)

    phase_zero = case.phase_zero(0)
    active = 0
    free = 400
    for phase in COMMIT_PHASES:
        commit = free + case.commit_delay(0) + 60
        commit += (phase_zero + phase - commit) % 8
        free = case.write_at(commit, CONTROL, 0x01).end

        # Frame that starts at the swap's phase 0
        swap = commit + 1 + (phase_zero - commit - 1) % 8
        active = 1 - active
        case.extend_frames(case.uniform_frames, swap + 100)
        check_visible(case, (swap - phase_zero) // 8, active)

    free = case.read_transfer(free, STATUS).end
    case.extend_frames(case.uniform_frames, free + 200)

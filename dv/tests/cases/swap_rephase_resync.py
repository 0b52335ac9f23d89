"""Bank swaps that complete at a re-phase, before a RESYNC with frames of both banks in flight, and at a RESYNC."""

SEED = 6313

CONTROL = 0x0010
STATUS = 0x0011
STICKY = 0x0012
BANK_BASE = (0x1000, 0x2000)
SWAP = 0x01
EFFECT_DELAY = 4
COMMAND_BITS = 8

# RESYNC effect after the swap's phase 0. At 13 cycles the two new-bank frames
# and the old-bank frames up to 37 cycles old are dropped, and the old-bank
# frame whose first word is due in the effect cycle completes.
BOTH_BANKS_AGE = 13


def swap_at(case, commit):
    transfer = case.write_at(commit, CONTROL, SWAP)
    case.expect(commit, "commit", CONTROL)
    return transfer.end


def write_old_bank(case, free, bank, item, value):
    """Item write to the bank that has just stopped being active, as early as the bus allows."""
    free = case.write_transfer(free, BANK_BASE[bank] + item, value).end
    free = case.read_transfer(free, BANK_BASE[bank] + item).end
    return case.read_transfer(free, STICKY).end


def build(case):
    build = case.build
    lanes = build.lanes
    case.add_frames(case.uniform_frames(900))

    # Two banks whose shifts differ as well
    case.random_bank(0)
    case.random_bank(1)
    for item in (build.conv_shift_item, build.dense_shift_item):
        if case.items.get((0, item), 0) == case.items.get((1, item), 0):
            case.set_item(1, item, case.items.get((1, item), 0) + 1)
    item = build.dense_base + 3

    # The latest lane moves one word earlier, late enough in the run that the
    # swap request can commit in the cycle before the re-phase
    case.delays = [8] if lanes == 1 else [40, 8, 8]
    change = case.frame_cycle(260) + 3
    changes = {0: [(change, 0 if lanes == 1 else 8)]}
    case.lane_delay(change, 0, changes[0][0][1])
    seen = case.predict_lanes(changes, change + 400)
    rephase = min(cycle for cycle, kind, _ in seen if kind == "rephase" and cycle > change)
    assert (rephase - case.phase_zero(0)) % 8 == 7, "the re-phase is not one cycle early"
    case.expect(rephase, "rephase")
    case.expect(rephase, "phase0")
    phase_zero = rephase % 8
    case.fcmd_phase = (phase_zero + BOTH_BANKS_AGE - EFFECT_DELAY - COMMAND_BITS + 1) % 8

    # Swap at the re-phase, requested in the cycle before it
    free = swap_at(case, rephase - 1)
    free = write_old_bank(case, free, 0, item, 0x2A)

    # Swap, then a RESYNC with frames of both banks in flight
    swap = case.first_after(free + case.commit_delay(0) + 8, phase_zero)
    free = swap_at(case, swap - 1)
    case.expect(swap, "phase0")
    effect = case.fcmd(swap + BOTH_BANKS_AGE - EFFECT_DELAY - COMMAND_BITS + 1, "RESYNC") + EFFECT_DELAY
    assert effect == swap + BOTH_BANKS_AGE, "RESYNC off its cycle"
    case.expect(case.first_after(effect, phase_zero), "phase0")
    free = write_old_bank(case, free, 1, item, 0x15)

    # Swap in the cycle of a RESYNC effect at phase 0, so it completes in ACQUIRE
    ready = case.fcmd_realign(effect + 100, -BOTH_BANKS_AGE % 8)
    swap = case.first_after(max(free + case.commit_delay(0), ready + COMMAND_BITS + EFFECT_DELAY) + 8, phase_zero)
    free = swap_at(case, swap - 1)
    effect = case.fcmd(swap - EFFECT_DELAY - COMMAND_BITS + 1, "RESYNC") + EFFECT_DELAY
    assert effect == swap, "RESYNC off its cycle"
    case.expect(swap + 8, "phase0")
    free = write_old_bank(case, free, 0, item, 0x31)

    # Back to bank 0, so that frames also use its last written weight
    free = case.write_transfer(free, CONTROL, SWAP).end
    free = case.read_transfer(free, STATUS).end
    case.extend_frames(case.uniform_frames, free + 300)

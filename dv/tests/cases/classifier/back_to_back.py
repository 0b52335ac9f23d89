"""Shower-like frames at full rate on both banks, with random trees and the counters read."""

SEED = 5101

ID = 0x0000
CONTROL = 0x0010
UNMAPPED = 0x3000
FRAMES = 0x0020
TRIGGERS = 0x0024


def build(case):
    samples = case.shower_latents(200)
    case.random_trees(0, samples)
    case.random_trees(1, samples)

    # Triggering on, then runs of frames that switch banks as encoder swaps would
    free = case.write_transfer(8, CONTROL, 0x01).end
    cycle = free
    latents = case.shower_latents(240)
    banks = [0] * 60 + [1] * 60 + [0, 1] * 30 + [1] * 30 + [0] * 30
    cycle = case.send_frames(cycle, latents, bank=banks, counter=0xFFF0)

    free = case.read_transfer(max(free, cycle + 40), FRAMES, 4).end
    free = case.read_transfer(free, TRIGGERS, 4).end

    # Identification and build registers, and two unmapped addresses
    free = case.read_transfer(free, ID, 8).end
    case.read_transfer(free, UNMAPPED, 1)

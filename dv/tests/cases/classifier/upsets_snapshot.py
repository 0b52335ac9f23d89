"""UPSETS past 255: the high byte comes from the snapshot of the last low-byte read, and a write with bit 1 set to another register leaves the counter alone."""

SEED = 5121
BUILDS = ("small",)

STICKY = 0x0012
FRAMES = 0x0020
UPSETS = 0x0034
SCRUB_PERIOD = 32


def build(case):
    shape = case.shape
    per_segment = shape.items_per_segment
    segments = -(-shape.items // per_segment)

    # Reads: both bytes once the count is past 255, a write of 0x02 to
    # STICKY, a read of another register, then the high byte alone
    first = case.read_transfer(600, UPSETS, 2).end
    free = case.write_transfer(first, STICKY, 0x02).end
    free = case.read_transfer(free, FRAMES, 1).end
    last = case.read_transfer(free, UPSETS + 1, 1).end
    case.read_transfer(last, UPSETS, 2)

    # One correction in nearly every cycle: each flip lands 16 cycles before
    # the scrubber visits its segment, which it does in the cycles 2 + i mod
    # 32 after a release in cycle 0
    for cycle in range(100, last):
        segment = (cycle + 16 - 2) % SCRUB_PERIOD
        if segment < segments:
            case.flip(cycle, 1, segment * per_segment, cycle % 3, 0)

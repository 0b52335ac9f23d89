"""A weight copy flip in every scrub cycle until UPSETS stops at 0xFFFF, then CLEAR_UPSETS returns it to 0."""

BUILDS = ("small",)
SEED = 4818

CONTROL = 0x0010
CLEAR_UPSETS = 0x04
UPSETS = 0x0032
SEGMENTS = 32
FIRST_SCRUB = 2
MAXIMUM = 0xFFFF
QUIET = 8

# Counts at which UPSETS is read, just below the maximum and well past it, and
# the count at the clear. A read takes about 2,800 cycles, which count too.
START = 300
BELOW_MAXIMUM = 0xFF00
PAST_MAXIMUM = MAXIMUM + 0x1000
CLEAR_AT = MAXIMUM + 0x2000
AFTER_CLEAR = 5


class Flips:
    """One flip per cycle into the segment that the scrubber visits in that cycle, so each one counts."""

    def __init__(self, case, cycle):
        self.case = case
        self.cycle = cycle
        self.count = 0
        self.quiet = []

    def counts(self, cycle):
        build = self.case.build
        segment = (cycle - FIRST_SCRUB) % SEGMENTS
        return segment * build.items_per_segment < build.items and \
            not any(abs(cycle - fetch) <= QUIET for fetch in self.quiet)

    def flip(self, cycle):
        build = self.case.build
        segment = (cycle - FIRST_SCRUB) % SEGMENTS
        first = segment * build.items_per_segment
        items = min(build.items_per_segment, build.items - first)
        item = first + (cycle // SEGMENTS) % items
        self.case.flip(cycle, cycle % 2, item, cycle % 3, cycle % build.item_bits(item))
        self.count += 1

    def run_until(self, cycle):
        """Flips in every counting cycle before cycle."""
        for flip_cycle in range(self.cycle, cycle):
            if self.counts(flip_cycle):
                self.flip(flip_cycle)
        self.cycle = max(self.cycle, cycle)

    def cycle_of(self, count):
        """First cycle after the flip that brings the counter to count."""
        cycle = self.cycle
        remaining = count - self.count
        while remaining > 0:
            remaining -= self.counts(cycle)
            cycle += 1
        return cycle

    def read(self, count):
        """Reads UPSETS once count flips have been made; returns the count at the low-byte fetch."""
        fetch = self.cycle_of(count) + QUIET + 1
        read = self.case.read_at(fetch, UPSETS, 2)
        self.quiet.extend(read.fetches)
        self.run_until(fetch)
        fetched = self.count
        self.run_until(read.end)
        return fetched


def build(case):
    case.random_bank(0, frames=case.uniform_frames(16))
    case.random_bank(1, frames=case.uniform_frames(16))
    flips = Flips(case, START)

    # Counting up to the maximum and past it
    assert BELOW_MAXIMUM <= flips.read(BELOW_MAXIMUM) < MAXIMUM
    assert flips.read(PAST_MAXIMUM) >= PAST_MAXIMUM

    # Clear in a counting cycle at the maximum, which leaves 0
    commit = flips.cycle_of(CLEAR_AT)
    while not flips.counts(commit):
        commit += 1
    clear = case.write_at(commit, CONTROL, CLEAR_UPSETS)
    flips.run_until(commit + 1)
    assert flips.count > CLEAR_AT

    # Zero after the clear, then a few new counts
    free = case.read_transfer(clear.end + 50, UPSETS, 2).end
    flips.cycle = free + 50
    flips.run_until(flips.cycle_of(flips.count + AFTER_CLEAR))
    free = case.read_transfer(flips.cycle + 50, UPSETS, 2).end

    case.extend_frames(case.uniform_frames, free + 100)

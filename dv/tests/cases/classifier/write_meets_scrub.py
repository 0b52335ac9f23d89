"""Item writes that meet the scrubber or a flipped copy in their segment."""

SEED = 5119
BUILDS = ("small",)

UPSETS = 0x0034
BANK1 = 0x2000


def build(case):
    shape = case.shape
    per_segment = shape.items_per_segment
    samples = case.shower_latents(40)
    case.random_trees(0, samples)
    case.random_trees(1, samples)
    free = 20

    def visit_offset(item, commit):
        """Cycles from the last scrub visit of the item's segment to commit (release in cycle 0)."""
        return (commit - 2 - item // per_segment) % 32

    def write(item, flipped, flip_bit, since_visit, value):
        """Write of item committed since_visit (0 or 4 to 31) cycles after a scrub visit of its
        segment, with a copy of item flipped 3 cycles before the commit unless flipped is None."""
        nonlocal free
        commit = free + case.commit_delay(0) + 50
        commit += (since_visit - visit_offset(item, commit)) % 32
        if flipped is not None:
            case.flip(commit - 3, 1, flipped, 1, flip_bit)
            case.expect(commit, "upset")
        transfer = case.write_at(commit, BANK1 + item, value)
        case.expect(commit, "commit", BANK1 + item)
        free = transfer.end

    # A write to another item of a segment with a flipped copy corrects it;
    # a write in the scrub cycle of such a segment counts one upset; a write
    # over the flipped item itself; a write in a scrub cycle with no flip
    write(3 * per_segment + 1, 3 * per_segment, 1, 10, 0x21)
    write(4 * per_segment + 2, 4 * per_segment + 5, 0, 0, 0x22)
    write(5 * per_segment + 3, 5 * per_segment + 3, 2, 7, 0x23)
    write(6 * per_segment, None, 0, 0, 0x24)

    free = case.read_transfer(free, UPSETS, 2).end
    free = case.read_transfer(free, BANK1 + 3 * per_segment, 4 * per_segment).end
    case.send_frames(free, samples, bank=[0, 1] * 20)

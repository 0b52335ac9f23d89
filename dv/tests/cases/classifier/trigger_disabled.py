"""Cleared banks after reset score 0 against 0 and never trigger until triggering is enabled."""

SEED = 5108
BUILDS = ("small",)

CONTROL = 0x0010
TRIGGERS = 0x0024
FRAMES = 0x0020


def build(case):
    latents = iter(case.shower_latents(400))
    counter = iter(range(0x10000))

    def send(cycle, count, bank=0):
        return case.send_frames(cycle, [next(latents) for _ in range(count)], bank=bank, counter=next(counter))

    # No preload: every frame scores 0 against a threshold of 0
    cycle = send(2, 30)
    cycle = send(cycle, 10, bank=1)
    free = case.read_transfer(cycle, TRIGGERS, 4).end

    # A CONTROL write commits in cycle C. The frame whose cycle W + 4 is C
    # keeps the old enable, and one whose W + 4 is C + 1 gets the new one.
    # Each change is tried at both boundaries, with frames back to back.
    for enable, offset in ((1, -11), (0, -10), (1, -10), (0, -11)):
        commit = free + case.commit_delay(0) + 100
        transfer = case.write_at(commit, CONTROL, enable)
        case.expect(commit, "commit", CONTROL)
        send(commit + offset - 16, 5)
        free = case.read_transfer(transfer.end, CONTROL).end

    # Enabled, then rst_ni in traffic clears the enable
    free = case.write_transfer(free, CONTROL, 0x01).end
    cycle = send(free, 20)
    case.reset(cycle - 30, 5)
    cycle = send(cycle + 40, 20)
    free = case.read_transfer(cycle, CONTROL).end
    free = case.read_transfer(free, FRAMES, 4).end
    free = case.read_transfer(free, TRIGGERS, 4).end
    send(free, 10)

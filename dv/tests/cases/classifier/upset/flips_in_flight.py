"""A flip in every bit of every copy of the sequencer and receiver state while good, failed and cut frames are in flight."""

SEED = 6223

SEQUENCER = ("u_decision_sequencer.u_state", "u_decision_sequencer.u_fields", "u_decision_sequencer.u_far")
RECEIVER = ("u_link_receiver.u_control", "u_link_receiver.u_frame")
COPIES = 3
START_TO_DECISION = 12
LAST_WORD = 7

CONTROL = 0x0010
STICKY = 0x0012
FRAMES = 0x0020
ERROR_FRAMES = 0x0030
UPSETS = 0x0034
TRIGGER_ENABLE = 0x01

FAULTS = ["none"] * 4 + ["sync", "crc", "valid", "sof"]


def build(case):
    samples = case.shower_latents(100)
    case.random_trees(0, samples, trigger_fraction=0.4)
    case.random_trees(1, samples, trigger_fraction=0.4)
    case.write_transfer(8, CONTROL, TRIGGER_ENABLE)


def upsets(case, targets):
    """One frame per flip. A frame's sequencer flip falls on one of its cycles from the last word
    to the decision, and its receiver flip on one of its words, and the frames rotate through the
    faults."""
    shape = case.shape
    random = case.random
    for name in SEQUENCER + RECEIVER:
        if name not in targets:
            case.error(f"the upset target list has no register {name}")
    sequencer = [(name, copy, bit) for name in SEQUENCER for copy in range(COPIES)
                 for bit in range(targets.get(name, 0))]
    receiver = [(name, copy, bit) for name in RECEIVER for copy in range(COPIES)
                for bit in range(targets.get(name, 0))]
    latents = case.shower_latents(len(sequencer))

    requests = []
    cycle = 2000
    for index, features in enumerate(latents):
        start = cycle
        words = case.frame_words(features, index % 2, 0, index)
        fault = FAULTS[index % len(FAULTS)]
        if fault == "sync":
            words[0] ^= 1 << (shape.link_width - 1)
        elif fault == "crc":
            words[int(random.integers(0, 8))] ^= 1 << int(random.integers(0, shape.link_width))
        if fault == "valid":
            cycle = case.send(cycle, words[:1 + index % LAST_WORD]) + 1
        elif fault == "sof":
            cycle = case.send(cycle, words[:1 + index % LAST_WORD])
        else:
            cycle = case.send(cycle, words)
        cycle += int(random.choice([0, 0, 0, 1, 3]))

        name, copy, bit = sequencer[index]
        requests.append((start + LAST_WORD + index % (START_TO_DECISION - LAST_WORD + 1),
                         f"register {name} {copy} {bit}"))
        name, copy, bit = receiver[index % len(receiver)]
        requests.append((start + index % (LAST_WORD + 1), f"register {name} {copy} {bit}"))

    # Flips in one cycle count once, and a receiver flip may share its cycle
    # with the sequencer flip of the frame before
    free = case.read_transfer(cycle + 50, UPSETS, 2).end
    free = case.read_transfer(free, FRAMES, 4).end
    free = case.read_transfer(free, ERROR_FRAMES, 2).end
    case.read_transfer(free, STICKY)
    return requests

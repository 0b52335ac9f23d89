"""Flips in every bit of every copy of the decision sequencer state, each in the cycle of a frame's last word or one of the five that follow up to its decision, and of the link receiver state in every word of a frame."""

SEED = 6317
BUILDS = ("small",)

SEQUENCER = ("u_decision_sequencer.u_state", "u_decision_sequencer.u_fields", "u_decision_sequencer.u_far")
RECEIVER = ("u_link_receiver.u_control", "u_link_receiver.u_frame")
FIRST_FRAME = 40
LAST_WORD = 7
LATENCY = 5
COPIES = 3

CONTROL = 0x0010
FRAMES = 0x0020
UPSETS = 0x0034
TRIGGER_ENABLE = 0x01


def build(encoder, classifier):
    encoder.add_frames(encoder.shower_frames(100))
    encoder.random_bank(0, calib_range=(0, 3))
    classifier.matching_trees(0, encoder.frames)
    classifier.write(100, CONTROL, TRIGGER_ENABLE)


def upsets(encoder, classifier, targets):
    """One flip per frame, from the last word to the decision cycle for the sequencer and in one of
    the frame's words for the receiver, then UPSETS and FRAMES read."""
    requests = []
    frame = FIRST_FRAME
    registers = [(name, range(LATENCY + 1)) for name in SEQUENCER]
    registers += [(name, range(-LAST_WORD, 1)) for name in RECEIVER]
    for name, offsets in registers:
        if name not in targets:
            encoder.error(f"the upset target list has no register {name}")
            continue
        for offset in offsets:
            for copy in range(COPIES):
                for bit in range(targets[name]):
                    requests.append((encoder.first_word(frame) + LAST_WORD + offset, f"register {name} {copy} {bit}"))
                    frame += 1

    free = classifier.read(encoder.first_word(frame + 4), UPSETS, 2)
    free = classifier.read(free, FRAMES, 4)
    encoder.extend_frames(encoder.shower_frames, free + 100)
    return requests

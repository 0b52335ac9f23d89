"""The autoencoder's top drives the classifier: matching weights and trees in bank 1 of both, then an autoencoder swap in shower traffic."""

SEED = 7310
BUILDS = ("small",)

# The checker asks for consecutive frames of both banks, each scored
# differently by the other bank's trees
BANK_CHANGE = True

# Autoencoder registers
ENCODER_CONTROL = 0x0010
ENCODER_SWAP = 0x01

# Classifier registers
CONTROL = 0x0010
STATUS = 0x0011
STICKY = 0x0012
FRAMES = 0x0020
TRIGGERS = 0x0024
BANK_BASE = (0x1000, 0x2000)
TRIGGER_ENABLE = 0x01

# Frames of each bank decided after the swap before the counters are read
SETTLE = 1200


def build(encoder, classifier):
    shape = classifier.shape
    encoder.add_frames(encoder.shower_frames(400))
    encoder.random_bank(0, calib_range=(0, 3))
    encoder.random_bank(1, calib_range=(0, 3))

    # Trees for the latents of each encoder bank. The bias and decision
    # threshold of bank 1 go over the bus while bank 0 is the latest bank.
    classifier.matching_trees(0, encoder.frames[:200])
    classifier.matching_trees(1, encoder.frames[200:])
    bank = classifier.banks[1].items()
    tail = range(shape.bias_item, shape.items)
    classifier.leave_out(1, tail)
    free = classifier.write(100, BANK_BASE[1] + shape.bias_item, *(bank[item] for item in tail))
    free = classifier.write(free, CONTROL, TRIGGER_ENABLE)
    free = classifier.read(free, STATUS)

    # The autoencoder swaps in traffic, so the frames that follow name bank 1
    swap = encoder.write_transfer(free + 37, ENCODER_CONTROL, ENCODER_SWAP).end

    # Bank 0 is free again once its frames have left
    free = classifier.read(swap + SETTLE, STATUS)
    free = classifier.read(free, FRAMES, 4)
    free = classifier.read(free, TRIGGERS, 4)
    free = classifier.read(free, STICKY)
    encoder.extend_frames(encoder.shower_frames, free + 100)

"""A random flip every 200 cycles into a copy of every protected group of the classifier, in shower traffic with an autoencoder swap."""

SEED = 6203
BUILDS = ("small",)

# Every register and every segment that stores bits is flipped at least
# once: registers and segments take turns, and the 60 segments of the small
# build need 120 flips
UPSET_PERIOD = 200
LAST_FLIP = 26000

ENCODER_CONTROL = 0x0010
ENCODER_SWAP = 0x01
CONTROL = 0x0010
STATUS = 0x0011
FRAMES = 0x0020
UPSETS = 0x0034
TRIGGER_ENABLE = 0x01


def build(encoder, classifier):
    encoder.add_frames(encoder.shower_frames(400))
    encoder.random_bank(0, calib_range=(0, 3))
    encoder.random_bank(1, calib_range=(0, 3))
    classifier.matching_trees(0, encoder.frames[:200])
    classifier.matching_trees(1, encoder.frames[200:])

    free = classifier.write(100, CONTROL, TRIGGER_ENABLE)
    free = classifier.read(free + 2000, UPSETS, 2)
    swap = encoder.write_transfer(9000, ENCODER_CONTROL, ENCODER_SWAP).end
    free = classifier.read(max(free, swap + 400), STATUS)
    free = classifier.read(free + 4000, FRAMES, 4)
    free = classifier.read(max(free, LAST_FLIP), UPSETS, 2)
    encoder.extend_frames(encoder.shower_frames, free + 100)

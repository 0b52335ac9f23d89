"""Every channel at 0xFFF through weights at the ends of their range."""

SEED = 1303


def build(case):
    case.add_frames(case.constant_frames(100, 0xFFF))

    # Bank 0 saturates the conv layer and part of the latents, bank 1 rounds
    # the conv sums by 3 bits and saturates every latent.
    case.extreme_bank(0, conv_shift=0, dense_shift=11)
    case.extreme_bank(1, conv_shift=3, dense_shift=0)

    free = case.i2c_write(400, 0x0010, 0x01)
    case.extend_frames(lambda count: case.constant_frames(count, 0xFFF), free + 400)

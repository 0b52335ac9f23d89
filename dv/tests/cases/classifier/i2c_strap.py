"""Another target address on the strap pins: the target answers it and no address one bit away, nor 0x2B."""

SEED = 5132
BUILDS = ("small",)

ID = 0x0000
CONTROL = 0x0010
FRAMES = 0x0020
STRAP = 0x55


def build(case):
    samples = case.shower_latents(60)
    case.random_trees(0, samples)
    case.strap = STRAP

    # Every neighbour of the strap address, the default address, the
    # autoencoder's and the general call first, each with a write and a read
    free = 8
    case.send_frames(100, samples[:40], bank=0)
    for address in [STRAP ^ (1 << bit) for bit in range(7)] + [0x2B, 0x2A, 0x00]:
        case.i2c_address(free, address)
        free = case.write_transfer(free, CONTROL, 0x01).end
        free = case.read_transfer(free, ID, 2).end

    # Then the strap address itself
    case.i2c_address(free, STRAP)
    free = case.read_transfer(free, CONTROL).end
    free = case.write_transfer(free, CONTROL, 0x01).end
    free = case.read_transfer(free, ID, 2).end
    free = case.read_transfer(free, FRAMES, 4).end
    case.send_frames(free, samples[40:], bank=0, counter=40)

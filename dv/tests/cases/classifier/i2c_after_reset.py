"""I2C transfers that start in the first cycles after rst_ni is released, and one started in reset."""

SEED = 5111
BUILDS = ("small",)

CONTROL = 0x0010
ID = 0x0000
BANK1 = 0x2000


def build(case):
    samples = case.shower_latents(40)
    case.random_trees(1, samples)
    cycle = 100

    # A START in reset, with SDA still low when it ends, and transfers from
    # R, R + 1 and R + 2, each with traffic on the link
    for offset in (-3, 0, 1, 2):
        case.reset(cycle, 6)
        released = cycle + 6
        free = case.write_transfer(released + offset, CONTROL, 0x01).end
        free = case.read_transfer(free, CONTROL).end
        case.send_frames(released + 2, samples[:20], bank=1)
        cycle = free + 100

    # Reads and a bank write from R
    case.reset(cycle, 3)
    released = cycle + 3
    free = case.read_transfer(released, ID, 2).end
    free = case.write_transfer(free, BANK1 + 4, 0x5A).end
    free = case.read_transfer(free, BANK1 + 4).end
    case.reset(free + 10, 3)
    free = case.write_transfer(free + 13, BANK1 + 4, 0x5A, 0x5B).end
    free = case.read_transfer(free, BANK1 + 4, 2).end

    # Transfers to the autoencoder's address and to the general call address
    # are not answered, and leave the registers alone
    for address in (0x2A, 0x00, 0x2B):
        case.i2c_address(free, address)
        free = case.write_transfer(free, CONTROL, 0x00).end
        free = case.read_transfer(free, ID, 1).end
    case.read_transfer(free, CONTROL)

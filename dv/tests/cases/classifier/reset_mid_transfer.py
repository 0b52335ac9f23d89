"""rst_ni while the target pulls SDA low for an acknowledge or a read bit, and while a data byte comes in, with link traffic and the registers read afterwards."""

SEED = 5131
BUILDS = ("small",)

ID = 0x0000
CONTROL = 0x0010
FRAMES = 0x0020
RESET_CYCLES = 3

# Bits counted from the START (address 0 to 7, acknowledge 8, register
# address bytes up to 26, data from 27). A reset lands this many cycles after
# the SCL fall that starts its bit, while SCL is still low and well before
# the next rise, so that the master's SDA checks hold.
INTO_BIT = 14
ADDRESS_ACK = 8
FIRST_DATA_BIT = 27
DATA_ACK = 35
READ_DATA_BIT_1 = 10


def build(case):
    samples = case.shower_latents(200)
    case.random_trees(0, samples)
    latents = iter(samples)
    free = case.write_transfer(8, CONTROL, 0x01).end

    def reset_in(base, bit):
        reset = case.bus_clock(base, bit) + INTO_BIT
        case.reset(reset, RESET_CYCLES)
        case.send_frames(reset + RESET_CYCLES + 2, [next(latents) for _ in range(6)])

    # The address acknowledge of a read, and the second bit of ID (0)
    start = free + 100
    case.send_frames(start, [next(latents) for _ in range(6)])
    transfer = case.read_transfer(start, ID, 2)
    reset_in(start, ADDRESS_ACK)
    free = case.read_transfer(transfer.end, ID, 2).end

    start = free + 100
    transfer = case.read_transfer(start, ID, 2)
    reset_in(transfer.restart, READ_DATA_BIT_1)
    free = case.read_transfer(transfer.end, ID, 2).end

    # A CONTROL write cut in its data byte, and one cut in the acknowledge
    # after its commit
    for bit in (FIRST_DATA_BIT + 4, DATA_ACK):
        free = case.write_transfer(free, CONTROL, 0x01).end
        start = free + 100
        transfer = case.write_transfer(start, CONTROL, 0x01)
        reset_in(start, bit)
        free = case.read_transfer(transfer.end, CONTROL).end
        free = case.read_transfer(free, FRAMES, 1).end

"""Register addresses that increment across window edges and wrap from 0xFFFF to 0x0000, in reads and in writes, and CLEAR written without its bits."""

SEED = 5126
BUILDS = ("small",)

ID = 0x0000
CONTROL = 0x0010
STICKY = 0x0012
CLEAR = 0x0013
FRAMES = 0x0020
ERROR_FRAMES = 0x0030
UPSETS = 0x0034
BANK_BASE = (0x1000, 0x2000)


def build(case):
    samples = case.shower_latents(60)
    case.random_trees(0, samples)
    case.random_trees(1, samples)

    # Counts and a flag to keep: frames on bank 0, one cut, one corrected flip
    cycle = case.send_frames(10, samples[:20], bank=0)
    cycle = case.send(cycle, case.frame_words(samples[20])[:3]) + 1
    case.flip(40, 0, 5, 2, 1)

    # Reads across the edges of the register space and of both windows
    free = cycle + 20
    for address in (0x003E, 0x0FFE, BANK_BASE[0] + 0xFFE, BANK_BASE[1] + 0xFFE, 0xFFFE):
        free = case.read_transfer(free, address, 4).end

    # Writes that run from an ignored address into bank 1 (free) and into
    # bank 0 (the latest bank, refused)
    free = case.write_transfer(free, BANK_BASE[0] + 0xFFE, 0x11, 0x22, 0x33, 0x44).end
    free = case.read_transfer(free, BANK_BASE[1], 2).end
    free = case.write_transfer(free, 0x0FFF, 0x55, 0x66, 0x77, refused=1).end
    free = case.read_transfer(free, STICKY).end
    free = case.read_transfer(free, BANK_BASE[0], 2).end

    # A write from 0xFFFF that wraps into the read-only registers and on to
    # CONTROL, then zeros to STICKY and CLEAR, which change nothing
    free = case.write_transfer(free, 0xFFFF, *([0xA5] * 17), 0x01, 0xFF, 0x00, 0x00, 0x00).end
    free = case.read_transfer(free, ID, 0x16).end

    # CLEAR with only bits that it does not have
    free = case.write_transfer(free, CLEAR, 0xFC).end
    free = case.read_transfer(free, FRAMES, 4).end
    free = case.read_transfer(free, ERROR_FRAMES, 2).end
    free = case.read_transfer(free, UPSETS, 2).end
    case.send_frames(free, samples[30:40], bank=[0, 1] * 5, counter=30)

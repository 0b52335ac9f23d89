"""Shower frames from the first cycle after reset, for the netlist bench that starts every flop at X."""

SEED = 7150


def build(case):
    case.add_frames(case.shower_frames(48))
    case.random_bank(0, calib_range=(0, 3))

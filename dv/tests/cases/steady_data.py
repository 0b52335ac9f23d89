"""Every channel at 0xA28, whose bits imitate headers; lanes must lock to the true header."""

SEED = 2212


def build(case):
    def steady(count):
        return case.constant_frames(count, 0xA28)

    # Lanes a few bits apart inside one raw word
    case.delays = [3, 7, 20] if case.build.lanes > 1 else [13]
    case.add_frames(steady(100))
    case.random_bank(0)

    # Fast RESETs drop the lanes into the middle of steady data
    for start in (400, 717):
        case.fcmd(start, "RESET")
    case.extend_frames(steady, 1200)

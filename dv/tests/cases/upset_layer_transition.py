"""One copy of a conv or dense stage control group flipped at its layer transition, across bank swaps."""

SEED = 5404

CONTROL = 0x0010
UPSETS = 0x0032
WORDS_PER_FRAME = 8
COPIES = 3

# Schedule, in cycles after a frame's phase 0: the starts of the stages
# whose step 7 of one frame meets step 0 of the next at a layer transition
CAPTURE_START = 1
CONV_STARTS = (9, 12)
DENSE_STARTS = (12, 15, 23)
OUTPUT_START = 45

SWAPS = 5


def transition(start):
    """Phases of step 7 and of the next frame's step 0 for a stage starting at start."""
    return {(start + WORDS_PER_FRAME - 1) % WORDS_PER_FRAME, start % WORDS_PER_FRAME}


def layer_groups(case):
    """Stage control groups of the conv layer, of the dense layer, and the rest, by name."""
    groups = case.stage_control_groups()
    conv = [name for name in groups if "conv" in name]
    dense = [name for name in groups if "dense" in name]
    if not conv or not dense:
        case.error(f"no conv or no dense group among the stage control groups {sorted(groups)}")
    rest = [name for name in groups if name not in conv + dense]
    return groups, conv, dense, rest


def flip_queues(conv, dense, rest):
    """For each phase, the (group, copy) flips due at it, with the kinds interleaved."""
    phases = {"conv": set(), "dense": set(), "rest": transition(CAPTURE_START) | transition(OUTPUT_START)}
    for start in CONV_STARTS:
        phases["conv"] |= transition(start)
    for start in DENSE_STARTS:
        phases["dense"] |= transition(start)
    names = {"conv": conv, "dense": dense, "rest": rest}
    queues = {}
    for phase in range(WORDS_PER_FRAME):
        lists = [[(name, copy) for copy in range(COPIES) for name in names[kind]]
                 for kind in ("conv", "dense", "rest") if phase in phases[kind]]
        longest = max([len(entries) for entries in lists], default=0)
        queues[phase] = [entries[index] for index in range(longest) for entries in lists if index < len(entries)]
    return queues


def build(case):
    groups, conv, dense, rest = layer_groups(case)
    case.i2c_timing = (32, 17, 0, 0)
    case.add_frames(case.uniform_frames(100))
    case.random_bank(0)
    case.random_bank(1)
    phase_zero = case.phase_zero(0)

    # Bank swaps back to back, so that many layer transitions also change the bank
    free = 400
    for _ in range(SWAPS):
        free = case.write_transfer(free, CONTROL, 0x01).end

    # One flip in every transition cycle, each copy of each group at each
    # of its transition phases, repeated until the swaps are done
    queues = flip_queues(conv, dense, rest)
    cycle = 400 + (phase_zero - 400) % WORDS_PER_FRAME
    taken = {phase: 0 for phase in queues}
    while cycle < free or any(taken[phase] < len(queues[phase]) for phase in queues):
        phase = (cycle - phase_zero) % WORDS_PER_FRAME
        if queues[phase]:
            name, copy = queues[phase][taken[phase] % len(queues[phase])]
            case.upset(cycle, name, copy, int(case.random.integers(groups[name])))
            taken[phase] += 1
        cycle += 1

    free = case.read_transfer(max(free, cycle + 100), UPSETS, 2).end
    case.extend_frames(case.uniform_frames, free + 300)

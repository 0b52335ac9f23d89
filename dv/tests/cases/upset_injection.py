"""Random upsets every 200 cycles under shower traffic, plus flips at schedule edges, swaps and weight writes."""

SEED = 6021

CONTROL = 0x0010
UPSETS = 0x0032
BANK_BASE = (0x1000, 0x2000)

# tests.mk runs this case with +upset_period=200. A random flip lands up to
# seven cycles into its period and is scrubbed at most 33 cycles later, so
# the flips placed here keep out of the first 48 cycles of every period and
# never meet a random flip on the same copy bit.
PERIOD = 200
BUSY = 48
SPACING = 40

# Schedule, in cycles after phase 0
WORDS_PER_FRAME = 8
CONV_ISSUE_START = 9
OUTPUT_START = 45

# Registers by hierarchy name, with the widths of those flipped at random bits
PHASE = "u_sequencer.u_phase"
PHASE_COUNTED = "u_sequencer.u_phase_counted"
STATE = "u_sequencer.u_state"
RECORDS = "u_sequencer.u_records"
MISS = "u_sequencer.u_miss"
ACTIVE_BANK = "u_sequencer.u_active_bank"
SWAP_PENDING = "u_sequencer.u_swap_pending"
LANE_WORD = "u_input_capture.g_lane[0].u_lane.u_word"
WORD_STAGE = "u_input_capture.u_word_stage"
FRAMER_WORD = "u_framer.u_word"
LINE_STATE = "u_i2c_target.u_bus.u_line_state"
BYTE_STATE = "u_i2c_target.u_bus.u_byte_state"
REGISTER_FILE = "u_i2c_target.u_regs.u_regs"
RESET_STAGES = ("u_cfg_reset.u_stage1", "u_cfg_reset.u_stage2", "u_core_reset.u_stage1",
                "u_core_reset.u_stage2")
WIDTHS = {RECORDS: 21, LINE_STATE: 25, BYTE_STATE: 32, REGISTER_FILE: {"large": 152, "small": 86}}


class Schedule:
    """Flips placed by the case, apart from each other and from the random ones."""

    def __init__(self, case):
        self.case = case
        self.phase_zero = case.phase_zero(0)
        self.taken = []

    def phase(self, cycle):
        return (cycle - self.phase_zero) % WORDS_PER_FRAME

    def free(self, cycle, length=1):
        return all(offset % PERIOD >= BUSY for offset in range(cycle, cycle + length)) and \
            all(abs(cycle - taken) >= SPACING for taken in self.taken)

    def find(self, cycle, phase=None, length=1):
        """First free cycle at or after cycle, at the given phase if there is one."""
        while not self.free(cycle, length) or (phase is not None and self.phase(cycle) != phase):
            cycle += 1
        return cycle

    def take(self, cycle):
        self.taken.append(cycle)
        return cycle

    def random_bit(self, name):
        width = WIDTHS[name]
        width = width[self.case.build.name] if isinstance(width, dict) else width
        return int(self.case.random.integers(width))

    def register(self, cycle, name, copy, bit=None):
        bit = self.random_bit(name) if bit is None else bit
        self.case.event(cycle, "upset", "register", name, copy, bit)

    def weight(self, cycle, bank, item, copy, bit):
        self.case.event(cycle, "upset", "weight", bank, item, copy, bit)


def swap(case, schedule, cycle, active):
    """Swap away from bank active, with flips at the request and around the swap."""
    build = case.build
    # A commit in the cycle before phase 0 would put both SWAP_PENDING flips
    # into one cycle, two copies at once, so the commit moves past it
    commit = schedule.find(cycle + case.commit_delay(0), length=WORDS_PER_FRAME + 2)
    while schedule.phase(commit + 1) == 0:
        commit = schedule.find(commit + 1, length=WORDS_PER_FRAME + 2)
    schedule.take(commit)
    transfer = case.write_at(commit, CONTROL, 0x01)
    done = commit + 1 + (schedule.phase_zero - commit - 1) % WORDS_PER_FRAME

    schedule.register(commit, SWAP_PENDING, 0, 0)
    schedule.register(commit, REGISTER_FILE, 1)
    schedule.register(done - 1, SWAP_PENDING, 1, 0)
    schedule.register(done, ACTIVE_BANK, 2, 0)
    schedule.register(done, RECORDS, 0)
    schedule.weight(done, 1 - active, build.dense_base + int(case.random.integers(64)), 1,
                    int(case.random.integers(6)))
    schedule.register(done + 1, ACTIVE_BANK, 0, 0)
    return transfer.end, 1 - active


def bank_write(case, schedule, cycle, bank):
    """Four dense weights written into the idle bank, with flips at every commit."""
    build = case.build
    per_segment = build.items_per_segment
    first = (build.dense_base + int(case.random.integers(build.conv_outputs))) // per_segment * per_segment
    first += per_segment
    values = [int(value) for value in case.random.integers(0, 256, 4)]

    # A start whose commits all fall outside the random flips
    start = cycle
    while not all(schedule.free(start + case.commit_delay(index) - 1, 2) for index in range(len(values))):
        start += 1
    transfer = case.write_transfer(start, BANK_BASE[bank] + first, *values)
    commits = [schedule.take(commit) for commit in transfer.commits]

    # Written item, an unwritten one in its segment, and the next item just before its write
    schedule.weight(commits[0], bank, first, 0, 1)
    schedule.weight(commits[1], bank, first + per_segment - 1, 1, 2)
    schedule.weight(commits[2] - 1, bank, first + 2, 2, 0)
    schedule.register(commits[3], BYTE_STATE, 2)
    schedule.register(schedule.take(schedule.find((commits[0] + commits[1]) // 2)), LINE_STATE, 0)
    return transfer.end


def schedule_edges(case, schedule, cycle):
    """Flips at the phase wrap, at the framer's word wrap and at the conv filter-group boundaries."""
    build = case.build
    for phase in (WORDS_PER_FRAME - 1, 0):
        for copy in range(3):
            for bit in range(3):
                cycle = schedule.take(schedule.find(cycle, phase))
                schedule.register(cycle, PHASE, copy, bit)
                schedule.register(cycle, PHASE_COUNTED, (copy + 1) % 3, bit)
                schedule.register(cycle, LANE_WORD, (copy + 2) % 3, bit)
                schedule.register(schedule.take(schedule.find(cycle, phase)), WORD_STAGE, copy, bit)
            cycle = schedule.take(schedule.find(cycle, phase))
            schedule.register(cycle, STATE, copy, copy % 2)
            schedule.register(cycle, RECORDS, (copy + 1) % 3)
            schedule.register(cycle, MISS, (copy + 2) % 3, 0)

    for phase in ((OUTPUT_START - 1) % WORDS_PER_FRAME, OUTPUT_START % WORDS_PER_FRAME):
        for copy in range(3):
            cycle = schedule.take(schedule.find(cycle, phase))
            schedule.register(cycle, FRAMER_WORD, copy, int(case.random.integers(3)))

    group_cycles = WORDS_PER_FRAME // build.filters
    for boundary in range(group_cycles, WORDS_PER_FRAME, group_cycles):
        for copy in range(3):
            cycle = schedule.take(schedule.find(cycle, (CONV_ISSUE_START + boundary) % WORDS_PER_FRAME))
            schedule.register(cycle, PHASE, copy, int(case.random.integers(3)))
            schedule.register(cycle, RECORDS, (copy + 1) % 3)
    return cycle


def build(case):
    small = case.build.name == "small"
    case.add_frames(case.shower_frames(2200 if small else 800))
    case.random_bank(0, calib_range=(0, 3))
    case.random_bank(1, calib_range=(0, 3))
    schedule = Schedule(case)

    # Swaps and idle-bank writes, with a counter read in between
    free, active = swap(case, schedule, 600, 0)
    free = bank_write(case, schedule, free + 64, 1 - active)
    if small:
        free = case.read_transfer(free, UPSETS, 2).end
        free, active = swap(case, schedule, free, active)
        free = bank_write(case, schedule, free + 64, 1 - active)
        free, active = swap(case, schedule, free, active)

    # Reset synchronizer stages, then the schedule edges in the gaps between the bus flips
    cycle = 300
    for copy, name in enumerate(RESET_STAGES):
        cycle = schedule.take(schedule.find(cycle))
        schedule.register(cycle, name, copy % 3, 0)
    last = schedule_edges(case, schedule, 400)

    # Counter at the end
    end = max(free, last + 200, case.phase_zero(len(case.frames) - 1) - 200)
    free = case.read_transfer(end, UPSETS, 2).end
    case.extend_frames(case.shower_frames, free + 100)

from dataclasses import dataclass


class ModelError(Exception):
    """The model cannot predict the result the test asks for."""


@dataclass(frozen=True)
class Cfg:
    num_hist: int
    num_hash: int
    num_huff: int
    hist_depth: int
    hash_depth: int
    huff_depth: int
    hist_width: int
    hash_width: int
    huff_width: int
    max_active: int
    idcode: int = 0x1CB00001

    @property
    def num_macros(self):
        return self.num_hist + self.num_hash + self.num_huff

    def kind(self, index):
        if index < self.num_hist:
            return "hist"
        if index < self.num_hist + self.num_hash:
            return "hash"
        return "huff"

    def depth(self, index):
        return getattr(self, self.kind(index) + "_depth")

    def width(self, index):
        return getattr(self, self.kind(index) + "_width")

    def stream(self, index):
        return index // 2 if index < self.num_hist else None

    def first(self, kind):
        return {"hist": 0, "hash": self.num_hist,
                "huff": self.num_hist + self.num_hash}[kind]


CFG_DEFAULT = Cfg(16, 4, 4, 2048, 1024, 512, 72, 64, 36, 8)
CFG_SMALL = Cfg(2, 1, 1, 64, 32, 16, 16, 16, 8, 2)

# register offsets
ID = 0x000
CTRL = 0x004
RUN_CFG = 0x008
STATUS = 0x00C
EVENT = 0x010
IRQ_EN = 0x014
BUDGET = 0x018
MASK = 0x01C
SKIP = 0x020
ADDR_LO = 0x024
ADDR_HI = 0x028
CMP_MASK0 = 0x02C
CMP_MASK1 = 0x030
CMP_MASK2 = 0x034
RUN_FAILS = 0x038
CAP_INFO = 0x03C
CAP_EXP0 = 0x040
CAP_EXP1 = 0x044
CAP_EXP2 = 0x048
CAP_READ0 = 0x04C
CAP_READ1 = 0x050
CAP_READ2 = 0x054
MACRO_FAIL = 0x058
PROTO_ERR = 0x05C
FUSE_ERR = 0x060
PROG0 = 0x080
FAIL_CNT0 = 0x100
REPAIR0 = 0x180
ANA0 = 0x200
PROPOSAL0 = 0x280
TT_CTRL = 0x300
TT_LO = 0x304
TT_HI = 0x308
TT_STATUS = 0x30C
TT_COUNT0 = 0x340
FENCE = 0x380
FENCE_SET = 0x384
FENCE_CLR = 0x388
MCE = 0x38C
QSC_TIMEOUT = 0x3A0
SLICE_PERIOD = 0x3A4
ECC_THRESH = 0x3A8
DROPPED = 0x3AC
ECC_CNT0 = 0x400
ORIGIN0 = 0x480

REG_ID_VALUE = 0x434D4201

# CTRL bits
START = 1 << 0
ABORT = 1 << 1
RELEASE = 1 << 2
LOCK = 1 << 3

# RUN_CFG bits
STOP_ON_FAIL = 1 << 0
PHYS = 1 << 1
BUILTIN = 1 << 2

# STATUS bits
ST_RUN_BUSY = 1 << 0
ST_POST_BUSY = 1 << 1
ST_MEM_READY = 1 << 2
ST_RUN_FAIL = 1 << 3
ST_RUN_STOPPED = 1 << 4
ST_RUN_ABORTED = 1 << 5
ST_POST_FAIL = 1 << 6
ST_FUSE_BUSY = 1 << 7
ST_CAP_VALID = 1 << 8
ST_WAIT_RELEASE = 1 << 9

# EVENT bits
EV_RUN_DONE = 1 << 0
EV_RUN_FAIL = 1 << 1
EV_POST_DONE = 1 << 2
EV_POST_FAIL = 1 << 3
EV_CMD_REJECT = 1 << 4
EV_PROTO_ERR = 1 << 5
EV_FUSE_ERR = 1 << 6
EV_TT_FAIL = 1 << 7
EV_TT_PASS = 1 << 8
EV_REPAIR = 1 << 9
EV_ECC = 1 << 10
EV_FENCE = 1 << 11
EV_QSC_TIMEOUT = 1 << 12
EVENT_BITS = 0x1FFF

# ORIGIN bits
OR_ROW0 = 1 << 0
OR_ROW1 = 1 << 1
OR_COL = 1 << 2
OR_PENDING = 1 << 4
OR_UNREPAIRABLE = 1 << 5

# cycles of the repair flow beyond its runs: launch, run end and analysis
REPAIR_STEP = 8 + 32 + 64

NUM_STREAMS = 8
ALL_STREAMS = (1 << NUM_STREAMS) - 1

# TT_CTRL bits
TT_SWEEP = 1 << 0
TT_TARGET_GO = 1 << 12

# ANA verdicts
VERDICT_NONE, VERDICT_CLEAN, VERDICT_REPAIR, VERDICT_UNREPAIRABLE = range(4)

BG_SOLID, BG_CHECKER, BG_ROW, BG_COL = range(4)


def popcount(value):
    return bin(value).count("1")


def ones(width):
    return (1 << width) - 1


def odd_bits(width):
    """Mask of the odd bit positions of a word."""
    return int("10" * ((width + 1) // 2), 2) & ones(width)


# March elements

@dataclass(frozen=True)
class Elem:
    down: bool
    ops: tuple      # (write, pol) for each op
    bg: int = BG_SOLID
    last: bool = False

    def word(self):
        value = int(self.down) | (len(self.ops) - 1) << 1
        for i, (write, pol) in enumerate(self.ops):
            value |= int(write) << (3 + i) | int(pol) << (7 + i)
        return value | self.bg << 11 | int(self.last) << 13

    @classmethod
    def from_word(cls, word):
        nops = ((word >> 1) & 3) + 1
        ops = tuple((bool(word >> (3 + i) & 1), (word >> (7 + i)) & 1)
                    for i in range(nops))
        return cls(bool(word & 1), ops, (word >> 11) & 3, bool(word >> 13 & 1))


def parse_elem(text, bg=BG_SOLID, last=False):
    """Element from March notation, for example 'down(r1,w0)'."""
    text = text.replace(" ", "")
    order, body = text.rstrip(")").split("(")
    ops = tuple((op[0] == "w", int(op[1])) for op in body.split(","))
    return Elem(order == "down", ops, bg, last)


def parse_prog(text, bg=BG_SOLID):
    names = [part + ")" for part in text.replace(" ", "").split(")") if part]
    return [parse_elem(name, bg, i == len(names) - 1)
            for i, name in enumerate(names)]


MARCH_CM = parse_prog("up(w0) up(r0,w1) up(r1,w0) down(r0,w1) down(r1,w0) up(r0)")


def prog_from_words(words):
    elems = []
    for word in words:
        elems.append(Elem.from_word(word))
        if elems[-1].last:
            break
    return elems


def prog_ops(elems):
    return sum(len(e.ops) for e in elems)


# repair state and fuse words

@dataclass
class Repair:
    row0_valid: int = 0
    row0: int = 0
    row1_valid: int = 0
    row1: int = 0
    col_valid: int = 0
    col: int = 0

    def word(self):
        return (self.row0_valid << 31 | self.row0 << 20 | self.row1_valid << 19
                | self.row1 << 8 | self.col_valid << 7 | self.col)

    @classmethod
    def from_word(cls, word):
        return cls(word >> 31 & 1, word >> 20 & 0x7FF, word >> 19 & 1,
                   word >> 8 & 0x7FF, word >> 7 & 1, word & 0x7F)

    def spare_of(self, row):
        if self.row0_valid and self.row0 == row:
            return 0
        if self.row1_valid and self.row1 == row:
            return 1
        return None


def fuse_check(word, err, depth, width):
    """Accepted repair state of one fuse word and whether anything was dropped."""
    if err:
        return Repair(), True
    fuse = Repair.from_word(word)
    accepted = Repair()
    dropped = False
    if fuse.row0_valid:
        if fuse.row0 < depth:
            accepted.row0_valid, accepted.row0 = 1, fuse.row0
        else:
            dropped = True
    if fuse.row1_valid:
        if fuse.row1 >= depth or (fuse.row0_valid and fuse.row1 == fuse.row0):
            dropped = True
        else:
            accepted.row1_valid, accepted.row1 = 1, fuse.row1
    if fuse.col_valid:
        if fuse.col > width:
            dropped = True
        else:
            accepted.col_valid, accepted.col = 1, fuse.col
    return accepted, dropped


# one macro with its collar path

class Macro:
    def __init__(self, index, depth, width):
        self.index = index
        self.depth = depth
        self.width = width
        self.pwidth = width + 1
        self.cells = [0] * depth
        self.unknown = set()
        self.spare = [0, 0]
        self.spare_unknown = [True, True]
        self.spare_force = [(0, 0), (0, 0)]
        self.repair = Repair()
        self.clear_faults()

    # faults
    def clear_faults(self):
        self.stuck = {}
        self.rise = {}
        self.fall = {}
        self.couplings = {}
        self.alias = {}

    def _check(self, row, bit):
        if not 0 <= row < self.depth or not 0 <= bit < self.pwidth:
            raise ModelError(f"macro {self.index}: cell ({row}, {bit}) outside")

    def add_stuck(self, row, bit, value):
        self._check(row, bit)
        mask, val = self.stuck.get(row, (0, 0))
        self.stuck[row] = (mask | 1 << bit, (val & ~(1 << bit)) | value << bit)

    def add_transition(self, row, bit, rising):
        self._check(row, bit)
        table = self.rise if rising else self.fall
        table[row] = table.get(row, 0) | 1 << bit

    def add_coupling(self, arow, abit, vrow, vbit, trigger, effect):
        self._check(arow, abit)
        self._check(vrow, vbit)
        if trigger not in (0, 1) or effect not in (0, 1, 2):
            raise ModelError("coupling trigger or effect out of range")
        self.couplings.setdefault(arow, []).append((abit, vrow, vbit, trigger, effect))

    def add_addr_alias(self, from_row, to_row):
        self._check(from_row, 0)
        self._check(to_row, 0)
        self.alias[from_row] = to_row

    def faulty(self):
        return bool(self.stuck or self.rise or self.fall or self.couplings or self.alias)

    # backdoor
    def poke(self, row, value):
        self.cells[row] = value & ones(self.pwidth)
        self.unknown.discard(row)

    def fill(self, value):
        self.cells = [value & ones(self.pwidth)] * self.depth
        self.unknown = set()

    def peek(self, row):
        mask, val = self.stuck.get(row, (0, 0))
        return (self.cells[row] & ~mask) | val

    def forget(self, rows):
        """Mark macro rows (logical numbering) and their spare rows as unknown."""
        for row in rows:
            if row < self.depth:
                self.unknown.add(self.alias.get(row, row))
                spare = self.repair.spare_of(row)
                if spare is not None:
                    self.spare_unknown[spare] = True

    def forget_physical(self, rows):
        for row in rows:
            if row < self.depth:
                self.unknown.add(self.alias.get(row, row))
            elif row < self.depth + 2:
                self.spare_unknown[row - self.depth] = True

    # macro array
    def macro_write(self, addr, data):
        row = self.alias.get(addr, addr)
        before = self.cells[row]
        after = data
        rise = self.rise.get(row, 0)
        if rise:
            after = (after & ~rise) | (after & before & rise)
        fall = self.fall.get(row, 0)
        if fall:
            after = (after & ~fall) | ((after | before) & fall)
        mask, _ = self.stuck.get(row, (0, 0))
        after = (after & ~mask) | (before & mask)
        self.cells[row] = after
        was_unknown = row in self.unknown
        if was_unknown and not (rise or fall):
            self.unknown.discard(row)
        for abit, vrow, vbit, trigger, effect in self.couplings.get(row, ()):
            was = before >> abit & 1
            now = after >> abit & 1
            if was_unknown:
                # the old contents may or may not have made the transition
                if now == (0 if trigger else 1):
                    self.unknown.add(vrow)
                continue
            if (was, now) != ((1, 0) if trigger else (0, 1)):
                continue
            if effect == 0:
                self.cells[vrow] ^= 1 << vbit
            elif effect == 1:
                self.cells[vrow] &= ~(1 << vbit)
            else:
                self.cells[vrow] |= 1 << vbit

    def macro_read(self, addr):
        row = self.alias.get(addr, addr)
        if row in self.unknown:
            raise ModelError(f"macro {self.index}: read of row {row} with unknown contents")
        mask, val = self.stuck.get(row, (0, 0))
        return (self.cells[row] & ~mask) | val

    # spare rows of the collar
    def spare_write(self, k, data):
        mask, val = self.spare_force[k]
        self.spare[k] = (data & ~mask) | val
        self.spare_unknown[k] = False

    def spare_read(self, k):
        if self.spare_unknown[k]:
            raise ModelError(f"macro {self.index}: read of spare row {k} with unknown contents")
        mask, val = self.spare_force[k]
        return (self.spare[k] & ~mask) | val

    def force_spare(self, k, bit, value):
        mask, val = self.spare_force[k]
        self.spare_force[k] = (mask | 1 << bit, (val & ~(1 << bit)) | value << bit)
        self.spare[k] = (self.spare[k] & ~(1 << bit)) | value << bit

    def release_spare(self, k, bit):
        # a released variable keeps the forced value until it is next written
        mask, val = self.spare_force[k]
        self.spare_force[k] = (mask & ~(1 << bit), val & ~(1 << bit))

    # column shift
    def shift(self, word):
        w = self.width
        if self.repair.col_valid:
            c = self.repair.col
            low = word & ones(min(c + 1, w))
            if c + 1 > w:
                low |= (word >> (w - 1) & 1) << w
            return low | (word >> c) << (c + 1) & ones(self.pwidth)
        return word | (word >> (w - 1) & 1) << w

    def unshift(self, phys):
        w = self.width
        if self.repair.col_valid:
            c = self.repair.col
            return (phys & ones(c)) | ((phys >> (c + 1)) << c) & ones(w)
        return phys & ones(w)

    # logical space, as the engine and a logical test op see it
    def log_write(self, row, word):
        phys = self.shift(word & ones(self.width))
        spare = self.repair.spare_of(row)
        if spare is not None:
            self.spare_write(spare, phys)
        self.macro_write(row, phys)

    def log_read(self, row):
        spare = self.repair.spare_of(row)
        phys = self.spare_read(spare) if spare is not None else self.macro_read(row)
        return self.unshift(phys)

    # physical space of a test op
    def phys_write(self, row, word):
        if row < self.depth:
            self.macro_write(row, word)
        else:
            self.spare_write(row - self.depth, word)

    def phys_read(self, row):
        if row < self.depth:
            return self.macro_read(row)
        return self.spare_read(row - self.depth)

    # transparent test of one word: R1, W1 with ~D, R2 checked, W2 with D
    def row_faulty(self, row):
        """A fault or a spare row defect can act on this logical row."""
        rows = {self.alias.get(row, row)}
        if rows & (set(self.stuck) | set(self.rise) | set(self.fall) | set(self.alias)
                   | set(self.alias.values()) | set(self.couplings)):
            return True
        for arow, found in self.couplings.items():
            if any(vrow in rows for _, vrow, _, _, _ in found):
                return True
        spare = self.repair.spare_of(row)
        return spare is not None and self.spare_force[spare][0] != 0

    def tt_word(self, row):
        """Returns (row, lowest failing physical column, multi) of a failing check."""
        data = self.log_read(row)
        inverse = ~data & ones(self.width)
        self.log_write(row, inverse)
        diff = self.log_read(row) ^ inverse
        self.log_write(row, data)
        if not diff:
            return None
        return row, self.fail_column(diff, False), bool(diff & (diff - 1))

    def fail_column(self, diff, phys):
        j = (diff & -diff).bit_length() - 1
        if not phys and self.repair.col_valid and self.repair.col <= j:
            return j + 1
        return j


@dataclass
class Fail:
    seq: int
    macro: int
    elem: int
    opi: int
    row: int
    col: int
    multi: bool
    expected: int
    read: int

    @property
    def key(self):
        return (self.seq, self.macro)


def test_word(bg, pol, row, width):
    if bg == BG_SOLID:
        base = 0
    elif bg == BG_CHECKER:
        base = odd_bits(width) ^ (ones(width) if row & 1 else 0)
    elif bg == BG_ROW:
        base = ones(width) if row & 1 else 0
    else:
        base = odd_bits(width)
    return base ^ (ones(width) if pol else 0)


def march_macro(macro, elems, phys, lo, hi, cmp_mask):
    """Run a program on one macro and return its fails in issue order."""
    limit = macro.depth + (2 if phys else 0)
    top = min(hi, limit - 1)
    fails = []
    if top < lo:
        return fails
    width = macro.pwidth if phys else macro.width
    compare = ~cmp_mask & ones(width)
    write = macro.phys_write if phys else macro.log_write
    read = macro.phys_read if phys else macro.log_read
    rows_per_elem = hi - lo + 1
    base = 0
    for e, elem in enumerate(elems):
        nops = len(elem.ops)
        words = [[test_word(elem.bg, pol, parity, width) for parity in (0, 1)]
                 for _, pol in elem.ops]
        rows = range(top, lo - 1, -1) if elem.down else range(lo, top + 1)
        for row in rows:
            pos = hi - row if elem.down else row - lo
            for i, (is_write, _) in enumerate(elem.ops):
                expected = words[i][row & 1]
                if is_write:
                    write(row, expected)
                    continue
                value = read(row)
                diff = (value ^ expected) & compare
                if diff:
                    fails.append(Fail(base + pos * nops + i, macro.index, e, i, row,
                                      macro.fail_column(diff, phys),
                                      bool(diff & (diff - 1)), expected, value))
        base += rows_per_elem * nops
    return fails


@dataclass
class Expect:
    value: int
    care: int = 0xFFFFFFFF
    err: int = 0
    high: int = None    # set for a range check of value to high


@dataclass
class RunResult:
    ops: int = 0
    fails: list = None
    run_fails: int = 0
    stopped: bool = False
    capture: Fail = None
    counts: dict = None         # macro: (low, high), both saturated
    per_macro: dict = None
    flags_set: int = 0          # MACRO_FAIL bits that must be set
    flags_clear: int = 0        # MACRO_FAIL bits that must be clear


class Model:
    def __init__(self, cfg=CFG_DEFAULT):
        self.cfg = cfg
        self.macros = [Macro(i, cfg.depth(i), cfg.width(i)) for i in range(cfg.num_macros)]
        self.fuse_words = [(0, 0)] * cfg.num_macros
        self.post_en = 1
        self.post_budget = 0
        self.retry_pulses = [0] * NUM_STREAMS
        self.engine_busy = set()
        self.engine_follow = set()
        self.fence_raises = 0
        self.live = 0
        self.qsc_withhold = False
        self.repair_log = []
        self.powered = False
        self.reset_state()

    # state at rst_ni

    def reset_state(self):
        n = self.cfg.num_macros
        self.regs = {CTRL: 0, RUN_CFG: 0, IRQ_EN: 0, BUDGET: 0, MASK: 0, SKIP: 0,
                     ADDR_LO: 0, ADDR_HI: 4095, CMP_MASK0: 0, CMP_MASK1: 0, CMP_MASK2: 0}
        self.prog = [0] * 16
        self.event = 0
        self.run_busy = False
        self.run_fail = False
        self.run_stopped = False
        self.run_aborted = False
        self.post_busy = False
        self.post_fail = False
        self.fuse_busy = False
        self.mem_ready = False
        self.wait_release = False
        self.run_fails = 0
        self.capture = None
        self.capture_phys = False
        self.macro_fail = 0
        self.fail_cnt = [0] * n
        self.fail_cnt_range = {}
        self.macro_fail_unknown = 0
        self.proto_err = 0
        self.fuse_err = 0
        self.pending = None
        for macro in self.macros:
            macro.repair = Repair()
        self.reset_repair()
        self.reset_analysis()
        self.reset_transparent()
        self.reset_fences()

    def reset_repair(self):
        n = self.cfg.num_macros
        self.qsc_timeout = 1024
        self.slice_period = 0
        self.ecc_thresh = 16
        self.dropped = 0
        self.ecc_cnt = [0] * n
        self.ecc_trigger = [False] * n
        self.origin = [0] * n
        self.origin_maybe = [0] * n     # ORIGIN bits the specification leaves open
        self.pending_repair = [None] * n
        self.reanalyze_first = [False] * n
        self.release_waiting = False
        self.repairing = False
        self.spare_tested = [set() for _ in range(n)]
        self.repair_cycles = 0
        self.post_repaired = set()

    def reset_fences(self):
        self.fence = 0
        self.table_fence = False
        self.mce = False
        self.settle = None

    def reset_analysis(self):
        n = self.cfg.num_macros
        self.ana = [0] * n
        self.proposal = [None] * n
        self.defects = [None] * n
        self.analysis_log = []
        self.ana_unknown = {}      # macro: (ANA, PROPOSAL) a pass may have left, or None
        self.repair_unknown = set()     # macros a pass may have repaired at any time
        self.tt_maybe_fence = set()

    def reset_transparent(self):
        nh = self.cfg.num_hist
        self.tt_ctrl = 0
        self.tt_lo = 0
        self.tt_hi = 2047
        self.tt_running = False
        self.tt_passes = [0] * nh
        self.tt_skips = [0] * nh
        self.tt_fails = [0] * nh
        self.tt_unknown = [0] * nh      # TT_COUNT bits the model cannot predict
        self.tt_tracked = set()
        self.event_maybe = 0

    def reset(self):
        """rst_ni released: registers at reset, budget from the strap, fuse load
        running. boot() completes the fuse load and POST."""
        if self.pending is not None:
            self._forget_run(self.pending)
        if self.powered:
            self.void_contents()
        self.powered = True
        self.reset_state()
        budget = self.post_budget
        if budget == 0 or budget > self.cfg.max_active:
            budget = self.cfg.max_active
        self.regs[BUDGET] = budget
        self.fuse_busy = True
        self.post_busy = bool(self.post_en)

    def void_contents(self):
        """The macro contents are scratch across rst_ni. The macro models start at zero,
        so only a reset after the first one voids them. Spare rows keep their
        contents unless the transparent tester may have left one complemented."""
        for macro in self.macros:
            macro.unknown = set(range(macro.depth))
            if self.tt_running and macro.index < self.cfg.num_hist:
                macro.spare_unknown = [True, True]

    def boot(self):
        self.fuse_load()
        self.fuse_busy = False
        if self.post_en:
            self.post()
            self.post_busy = False
        else:
            self.wait_release = True

    def fuse_load(self):
        for macro, (word, err) in zip(self.macros, self.fuse_words):
            macro.repair, dropped = fuse_check(word, err, macro.depth, macro.width)
            if dropped:
                self.fuse_err |= 1 << macro.index
        if self.fuse_err:
            self.event |= EV_FUSE_ERR

    def post_waves(self, budget=None):
        if budget is None:
            budget = self.regs[BUDGET]
        order = list(range(self.cfg.num_macros))
        return [order[i:i + budget] for i in range(0, len(order), budget)]

    def post(self):
        for wave in self.post_waves():
            hi = max(self.cfg.depth(m) for m in wave) - 1
            result = self.march(wave, MARCH_CM, False, 0, hi, 0, False, 0, True)
            self._apply_counts(wave, result)
            self.analyze(wave, result)
            if result.fails:
                self.post_fail = True
        self.post_repaired = set(self.repairs_due())
        self.repair_cycles = self.carry_out_all()
        self.event |= EV_POST_DONE | (EV_POST_FAIL if self.post_fail else 0)
        self.mem_ready = True

    def post_cycles(self, budget=None):
        return sum(10 * max(self.cfg.depth(m) for m in wave)
                   for wave in self.post_waves(budget))

    # repair flow

    def carry_out_all(self, macros=None):
        """Pending repairs of the macros (all by default), lowest index first;
        returns the cycles of their runs with the step overheads."""
        cycles = 0
        for m in range(self.cfg.num_macros) if macros is None else sorted(macros):
            if self.pending_repair[m] is not None:
                cycles += self.carry_out(m)
        return cycles

    def _repair_run(self, m, phys, lo, hi, cmp_mask=0):
        macro = self.macros[m]
        fails = march_macro(macro, MARCH_CM, phys, lo, hi, cmp_mask)
        count = min(len(fails), 255)
        self.fail_cnt[m] = count
        self.fail_cnt_range.pop(m, None)
        self.macro_fail_unknown &= ~(1 << m)
        if fails:
            self.macro_fail |= 1 << m
        else:
            self.macro_fail &= ~(1 << m)
        return fails, 10 * (hi - lo + 1) + REPAIR_STEP

    def _repair_analysis(self, m):
        macro = self.macros[m]
        fails, cycles = self._repair_run(m, False, 0, macro.depth - 1)
        import cmb_bira_model as bm
        records = [bm.Rec(f.seq, f.elem, f.opi, f.row, f.col, f.multi) for f in fails]
        self._allocate(m, records, True, carrying=True)
        return self.ana[m] & 3, cycles

    def _spare_test(self, m):
        """Tests the used spares not tested since reset; returns whether a bad cell
        the defect record did not hold was found, and the cycles."""
        import cmb_bira_model as bm
        macro = self.macros[m]
        state = Repair.from_word(self.pending_repair[m])
        now = macro.repair
        used = set()
        if state.row0_valid and (state.row0_valid, state.row0) != (now.row0_valid, now.row0):
            used.add("row0")
        if state.row1_valid and (state.row1_valid, state.row1) != (now.row1_valid, now.row1):
            used.add("row1")
        if state.col_valid and (state.col_valid, state.col) != (now.col_valid, now.col):
            used.add("col")
        untested = used - self.spare_tested[m]
        if self.defects[m] is None:
            self.defects[m] = bm.Defects()
        record = self.defects[m]
        before = record.word()
        cycles = 0
        depth, width = macro.depth, macro.width
        row_cols = [set(), set()]
        row_many = [False, False]
        col_rows = set()
        if untested & {"row0", "row1"}:
            fails, spent = self._repair_run(m, True, depth, depth + 1)
            cycles += spent
            for f in fails:
                row_cols[f.row - depth].add(f.col)
                row_many[f.row - depth] |= f.multi
            self.spare_tested[m] |= {"row0", "row1"}
        if "col" in untested:
            fails, spent = self._repair_run(m, True, 0, depth + 1, ones(width))
            cycles += spent
            for f in fails:
                if f.row < depth:
                    col_rows.add(f.row)
                else:
                    row_cols[f.row - depth].add(width)
            self.spare_tested[m].add("col")
        for k in (0, 1):
            if row_cols[k]:
                known, many = record.row_known(k)
                cols = known | row_cols[k]
                first = record.row_col[k] if record.row_bad[k] else min(row_cols[k])
                record.row_bad[k] = 1
                record.row_col[k] = first
                record.row_many[k] = int(many or row_many[k] or len(cols) > 1)
        if col_rows:
            rows = {record.col_row[i] for i in (0, 1) if record.col_bad[i]} | col_rows
            many = record.col_many
            record.set_spare_col(rows)
            record.col_many = int(many or len(rows) > 2)
        return record.word() != before, cycles

    def carry_out(self, m):
        """The repair steps of one macro: spare test, re-analysis, apply, retest.
        A repair left by a seeded lane that ended unrepairable starts with the
        re-analysis."""
        cycles = 0
        applied = 0
        reanalyses = 0
        log = []
        found = self.reanalyze_first[m]
        self.reanalyze_first[m] = False
        while True:
            if not found:
                found, spent = self._spare_test(m)
                cycles += spent
            if found:
                found = False
                reanalyses += 1
                if reanalyses > 2:
                    raise ModelError(f"macro {m}: the repair would need a third re-analysis, "
                                     "which the specification does not allow for")
                verdict, spent = self._repair_analysis(m)
                cycles += spent
                log.append(f"reanalysis {verdict}")
                if verdict == VERDICT_UNREPAIRABLE:
                    self.make_unrepairable(m)
                    break
                if verdict == VERDICT_CLEAN:
                    self._drop_pending(m)
                    break
                continue
            self._apply(m)
            applied += 1
            log.append(f"apply {self.macros[m].repair.word():08x}")
            verdict, spent = self._repair_analysis(m)
            cycles += spent
            log.append(f"retest {verdict}")
            if verdict == VERDICT_CLEAN:
                self.origin[m] &= ~OR_UNREPAIRABLE
                self.origin_maybe[m] &= ~OR_UNREPAIRABLE
                break
            if verdict == VERDICT_REPAIR and applied == 1:
                continue
            self.make_unrepairable(m)
            break
        self.repair_log.append((m, log))
        return cycles

    def _apply(self, m):
        macro = self.macros[m]
        old = macro.repair
        new = Repair.from_word(self.pending_repair[m])
        if (old.row0_valid, old.row0) != (new.row0_valid, new.row0):
            self.origin[m] |= OR_ROW0
        if (old.row1_valid, old.row1) != (new.row1_valid, new.row1):
            self.origin[m] |= OR_ROW1
        if (old.col_valid, old.col) != (new.col_valid, new.col):
            self.origin[m] |= OR_COL
        self._set_repair(m, new)
        self._drop_pending(m)
        self.event |= EV_REPAIR

    def _set_repair(self, m, state):
        # the cells keep their contents, and reads follow the new remap
        self.macros[m].repair = Repair.from_word(state.word())

    def _drop_pending(self, m):
        self.pending_repair[m] = None
        self.reanalyze_first[m] = False
        self.origin[m] &= ~OR_PENDING

    def make_unrepairable(self, m):
        self._drop_pending(m)
        self.origin[m] |= OR_UNREPAIRABLE
        self.unrepairable(m)

    def window_macros(self, streams, tables):
        found = [m for m in range(self.cfg.num_hist)
                 if streams >> self.cfg.stream(m) & 1 and not self.live >> self.cfg.stream(m) & 1]
        if tables:
            found += list(range(self.cfg.num_hist, self.cfg.num_macros))
        return found

    def repairs_due(self):
        return [m for m in range(self.cfg.num_macros) if self.pending_repair[m] is not None]

    def ecc_event(self, m, correctable=True):
        """One ECC event; returns whether it set the macro's trigger."""
        if correctable:
            self.ecc_cnt[m] = min(self.ecc_cnt[m] + 1, 255)
            if not self.ecc_thresh or self.ecc_cnt[m] < self.ecc_thresh:
                return False
            self.ecc_cnt[m] = 0
        self.ecc_trigger[m] = True
        self.event |= EV_ECC
        return True

    def trigger_order(self, last, triggered):
        """Triggered history macros in the order the sweep serves them: in rotation
        from the one after the last served."""
        nh = self.cfg.num_hist
        ring = [(last + 1 + i) % nh for i in range(nh)]
        return [m for m in ring if m in set(triggered)]

    # March runs

    def march(self, macros, elems, phys, lo, hi, cmp_mask, stop, skip, automatic):
        result = RunResult()
        result.ops = prog_ops(elems) * (hi - lo + 1)
        fails = []
        per_macro = {}
        for m in macros:
            found = march_macro(self.macros[m], elems, phys, lo, hi,
                                0 if automatic else cmp_mask)
            per_macro[m] = found
            fails.extend(found)
        fails.sort(key=lambda f: f.key)
        result.fails = fails
        result.per_macro = per_macro
        result.counts = {}
        if stop and len(fails) > skip:
            stop_fail = fails[skip]
            result.stopped = True
            result.capture = stop_fail
            result.run_fails = min(skip + 1, 65535)
            for m in macros:
                low = sum(1 for f in per_macro[m] if f.seq <= stop_fail.seq)
                high = len(per_macro[m])
                result.counts[m] = (min(low, 255), min(high, 255))
                if low:
                    result.flags_set |= 1 << m
                if not high:
                    result.flags_clear |= 1 << m
        else:
            result.capture = fails[0] if fails and not stop else None
            result.run_fails = min(len(fails), 65535)
            for m in macros:
                count = len(per_macro[m])
                result.counts[m] = (min(count, 255), min(count, 255))
                if count:
                    result.flags_set |= 1 << m
                else:
                    result.flags_clear |= 1 << m
        return result

    def analyze(self, macros, result):
        """ANA, PROPOSAL and the spare defect record after an analyzed run."""
        import cmb_bira_model as bm
        for m in macros:
            records = [bm.Rec(f.seq, f.elem, f.opi, f.row, f.col, f.multi)
                       for f in result.per_macro[m]]
            self._allocate(m, records, True)
            if m in self.ana_unknown:
                del self.ana_unknown[m]
                if self.tt_running and not self.fenced(m):
                    self._tt_maybe_pass(m)
            if self.fenced(m):
                self.tt_maybe_fence.discard(m)

    def _seeded_lane(self, m, records, carrying):
        """Lane of a macro whose pending repair, other than the one being carried
        out, starts its differing lines as must-repair."""
        import cmb_bira_model as bm
        lane = bm.Lane()
        pending = self.pending_repair[m]
        if pending is not None and not carrying:
            state = Repair.from_word(pending)
            now = self.macros[m].repair
            for valid, row, old in ((state.row0_valid, state.row0, (now.row0_valid, now.row0)),
                                    (state.row1_valid, state.row1, (now.row1_valid, now.row1))):
                if valid and (valid, row) != old:
                    lane.must_rows.add(row)
            if state.col_valid and (state.col_valid, state.col) != (now.col_valid, now.col):
                lane.must_cols.add(state.col)
        for rec in records:
            lane.push(rec.row, rec.col, rec.multi)
        return lane

    def _allocate(self, m, records, record_defects, transparent=False, carrying=False):
        import cmb_bira_model as bm
        macro = self.macros[m]
        if self.defects[m] is None:
            self.defects[m] = bm.Defects()
        fm = bm.FaultMap(m, self.cfg.kind(m), macro.depth, macro.width,
                         repair=Repair.from_word(macro.repair.word()),
                         defects=self.defects[m])
        seeded = self.pending_repair[m] is not None and not carrying
        lane = self._seeded_lane(m, records, carrying)
        ref = bm.allocate(fm, lane, records)
        ref.defects = bm.defects_after(fm, records)
        if len(lane.must_rows) > 2 or len(lane.must_cols) > 1:
            ref.verdict, ref.overflow, ref.new_spares = bm.VERDICT_UNREPAIRABLE, True, 0
        self.ana[m] = ref.verdict | int(ref.overflow) << 2 | ref.new_spares << 3
        state = ref.proposal if ref.verdict == VERDICT_REPAIR else macro.repair
        self.proposal[m] = bm.canonical(state)
        if ref.verdict == VERDICT_REPAIR:
            self.pending_repair[m] = self.proposal[m]
            self.reanalyze_first[m] = False
            self.origin[m] |= OR_PENDING
        if ref.verdict == VERDICT_UNREPAIRABLE and seeded:
            # the seeded lines may be what leaves no solution, so the repair stays;
            # whether ORIGIN.UNREPAIRABLE follows such a verdict is left open
            self.reanalyze_first[m] = True
            self.origin_maybe[m] |= OR_UNREPAIRABLE
        elif ref.verdict == VERDICT_UNREPAIRABLE and not carrying:
            self._drop_pending(m)
            self.origin[m] |= OR_UNREPAIRABLE
            self.unrepairable(m, transparent)
        if record_defects:
            self.defects[m] = ref.defects
        solution = bm.solve(fm, records) if not lane.overflow else None
        self.analysis_log.append(
            (m, len(records), bm.VERDICT_NAMES[ref.verdict], ref.overflow, ref.new_spares,
             bm.repair_text(Repair.from_word(self.proposal[m])),
             "none" if solution is None else
             f"{solution.cost} {bm.repair_text(solution.state)}"))

    def _apply_counts(self, macros, result):
        for m in macros:
            low, high = result.counts[m]
            self.fail_cnt[m] = low
            if low != high:
                self.fail_cnt_range[m] = (low, high)
            else:
                self.fail_cnt_range.pop(m, None)
            bit = 1 << m
            self.macro_fail &= ~bit
            self.macro_fail_unknown &= ~bit
            if result.flags_set & bit:
                self.macro_fail |= bit
            elif not result.flags_clear & bit:
                self.macro_fail_unknown |= bit

    def _forget_run(self, run):
        for m in run["macros"]:
            macro = self.macros[m]
            rows = range(run["lo"], run["hi"] + 1)
            if run["phys"]:
                macro.forget_physical(rows)
            else:
                macro.forget(rows)

    def run_span(self, mask):
        macros = [m for m in range(self.cfg.num_macros) if mask >> m & 1]
        phys = bool(self.regs[RUN_CFG] & PHYS)
        span = max(self.cfg.depth(m) for m in macros) + (2 if phys else 0)
        return macros, phys, span

    def start_ok(self):
        mask = self.regs[MASK]
        if self.run_busy or self.post_busy or self.fuse_busy or mask == 0:
            return False
        _, _, span = self.run_span(mask)
        return self.regs[ADDR_LO] <= min(self.regs[ADDR_HI], span - 1)

    def start_run(self):
        macros, phys, span = self.run_span(self.regs[MASK])
        lo = self.regs[ADDR_LO]
        hi = min(self.regs[ADDR_HI], span - 1)
        cfg = self.regs[RUN_CFG]
        elems = MARCH_CM if cfg & BUILTIN else prog_from_words(self.prog)
        cmp_mask = (self.regs[CMP_MASK2] << 64 | self.regs[CMP_MASK1] << 32
                    | self.regs[CMP_MASK0])
        stop = bool(cfg & STOP_ON_FAIL)
        self.dropped = 0
        window = None
        if self.mem_ready:
            streams = 0
            for m in macros:
                if m < self.cfg.num_hist:
                    streams |= 1 << self.cfg.stream(m)
            tables = any(m >= self.cfg.num_hist for m in macros)
            window = (streams, tables)
            if not self.qsc_withhold:
                for m in macros:
                    if m < self.cfg.num_hist and self.live >> self.cfg.stream(m) & 1:
                        self.dropped |= 1 << m
                macros = [m for m in macros if not self.dropped >> m & 1]
                if macros:
                    span = (max(self.cfg.depth(m) for m in macros)
                            + (2 if phys else 0))
                    hi = min(self.regs[ADDR_HI], span - 1)
                    if lo > hi:
                        raise ModelError("ADDR_LO lies beyond the rows of the remaining "
                                         "macros, which the specification leaves open")
        launched = bool(macros) and not (window is not None and self.qsc_withhold)
        self.run_busy = True
        if not launched:
            self.pending = {"macros": [], "phys": phys, "lo": lo, "hi": hi,
                            "result": RunResult(0, [], 0), "stop": stop, "analyzed": False,
                            "launched": False, "window": window,
                            "timeout": window is not None and self.qsc_withhold}
            return self.pending["result"]
        result = self.march(macros, elems, phys, lo, hi, cmp_mask, stop,
                            self.regs[SKIP], False)
        self.capture = None
        analyzed = not phys and not stop
        if analyzed:
            for m in macros:
                self.ana[m] = 0
        self.pending = {"macros": macros, "phys": phys, "lo": lo, "hi": hi,
                        "result": result, "stop": stop, "analyzed": analyzed,
                        "launched": True, "window": window, "timeout": False}
        return result

    def _end_unlaunched(self, run, aborted):
        """A run that launched nothing ends with zero results and the capture kept."""
        self.run_aborted = aborted or run["timeout"]
        self.run_stopped = False
        self.run_fail = False
        self.run_fails = 0
        self.event |= EV_RUN_DONE
        if run["timeout"] and not aborted:
            self.event |= EV_QSC_TIMEOUT
        return run["result"]

    def window_run(self, streams, tables):
        """A slice or table test: March C- over the window's macros as one analyzed
        automatic run, then the window's repairs. Returns the cycles of the run and
        of the repairs."""
        macros = self.window_macros(streams, tables)
        if not macros:
            return 0
        hi = max(self.cfg.depth(m) for m in macros) - 1
        result = self.march(macros, MARCH_CM, False, 0, hi, 0, False, 0, True)
        for m in macros:
            self.ana[m] = 0
        self._apply_counts(macros, result)
        self.analyze(macros, result)
        for m in macros:
            if m >= self.cfg.num_hist:
                self.ecc_trigger[m] = False
        return 10 * (hi + 1) + REPAIR_STEP + self.carry_out_all(macros)

    def _window_repairs(self, run):
        """Pending repairs of the window's macros, or of every macro before mem_ready."""
        if run["window"] is None:
            self.repair_cycles = self.carry_out_all()
        else:
            self.repair_cycles = self.carry_out_all(self.window_macros(*run["window"]))

    def finish_run(self, aborted=False):
        """The software run has ended (seen by the test through STATUS)."""
        run = self.pending
        self.pending = None
        result = run["result"]
        self.run_busy = False
        self.repair_cycles = 0
        if not run["launched"]:
            return self._end_unlaunched(run, aborted)
        if aborted:
            # only fault-free runs are aborted in the tests, so nothing failed
            if result.fails:
                raise ModelError("an aborted run with fails has no defined result")
            self._forget_run(run)
            self.run_aborted = True
            self.run_stopped = False
            self.run_fail = False
            self.run_fails = 0
            self.capture = None
            self.event |= EV_RUN_DONE
            for m in run["macros"]:
                self.fail_cnt[m] = 0
                self.macro_fail &= ~(1 << m)
            self._window_repairs(run)
            self._take_release()
            return result
        self._apply_counts(run["macros"], result)
        if run["analyzed"]:
            self.analyze(run["macros"], result)
        self.run_aborted = False
        self.run_stopped = result.stopped
        self.run_fails = result.run_fails
        self.run_fail = result.run_fails > 0
        self.capture = result.capture
        self.capture_phys = run["phys"]
        if result.stopped:
            self._forget_run(run)
        self.event |= EV_RUN_DONE | (EV_RUN_FAIL if self.run_fail else 0)
        self._window_repairs(run)
        self._take_release()
        return result

    def _take_release(self):
        """A RELEASE written during a software run is taken once the run, the
        analyzer and the repairs have ended."""
        if not self.release_waiting:
            return
        self.release_waiting = False
        self.repair_cycles += self.carry_out_all()
        self.wait_release = False
        self.mem_ready = True
        self.event |= EV_POST_DONE

    # engine accesses

    def engine_served(self, m):
        if self.pending is not None and m in self.pending["macros"]:
            return False
        if self.settle is not None and m in self.settle["macros"]:
            raise ModelError(f"engine access to macro {m} while its fence is arriving")
        if m in self.maybe_fenced_macros():
            raise ModelError(f"engine access to macro {m}, which a transparent verdict "
                             "may fence at any time")
        return self.mem_ready and not self.fenced(m)

    def engine_write(self, m, row, data):
        if not self.engine_served(m):
            self._proto(m)
            return
        self.macros[m].log_write(row, data)

    def engine_read(self, m, row):
        if not self.engine_served(m):
            self._proto(m)
            return 0
        return self.macros[m].log_read(row)

    def _proto(self, m):
        self.proto_err |= 1 << m
        self.event |= EV_PROTO_ERR

    # register file

    def status(self):
        value = 0
        for flag, bit in ((self.run_busy, ST_RUN_BUSY), (self.post_busy or self.fuse_busy,
                          ST_POST_BUSY), (self.mem_ready, ST_MEM_READY),
                          (self.run_fail, ST_RUN_FAIL), (self.run_stopped, ST_RUN_STOPPED),
                          (self.run_aborted, ST_RUN_ABORTED), (self.post_fail, ST_POST_FAIL),
                          (self.fuse_busy, ST_FUSE_BUSY),
                          (self.capture is not None, ST_CAP_VALID),
                          (self.wait_release, ST_WAIT_RELEASE)):
            if flag:
                value |= bit
        return value

    def mapped(self, addr):
        addr &= 0xFFC
        n = self.cfg.num_macros
        return (addr <= FUSE_ERR or PROG0 <= addr < PROG0 + 64
                or FAIL_CNT0 <= addr < FAIL_CNT0 + 4 * n
                or REPAIR0 <= addr < REPAIR0 + 4 * n
                or ANA0 <= addr < ANA0 + 4 * n
                or PROPOSAL0 <= addr < PROPOSAL0 + 4 * n
                or TT_CTRL <= addr <= TT_STATUS
                or FENCE <= addr <= MCE
                or QSC_TIMEOUT <= addr <= DROPPED
                or ECC_CNT0 <= addr < ECC_CNT0 + 4 * n
                or ORIGIN0 <= addr < ORIGIN0 + 4 * n
                or TT_COUNT0 <= addr < TT_COUNT0 + 4 * self.cfg.num_hist)

    def writable(self, addr):
        return addr in (CTRL, RUN_CFG, EVENT, IRQ_EN, BUDGET, MASK, SKIP, ADDR_LO, ADDR_HI,
                        CMP_MASK0, CMP_MASK1, CMP_MASK2, PROTO_ERR, TT_CTRL, TT_LO,
                        TT_HI, FENCE_SET, FENCE_CLR, MCE, QSC_TIMEOUT, SLICE_PERIOD,
                        ECC_THRESH) or PROG0 <= addr < PROG0 + 64 \
            or REPAIR0 <= addr < REPAIR0 + 4 * self.cfg.num_macros

    def read(self, addr):
        """Expected result of a register read."""
        addr &= 0xFFC
        if not self.mapped(addr):
            self.event |= EV_CMD_REJECT
            return Expect(0, ones(32), 1)
        care = ones(32)
        running = self.run_busy
        if addr == ID:
            value = REG_ID_VALUE
        elif addr == CTRL:
            value = self.regs[CTRL] & LOCK
        elif addr in self.regs:
            value = self.regs[addr]
        elif addr == STATUS:
            value = self.status()
            if running:
                care &= ~(ST_RUN_FAIL | ST_RUN_STOPPED | ST_RUN_ABORTED | ST_CAP_VALID)
        elif addr == EVENT:
            self._no_maybe_fence("EVENT")
            value = self.event
            care &= ~(self.event_maybe & ~self.event)
            if self.settle is not None and self.settle["event"] != self.event & EV_FENCE:
                care &= ~EV_FENCE
            if running:
                care &= ~(EV_RUN_DONE | EV_RUN_FAIL)
        elif addr == RUN_FAILS:
            self._not_running(running, "RUN_FAILS")
            value = self.run_fails
        elif CAP_INFO <= addr <= CAP_READ2:
            self._not_running(running, "the capture")
            value = self._capture_reg(addr)
        elif addr == MACRO_FAIL:
            self._not_running(running, "MACRO_FAIL")
            value = self.macro_fail
            care &= ~self.macro_fail_unknown
        elif addr == PROTO_ERR:
            value = self.proto_err
        elif addr == FUSE_ERR:
            value = self.fuse_err
        elif PROG0 <= addr < PROG0 + 64:
            value = self.prog[(addr - PROG0) >> 2]
        elif addr == TT_CTRL:
            value = self.tt_ctrl
        elif addr == TT_LO:
            value = self.tt_lo
        elif addr == TT_HI:
            value = self.tt_hi
        elif addr == TT_STATUS:
            value = 0
            care = 0 if self.tt_running else 1
        elif addr == FENCE:
            self._no_maybe_fence("FENCE")
            value = self.fence
            if self.settle is not None:
                care &= ~(self.settle["fence"] ^ self.fence)
        elif addr in (FENCE_SET, FENCE_CLR):
            value = 0
        elif addr == QSC_TIMEOUT:
            value = self.qsc_timeout
        elif addr == SLICE_PERIOD:
            value = self.slice_period
        elif addr == ECC_THRESH:
            value = self.ecc_thresh
        elif addr == DROPPED:
            value = self.dropped
        elif ORIGIN0 <= addr < ORIGIN0 + 4 * self.cfg.num_macros:
            m = (addr - ORIGIN0) >> 2
            value = self.origin[m]
            care &= ~self.origin_maybe[m]
            if m in self.repair_unknown:
                care = 0
        elif ECC_CNT0 <= addr < ECC_CNT0 + 4 * self.cfg.num_macros:
            value = self.ecc_cnt[(addr - ECC_CNT0) >> 2]
        elif addr == MCE:
            self._no_maybe_fence("MCE")
            value = int(self.mce)
            if self.settle is not None and self.settle["mce"] != self.mce:
                care = 0
        elif addr >= TT_COUNT0:
            m = (addr - TT_COUNT0) >> 2
            value = (min(self.tt_passes[m], 0xFFFF) | min(self.tt_skips[m], 0xFF) << 16
                     | min(self.tt_fails[m], 0xFF) << 24)
            care &= ~self.tt_unknown[m]
        elif addr >= PROPOSAL0:
            m = (addr - PROPOSAL0) >> 2
            value = self.proposal_word(m)
            if self.proposal[m] is None:
                care = 0
            elif m in self.ana_unknown:
                care = self._maybe_care(m, 1, value)
            elif self.settle is not None and m in self.settle["ana"]:
                care &= ~(self.settle["ana"][m][1] ^ value)
        elif addr >= ANA0:
            m = (addr - ANA0) >> 2
            value = self.ana[m]
            if m in self.ana_unknown:
                care = self._maybe_care(m, 0, value)
            elif self.settle is not None and m in self.settle["ana"]:
                care &= ~(self.settle["ana"][m][0] ^ value)
        elif FAIL_CNT0 <= addr < REPAIR0:
            m = (addr - FAIL_CNT0) >> 2
            if self.pending is not None and m in self.pending["macros"]:
                raise ModelError("FAIL_CNT of a running macro")
            value = self.fail_cnt[m]
            if m in self.fail_cnt_range:
                low, high = self.fail_cnt_range[m]
                return Expect(low, care, 0, high)
        else:
            m = (addr - REPAIR0) >> 2
            value = self.macros[m].repair.word()
            if m in self.repair_unknown:
                care = 0
        return Expect(value & care, care, 0)

    @staticmethod
    def _not_running(running, what):
        if running:
            raise ModelError(f"{what} is read while a run is active")

    def _capture_reg(self, addr):
        cap = self.capture
        if cap is None:
            return 0
        if addr == CAP_INFO:
            return 1 << 31 | cap.row << 12 | cap.opi << 9 | cap.elem << 5 | cap.macro
        word = cap.expected if addr < CAP_READ0 else cap.read
        part = ((addr - CAP_EXP0) >> 2) % 3
        return word >> (32 * part) & ones(32)

    def write(self, addr, data, strb=0xF):
        """Register write; returns the error flag."""
        addr &= 0xFFC
        if not self.mapped(addr) or not self.writable(addr) or strb != 0xF:
            return self._reject()
        busy = self.run_busy
        if addr == CTRL:
            if data & START and not self.start_ok():
                return self._reject()
            self.regs[CTRL] = data & LOCK
            if data & START:
                self.start_run()
            if data & ABORT and busy:
                self.finish_run(aborted=True)
            if data & RELEASE and self.wait_release and self.run_busy:
                self.release_waiting = True
            elif data & RELEASE and self.wait_release:
                self.repair_cycles = self.carry_out_all()
                self.wait_release = False
                self.mem_ready = True
                self.event |= EV_POST_DONE
            return 0
        if addr == EVENT:
            self.event &= ~data
            if not self.tt_running:
                self.event_maybe &= ~data
            return 0
        if addr == PROTO_ERR:
            self.proto_err &= ~data
            return 0
        if addr in (FENCE_SET, FENCE_CLR):
            self._no_settle("a fence register write")
            streams = data & ALL_STREAMS
            before = self.fenced_macros()
            if addr == FENCE_SET:
                self.fence |= streams
            elif streams:
                self.fence &= ~streams
                self.table_fence = False
            self._fences_changed(before ^ self.fenced_macros())
            return 0
        if addr == MCE:
            if data & 1:
                self._no_settle("an MCE write")
                self.mce = False
            return 0
        if addr == IRQ_EN:
            self.regs[IRQ_EN] = data & EVENT_BITS
            return 0
        if addr == QSC_TIMEOUT:
            self.qsc_timeout = data & 0xFFFF
            return 0
        if addr == SLICE_PERIOD:
            self.slice_period = data & ones(24)
            return 0
        if addr == ECC_THRESH:
            self.ecc_thresh = data & 0xFF
            return 0
        if REPAIR0 <= addr < REPAIR0 + 4 * self.cfg.num_macros:
            m = (addr - REPAIR0) >> 2
            macro = self.macros[m]
            state, dropped = fuse_check(data, 0, macro.depth, macro.width)
            if not self.wait_release or dropped or self.run_busy or self.repairing:
                return self._reject()
            old = macro.repair
            for bit, before, after in ((OR_ROW0, (old.row0_valid, old.row0),
                                        (state.row0_valid, state.row0)),
                                       (OR_ROW1, (old.row1_valid, old.row1),
                                        (state.row1_valid, state.row1)),
                                       (OR_COL, (old.col_valid, old.col),
                                        (state.col_valid, state.col))):
                if before != after:
                    self.origin[m] |= bit
            self._set_repair(m, state)
            self._drop_pending(m)
            return 0
        if addr == TT_CTRL:
            self.tt_ctrl = data & (TT_SWEEP | 0x1F << 4)
            return 0
        if addr == TT_LO:
            value = data & 0x7FF
            if value > self.tt_hi:
                return self._reject()
            self.tt_lo = value
            return 0
        if addr == TT_HI:
            value = data & 0x7FF
            if value < self.tt_lo or value >= self.cfg.hist_depth:
                return self._reject()
            self.tt_hi = value
            return 0
        if addr == BUDGET:
            value = data & 0xF
            if value == 0 or value > self.cfg.max_active:
                return self._reject()
            self.regs[BUDGET] = value
            return 0
        if busy:
            return self._reject()
        if PROG0 <= addr < PROG0 + 64:
            if self.fuse_busy or self.post_busy:
                return self._reject()
            self.prog[(addr - PROG0) >> 2] = data & 0x3FFF
            return 0
        if addr == MASK:
            value = data & ones(24)
            if popcount(value) > self.cfg.max_active:
                return self._reject()
            self.regs[MASK] = value
            return 0
        widths = {RUN_CFG: 3, SKIP: 16, ADDR_LO: 12, ADDR_HI: 12, CMP_MASK0: 32,
                  CMP_MASK1: 32, CMP_MASK2: 9}
        self.regs[addr] = data & ones(widths[addr])
        return 0

    def _reject(self):
        self.event |= EV_CMD_REJECT
        return 1

    def irq(self):
        if self.event_maybe & self.regs[IRQ_EN] & ~self.event:
            raise ModelError("irq_o depends on transparent events the model cannot predict")
        if self.settle is not None and self.regs[IRQ_EN] & EV_FENCE:
            raise ModelError("irq_o depends on a fence that is still arriving")
        if self.regs[IRQ_EN] & EV_FENCE:
            self._no_maybe_fence("irq_o")
        return bool(self.event & self.regs[IRQ_EN])

    def proposal_word(self, m):
        if self.proposal[m] is None:
            return 0
        return self.proposal[m]

    # transparent tester

    def tt_sweep_start(self, tracked=(), traffic=()):
        """The sweep is enabled. Macros in tracked keep exact counts, which
        tt_passes_done() advances; the others become unpredictable where they
        can change. traffic names the history macros with engine writes."""
        self.tt_running = True
        self.tt_tracked = set(tracked)
        self.event_maybe |= EV_TT_PASS
        for m in range(self.cfg.num_hist):
            if self.fenced(m):
                if m in self.tt_tracked:
                    raise ModelError(f"macro {m} is fenced and cannot be tracked by the sweep")
                continue
            self._tt_untrack(m, traffic)

    def _tt_untrack(self, m, traffic=()):
        """Counts, faulty rows and analysis of a swept macro that the model does not
        follow."""
        macro = self.macros[m]
        rows = range(self.tt_lo, self.tt_hi + 1)
        faulty = any(macro.row_faulty(r) for r in rows)
        if faulty:
            self.event_maybe |= EV_TT_FAIL
        if m in traffic:
            self.tt_unknown[m] |= 0xFF << 16
        if m in self.tt_tracked:
            return
        self.tt_unknown[m] |= 0xFFFF
        if faulty:
            self.tt_unknown[m] |= 0xFF << 24
            if not self.fenced(m):
                self._tt_maybe_pass(m)
            macro.forget(r for r in rows if macro.row_faulty(r))

    def _tt_maybe_pass(self, m):
        """A pass over an untracked macro may end at any time. Stuck cells fail
        whatever the data, so the result of a macro with stuck-at faults only is
        known, and only its time is not. Any other fault may give any result."""
        import copy
        import cmb_bira_model as bm
        macro = self.macros[m]
        if macro.rise or macro.fall or macro.couplings or macro.alias:
            self.ana_unknown[m] = None
            self.tt_maybe_fence.add(m)
            return
        probe = copy.deepcopy(macro)
        probe.unknown = set()
        probe.spare_unknown = [False, False]
        records = []
        for row in range(self.tt_lo, self.tt_hi + 1):
            found = probe.tt_word(row)
            if found:
                records.append(bm.Rec(len(records), 0, 0, *found))
        if not records:
            return
        fm = bm.FaultMap(m, self.cfg.kind(m), macro.depth, macro.width,
                         repair=Repair.from_word(macro.repair.word()),
                         defects=self.defects[m] or bm.Defects())
        ref = bm.reference(fm, records)
        lane = bm.lane_of(records)
        if len(lane.must_rows) > 2 or len(lane.must_cols) > 1:
            ref.verdict, ref.overflow, ref.new_spares = VERDICT_UNREPAIRABLE, True, 0
        if ref.verdict == VERDICT_UNREPAIRABLE:
            self.tt_maybe_fence.add(m)
        if ref.verdict == VERDICT_REPAIR:
            self.repair_unknown.add(m)
        state = ref.proposal if ref.verdict == VERDICT_REPAIR else macro.repair
        result = (ref.verdict | int(ref.overflow) << 2 | ref.new_spares << 3,
                  bm.canonical(state))
        if self.ana_unknown.get(m, result) != result:
            result = None
        self.ana_unknown[m] = result

    def _maybe_care(self, m, part, value):
        alternative = self.ana_unknown[m]
        if alternative is None:
            return 0
        return ones(32) & ~(alternative[part] ^ value)

    def maybe_fenced_macros(self):
        found = set()
        for m in self.tt_maybe_fence:
            stream = self.cfg.stream(m)
            found |= {h for h in range(self.cfg.num_macros) if self.cfg.stream(h) == stream}
        return found

    def _no_maybe_fence(self, what):
        if self.tt_maybe_fence:
            raise ModelError(f"{what} is read while a transparent verdict may fence macros "
                             f"{sorted(self.tt_maybe_fence)}")

    def tt_pass(self, m, traffic_rows=()):
        """One pass over TT_LO to TT_HI of a history macro; returns the fail records.
        A pass with fails is analyzed, and its ANA, PROPOSAL and any fence settle
        like a run's."""
        import cmb_bira_model as bm
        if self.fenced(m):
            raise ModelError(f"macro {m} is fenced and gets no transparent pass")
        macro = self.macros[m]
        fails = []
        for row in range(self.tt_lo, self.tt_hi + 1):
            if row in traffic_rows or (row in macro.unknown and not macro.row_faulty(row)):
                if macro.row_faulty(row):
                    raise ModelError(f"macro {m}: faulty row {row} under engine traffic")
                continue
            found = macro.tt_word(row)
            if found:
                fails.append(found)
        self.tt_passes[m] += 1
        self.tt_fails[m] += len(fails)
        self.ecc_trigger[m] = False
        self.event |= EV_TT_PASS
        if fails:
            self.event |= EV_TT_FAIL
            self._settle_open()
            self.settle["ana"].setdefault(m, (self.ana[m], self.proposal_word(m)))
            records = [bm.Rec(i, 0, 0, row, col, multi)
                       for i, (row, col, multi) in enumerate(fails)]
            self._allocate(m, records, False, transparent=True)
            self.ana_unknown.pop(m, None)
        return fails

    def tt_sweep_stop(self):
        self.tt_running = False
        self.tt_tracked = set()

    # fault response

    def fenced(self, m):
        stream = self.cfg.stream(m)
        if stream is None:
            return self.table_fence
        return bool(self.fence >> stream & 1)

    def fenced_macros(self):
        return {m for m in range(self.cfg.num_macros) if self.fenced(m)}

    def _settle_open(self):
        if self.settle is None:
            self.settle = {"fence": self.fence, "mce": self.mce,
                           "event": self.event & EV_FENCE, "macros": set(), "ana": {}}

    def unrepairable(self, m, transparent=False):
        """A new unrepairable verdict fences the macro's stream, or every stream and
        the tables; the outputs follow within the analyzer's latency. A pass's own
        macro stops being passed, so its exact counts stay valid."""
        self._settle_open()
        before = self.fenced_macros()
        stream = self.cfg.stream(m)
        streams = ALL_STREAMS if stream is None else 1 << stream
        for s in range(NUM_STREAMS):
            if streams >> s & 1 and not self.fence >> s & 1 and self.mem_ready:
                self.retry_pulses[s] += 1
        self.fence |= streams
        if stream is None:
            self.table_fence = True
        self.mce = True
        self.event |= EV_FENCE
        self.fence_raises += 1
        changed = before ^ self.fenced_macros()
        self.settle["macros"] |= changed
        self._fences_changed(changed, m if transparent else None)

    def settled(self):
        self.settle = None

    def clears_around_raise(self, mce_at=None, event_at=None, fence_at=None, streams=0):
        """Software clears of MCE, EVENT.FENCE and FENCE_CLR at cycle offsets from the
        raise of one unrepairable result, whose fence has settled. A clear before the
        raise leaves the bit set, and so does one in its cycle, because the set wins."""
        self.settled()
        if mce_at is not None and mce_at > 0:
            self.mce = False
        if event_at is not None and event_at > 0:
            self.event &= ~EV_FENCE
        if fence_at is not None and fence_at > 0 and streams:
            before = self.fenced_macros()
            self.fence &= ~streams
            self.table_fence = False
            self._fences_changed(before ^ self.fenced_macros())

    def _no_settle(self, what):
        if self.settle is not None:
            raise ModelError(f"{what} while a fence is arriving")

    def _fences_changed(self, macros, own=None):
        for m in sorted(macros):
            if m in self.engine_follow:
                # the generator follows the collar, and drops some of its accesses
                if self.fenced(m):
                    self._proto(m)
            elif m in self.engine_busy:
                raise ModelError(f"the fence of macro {m} changes under engine traffic")
            if self.fenced(m):
                self.tt_maybe_fence.discard(m)
            if self.tt_running and m < self.cfg.num_hist:
                if m == own:
                    continue
                if m in self.tt_tracked:
                    raise ModelError(f"the fence of tracked macro {m} changes in a sweep")
                self._tt_untrack(m)

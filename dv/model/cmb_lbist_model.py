import argparse
import sys
from dataclasses import dataclass, field, replace


class ModelError(Exception):
    """The model cannot predict the result the test asks for."""


@dataclass(frozen=True)
class Config:
    num_seg: int
    num_chains: int
    l_max: int
    seg_len: tuple
    prpg_w: int = 32
    prpg_poly: int = 0x0040_0007
    misr_w: int = 32
    misr_poly: int = 0x04C1_1DB7
    entries: int = 4
    reset_cycles: int = 16
    fifo_depth: int = 4
    idcode: int = 0x1CB1_0001


CONFIGS = {
    "default": Config(4, 32, 1024, (896, 768, 1024, 544)),
    "small": Config(2, 4, 8, (8, 5), entries=2, reset_cycles=4),
    "mixed": Config(4, 40, 64, (9, 1, 23, 64)),
}

# outcomes and status codes
NONE = 0
PASS = 1
FAIL = 2
NOT_RUN = 3
ABORTED = 4
DEFERRED = 5
OUTCOME_NAMES = {NONE: "NONE", PASS: "PASS", FAIL: "FAIL", NOT_RUN: "NOT_RUN",
                 ABORTED: "ABORTED", DEFERRED: "DEFERRED"}

# fault kinds, the code is the first argument of the segment model's set_fault
FAULT_KINDS = ("cap_sa0", "cap_sa1", "cap_str", "cap_stf", "scan_sa0", "scan_sa1")
FAULT_CODES = {kind: code for code, kind in enumerate(FAULT_KINDS)}

PHASE_SPACING = 1 << 26
SETTLE_CYCLES = 5


def ones(width):
    return (1 << width) - 1


def parity(value):
    return bin(value).count("1") & 1


# polynomials over GF(2), bit k the coefficient of x^k
def poly_mulmod(a, b, poly, degree):
    full = poly | 1 << degree
    result = 0
    while b:
        if b & 1:
            result ^= a
        b >>= 1
        a <<= 1
        if a >> degree & 1:
            a ^= full
    return result


def poly_powx(exponent, poly, degree):
    result = 1
    base = 2 if degree > 1 else poly
    while exponent:
        if exponent & 1:
            result = poly_mulmod(result, base, poly, degree)
        base = poly_mulmod(base, base, poly, degree)
        exponent >>= 1
    return result


def prime_factors(value):
    factors = []
    divisor = 2
    while divisor * divisor <= value:
        if value % divisor == 0:
            factors.append(divisor)
            while value % divisor == 0:
                value //= divisor
        divisor += 1 if divisor == 2 else 2
    if value > 1:
        factors.append(value)
    return factors


def is_primitive(poly, degree):
    if not poly & 1:
        return False
    order = (1 << degree) - 1
    if poly_powx(order, poly, degree) != 1:
        return False
    return all(poly_powx(order // factor, poly, degree) != 1
               for factor in prime_factors(order))


def lfsr_step(state, poly, width):
    top = state >> (width - 1) & 1
    state = state << 1 & ones(width)
    return state ^ poly if top else state


def reduce_mod(value, poly, degree, table=None):
    """Remainder of value modulo x^degree + poly."""
    full = poly | 1 << degree
    if table is None:
        while value.bit_length() > degree:
            value ^= full << (value.bit_length() - degree - 1)
        return value
    while value.bit_length() > degree:
        shift = max(value.bit_length() - degree - 8, 0)
        top = value >> (degree + shift)
        value ^= top << (degree + shift) ^ table[top] << shift
    return value


def reduce_table(poly, degree):
    table = []
    for top in range(256):
        table.append(reduce_mod(top << degree, poly, degree))
    return table


# phase shifter
_tap_cache = {}


def prpg_taps(cfg, num_chains=None):
    """Row c has bit k set when x^31 is in x^(k + c*2^26) mod p."""
    num_chains = cfg.num_chains if num_chains is None else num_chains
    key = (cfg.prpg_poly, cfg.prpg_w, num_chains)
    if key not in _tap_cache:
        rows = []
        for chain in range(num_chains):
            power = poly_powx(chain * PHASE_SPACING, cfg.prpg_poly, cfg.prpg_w)
            row = 0
            for bit in range(cfg.prpg_w):
                row |= (power >> (cfg.prpg_w - 1) & 1) << bit
                power = lfsr_step(power, cfg.prpg_poly, cfg.prpg_w)
            rows.append(row)
        _tap_cache[key] = rows
    return _tap_cache[key]


def chain_offset(cfg, chain):
    """x^(chain * 2^26) mod p, the start of a chain's sequence for a seed of one."""
    key = ("offset", cfg.prpg_poly, cfg.prpg_w, chain)
    if key not in _tap_cache:
        _tap_cache[key] = poly_powx(chain * PHASE_SPACING, cfg.prpg_poly, cfg.prpg_w)
    return _tap_cache[key]


def prpg_stream(cfg, seed, chain, length):
    """Scan input bits of one chain for strobes 0 to length-1, strobe 0 the top bit."""
    width = cfg.prpg_w
    state = poly_mulmod(seed, chain_offset(cfg, chain), cfg.prpg_poly, width)
    if cfg.prpg_poly >> (width - 8):
        bits = 0
        for _ in range(length):
            bits = bits << 1 | state >> (width - 1) & 1
            state = lfsr_step(state, cfg.prpg_poly, width)
        return bits
    key = ("byte", cfg.prpg_poly, width)
    if key not in _tap_cache:
        _tap_cache[key] = reduce_table(cfg.prpg_poly, width)
    table = _tap_cache[key]
    mask = ones(width)
    chunks = []
    for _ in range((length + 7) // 8):
        top = state >> (width - 8)
        chunks.append(top)
        state = (state << 8 & mask) ^ table[top]
    bits = int.from_bytes(bytes(chunks), "big")
    return bits >> (len(chunks) * 8 - length)


# entries
@dataclass
class Entry:
    patterns: int = 1
    div: int = 1
    gap: int = 1
    loc: bool = False
    dump: bool = False
    last: bool = False
    valid: bool = True
    seed: int = 1
    mask: int = 0
    signature: int = 0
    reserved: int = 0

    @property
    def captures(self):
        return 2 if self.loc else 1

    def word0(self):
        return (self.patterns & 0xFFFF | (self.div & 0xF) << 16 | (self.gap & 7) << 20
                | int(self.loc) << 23 | int(self.dump) << 24 | (self.reserved & 0x1F) << 25
                | int(self.last) << 30 | int(self.valid) << 31)

    def words(self):
        return [self.word0(), self.seed & 0xFFFF_FFFF, self.mask & 0xFFFF_FFFF,
                self.mask >> 32 & 0xFFFF_FFFF, self.signature & 0xFFFF_FFFF,
                self.signature >> 32 & 0xFFFF_FFFF, 0, 0]

    @classmethod
    def from_words(cls, words):
        word0 = words[0]
        return cls(patterns=word0 & 0xFFFF, div=word0 >> 16 & 0xF, gap=word0 >> 20 & 7,
                   loc=bool(word0 >> 23 & 1), dump=bool(word0 >> 24 & 1),
                   reserved=word0 >> 25 & 0x1F, last=bool(word0 >> 30 & 1),
                   valid=bool(word0 >> 31 & 1), seed=words[1],
                   mask=words[2] | words[3] << 32, signature=words[4] | words[5] << 32)

    def legal(self):
        return (self.valid and self.seed & 0xFFFF_FFFF != 0 and self.patterns & 0xFFFF != 0
                and self.div in (1, 2, 4, 8) and self.gap & 7 != 0)


def rom_address(seg, index, word):
    return seg << 7 | index << 3 | word


def rom_image(cfg, lists):
    """lists: {seg: [Entry, ...]}, gives {word address: word}."""
    image = {}
    for seg, entries in lists.items():
        if not 0 <= seg < cfg.num_seg or len(entries) > cfg.entries:
            raise ModelError(f"list of segment {seg} does not fit the configuration")
        for index, entry in enumerate(entries):
            for word, value in enumerate(entry.words()):
                image[rom_address(seg, index, word)] = value
    return image


# segment
def chain_lengths(cfg, seg):
    longest = cfg.seg_len[seg]
    return [longest - (chain % 4) * longest // 8 for chain in range(cfg.num_chains)]


def x_chain(cfg, seg):
    """Index of the X chain of the segment, or None."""
    return cfg.num_chains - 1 if seg == 0 and cfg.num_chains >= 2 else None


def x_mask(cfg, seg):
    chain = x_chain(cfg, seg)
    return 0 if chain is None else 1 << chain


def functional_chains(cfg, seg):
    return cfg.num_chains - (1 if x_chain(cfg, seg) is not None else 0)


def boundary(chain):
    return chain % 2


@dataclass(frozen=True)
class Fault:
    kind: str
    chain: int
    cell: int

    @property
    def code(self):
        return FAULT_CODES[self.kind]

    def __str__(self):
        return f"{self.kind}:{self.chain}:{self.cell}"

    @classmethod
    def parse(cls, text):
        kind, chain, cell = text.split(":")
        if kind.isdigit():
            kind = FAULT_KINDS[int(kind)]
        return cls(kind, int(chain, 0), int(cell, 0))


class Segment:
    """Cells of one segment as one integer per chain, bit i the cell i."""

    def __init__(self, cfg, seg, faults=()):
        self.cfg = cfg
        self.seg = seg
        self.lengths = chain_lengths(cfg, seg)
        self.longest = cfg.seg_len[seg]
        self.num_chains = cfg.num_chains
        self.num_func = functional_chains(cfg, seg)
        self.xchain = x_chain(cfg, seg)
        self.masks = [ones(length) for length in self.lengths]
        self.cells = [0] * self.num_chains
        self.unknown = [0] * self.num_chains
        self.cap_sa0 = [0] * self.num_chains
        self.cap_sa1 = [0] * self.num_chains
        self.rise = [0] * self.num_chains
        self.fall = [0] * self.num_chains
        self.scan = [[] for _ in range(self.num_chains)]
        faulty = set()
        for fault in faults:
            fault = Fault.parse(fault) if isinstance(fault, str) else fault
            if not 0 <= fault.chain < self.num_chains:
                raise ModelError(f"fault {fault} names no chain of segment {seg}")
            if not 0 <= fault.cell < self.lengths[fault.chain]:
                raise ModelError(f"fault {fault} names no cell of chain {fault.chain}")
            if (fault.chain, fault.cell) in faulty:
                raise ModelError(f"cell of fault {fault} carries a fault already")
            faulty.add((fault.chain, fault.cell))
            bit = 1 << fault.cell
            if fault.kind == "cap_sa0":
                self.cap_sa0[fault.chain] |= bit
            elif fault.kind == "cap_sa1":
                self.cap_sa1[fault.chain] |= bit
            elif fault.kind == "cap_str":
                self.rise[fault.chain] |= bit
            elif fault.kind == "cap_stf":
                self.fall[fault.chain] |= bit
            else:
                self.scan[fault.chain].append((fault.cell, int(fault.kind == "scan_sa1")))
        for stuck in self.scan:
            stuck.sort()

    def capture_inputs(self):
        cells = self.cells
        count = self.num_func
        inputs = []
        for chain in range(self.num_chains):
            if chain == self.xchain:
                value = 0
            else:
                up = cells[(chain + 1) % count]
                down = cells[(chain + count - 1) % count]
                value = (cells[chain] << 1 | boundary(chain)) ^ (up & ~(down >> 1))
            value = (value & ~self.cap_sa0[chain] | self.cap_sa1[chain]) & self.masks[chain]
            inputs.append(value)
        return inputs

    def capture(self, captures):
        first = self.capture_inputs()
        self.cells = first
        self._capture_unknown()
        if captures == 2:
            second = self.capture_inputs()
            for chain in range(self.num_chains):
                keep = (self.rise[chain] & ~first[chain] & second[chain]
                        | self.fall[chain] & first[chain] & ~second[chain])
                second[chain] = second[chain] & ~keep | self.cells[chain] & keep
            self.cells = second
            self._capture_unknown()

    def _capture_unknown(self):
        if self.xchain is not None:
            chain = self.xchain
            self.unknown[chain] = self.masks[chain] & ~(self.cap_sa0[chain] | self.cap_sa1[chain])

    def _shift(self, cells, stream, chain, strobes, known):
        """Shift a chain by strobes cells, stream strobe 0 the top bit."""
        length = self.lengths[chain]
        mask = self.masks[chain]
        stuck = self.scan[chain]
        if not stuck:
            out = cells << (strobes - length) | stream >> length
            return out & ones(strobes), stream & mask
        top_cell, top_value = stuck[-1]
        if known:
            top_value = 0
        kept = length - top_cell
        out = (cells >> top_cell) << (strobes - kept)
        if top_value:
            out |= ones(strobes - kept)
        new = stream & mask
        for cell, value in stuck:
            if known:
                value = 0
            new = new & ones(cell) | (mask & ~ones(cell) if value else 0)
        return out, new

    def shift(self, streams, strobes):
        """Shift every chain, gives the scan output bits of each chain."""
        outs = []
        unknown_outs = []
        for chain in range(self.num_chains):
            out, self.cells[chain] = self._shift(self.cells[chain], streams[chain], chain,
                                                 strobes, False)
            outs.append(out)
            if self.unknown[chain]:
                xout, self.unknown[chain] = self._shift(self.unknown[chain], 0, chain,
                                                        strobes, True)
            else:
                xout = 0
            unknown_outs.append(xout)
        return outs, unknown_outs


# one test
@dataclass
class Result:
    outcome: int
    signature: int = None
    dump: list = field(default_factory=list)
    dump_unknown: list = field(default_factory=list)
    strobes: int = 0
    captures: int = 0
    slices: list = field(default_factory=list)

    @property
    def known(self):
        return self.signature is not None


def _check_entry(cfg, seg, entry):
    if not 0 <= seg < cfg.num_seg:
        raise ModelError(f"segment {seg} is not in the configuration")
    if entry.patterns * (cfg.seg_len[seg] + 1) * cfg.num_chains > 50_000_000:
        raise ModelError("test too long for the model")


def _fold_word(cfg, words):
    value = 0
    for bit, word in enumerate(words):
        value ^= word << bit
    return value


def _transpose(outs, unknown_outs, chains, length):
    slices = []
    for index in range(length):
        bit = length - 1 - index
        bits = 0
        unknown = 0
        for chain in chains:
            bits |= (outs[chain] >> bit & 1) << chain
            unknown |= (unknown_outs[chain] >> bit & 1) << chain
        slices.append((bits & ~unknown, unknown))
    return slices


def run_test(cfg, seg, entry, faults=(), functional_state=None, slices=False):
    """Signature and dump of one entry on one segment, as the block computes them.

    With slices set, the result also lists every unmasked slice of every unload as
    (pattern, index, bits, unknown bits)."""
    cfg = CONFIGS[cfg] if isinstance(cfg, str) else cfg
    _check_entry(cfg, seg, entry)
    if not entry.legal():
        return Result(NOT_RUN)
    segment = Segment(cfg, seg, faults)
    if functional_state is not None:
        segment.cells = [value & mask for value, mask in zip(functional_state, segment.masks)]
    longest = segment.longest
    patterns = entry.patterns
    total = longest * (patterns + 1)
    streams = [prpg_stream(cfg, entry.seed, chain, total) for chain in range(cfg.num_chains)]
    used = [chain for chain in range(cfg.num_chains) if not entry.mask >> chain & 1]
    width = cfg.misr_w
    key = ("misr", cfg.misr_poly, width)
    if key not in _tap_cache:
        _tap_cache[key] = reduce_table(cfg.misr_poly, width)
    table = _tap_cache[key]
    misr = 0
    unknown = False
    dump = []
    dump_unknown = []
    all_slices = []

    for window in range(patterns + 1):
        shift = longest * (patterns - window)
        window_streams = [stream >> shift & ones(longest) for stream in streams]
        outs, unknown_outs = segment.shift(window_streams, longest)
        if window:
            folded = [0] * width
            for chain in used:
                folded[chain % width] ^= outs[chain]
                if unknown_outs[chain]:
                    unknown = True
            misr = reduce_mod(misr << longest ^ _fold_word(cfg, folded), cfg.misr_poly,
                              width, table)
            if (window == patterns and entry.dump) or slices:
                unload = _transpose(outs, unknown_outs, used, longest)
                if slices:
                    all_slices += [(window, index, bits, unknown)
                                   for index, (bits, unknown) in enumerate(unload)]
                if window == patterns and entry.dump:
                    dump = [(index, bits) for index, (bits, _) in enumerate(unload)]
                    dump_unknown = [unknown for _, unknown in unload]
        if window < patterns:
            segment.capture(entry.captures)

    result = Result(NOT_RUN, dump=dump, dump_unknown=dump_unknown, strobes=total,
                    captures=patterns * entry.captures, slices=all_slices)
    if unknown:
        result.outcome = None
        return result
    result.signature = misr
    result.outcome = PASS if misr == entry.signature & ones(width) else FAIL
    return result


def run_test_slow(cfg, seg, entry, faults=(), functional_state=None):
    """The same test strobe by strobe and cell by cell, to check run_test."""
    cfg = CONFIGS[cfg] if isinstance(cfg, str) else cfg
    _check_entry(cfg, seg, entry)
    if not entry.legal():
        return Result(NOT_RUN)
    segment = Segment(cfg, seg, faults)
    lengths = segment.lengths
    count = segment.num_func
    num_chains = cfg.num_chains
    taps = prpg_taps(cfg)
    cells = [[0] * length for length in lengths]
    if functional_state is not None:
        cells = [[value >> cell & 1 for cell in range(length)]
                 for value, length in zip(functional_state, lengths)]
    unknown = [[0] * length for length in lengths]
    stuck = {(fault.chain, fault.cell): fault for fault in
             (Fault.parse(f) if isinstance(f, str) else f for f in faults)}

    def cell_at(chain, index):
        if index == -1:
            return boundary(chain)
        return cells[chain][index] if 0 <= index < lengths[chain] else 0

    def capture_inputs():
        inputs = []
        for chain in range(num_chains):
            row = []
            for index in range(lengths[chain]):
                if chain == segment.xchain:
                    value = 0
                else:
                    up = (chain + 1) % count
                    down = (chain + count - 1) % count
                    value = cell_at(chain, index - 1) ^ (
                        cell_at(up, index) & (1 - cell_at(down, index + 1)))
                fault = stuck.get((chain, index))
                if fault is not None and fault.kind in ("cap_sa0", "cap_sa1"):
                    value = int(fault.kind == "cap_sa1")
                row.append(value)
            inputs.append(row)
        return inputs

    def capture_unknown():
        if segment.xchain is not None:
            chain = segment.xchain
            for index in range(lengths[chain]):
                fault = stuck.get((chain, index))
                unknown[chain][index] = int(
                    fault is None or fault.kind not in ("cap_sa0", "cap_sa1"))

    state = entry.seed
    misr = 0
    width = cfg.misr_w
    longest = segment.longest
    dump = []
    dump_unknown = []
    has_unknown = False
    used_mask = ~entry.mask & ones(num_chains)
    for window in range(entry.patterns + 1):
        for index in range(longest):
            scan_in = [parity(state & taps[chain]) for chain in range(num_chains)]
            out = 0
            out_unknown = 0
            for chain in range(num_chains):
                out |= cells[chain][-1] << chain
                out_unknown |= unknown[chain][-1] << chain
                cells[chain] = [scan_in[chain]] + cells[chain][:-1]
                unknown[chain] = [0] + unknown[chain][:-1]
                for cell in range(lengths[chain]):
                    fault = stuck.get((chain, cell))
                    if fault is not None and fault.kind.startswith("scan"):
                        cells[chain][cell] = int(fault.kind == "scan_sa1")
                        unknown[chain][cell] = 0
            state = lfsr_step(state, cfg.prpg_poly, cfg.prpg_w)
            if window:
                used = out & used_mask
                if out_unknown & used_mask:
                    has_unknown = True
                word = 0
                for chain in range(num_chains):
                    word ^= (used >> chain & 1) << (chain % width)
                misr = lfsr_step(misr, cfg.misr_poly, width) ^ word
                if window == entry.patterns and entry.dump:
                    dump.append((index, used & ~out_unknown))
                    dump_unknown.append(out_unknown & used_mask)
        if window < entry.patterns:
            first = capture_inputs()
            cells = [row[:] for row in first]
            capture_unknown()
            if entry.captures == 2:
                second = capture_inputs()
                for chain in range(num_chains):
                    for index in range(lengths[chain]):
                        fault = stuck.get((chain, index))
                        if fault is None:
                            continue
                        before = first[chain][index]
                        after = second[chain][index]
                        if (fault.kind == "cap_str" and (before, after) == (0, 1)
                                or fault.kind == "cap_stf" and (before, after) == (1, 0)):
                            second[chain][index] = cells[chain][index]
                cells = second
                capture_unknown()

    result = Result(NOT_RUN, dump=dump, dump_unknown=dump_unknown,
                    strobes=longest * (entry.patterns + 1),
                    captures=entry.patterns * entry.captures)
    if has_unknown:
        result.outcome = None
        return result
    result.signature = misr
    result.outcome = PASS if misr == entry.signature & ones(width) else FAIL
    return result


def signature(cfg, seg, entry, faults=()):
    result = run_test(cfg, seg, entry, faults)
    if not entry.legal():
        raise ModelError("an illegal entry has no signature")
    if result.signature is None:
        raise ModelError("signature unknown, the X chain is not masked")
    return result.signature


def with_signature(cfg, seg, entry, faults=()):
    """The entry with the expected signature of a fault-free (or the given) segment."""
    return replace(entry, signature=signature(cfg, seg, entry, faults))


def detects(cfg, seg, entry, fault):
    good = signature(cfg, seg, entry)
    return run_test(cfg, seg, entry, (fault,)).signature != good


# lists, as POST and the slices walk them
@dataclass
class Step:
    index: int
    entry: Entry
    result: Result

    @property
    def outcome(self):
        return self.result.outcome


def list_outcomes(cfg, seg, entries, faults=(), rom_errors=()):
    """Outcomes of a segment's list from entry 0. rom_errors: (index, word) pairs."""
    cfg = CONFIGS[cfg] if isinstance(cfg, str) else cfg
    steps = []
    errors = {index for index, _ in rom_errors}
    for index in range(cfg.entries):
        entry = entries[index] if index < len(entries) else Entry(valid=False, patterns=0,
                                                                  seed=0, div=0, gap=0)
        if index in errors or not entry.legal():
            steps.append(Step(index, entry, Result(NOT_RUN)))
            break
        steps.append(Step(index, entry, run_test(cfg, seg, entry, faults)))
        if entry.last:
            break
    return steps


def next_entry(cfg, entries, index, outcome):
    """Entry a segment's next slice runs after the slice that ran entry index."""
    cfg = CONFIGS[cfg] if isinstance(cfg, str) else cfg
    entry = entries[index] if index < len(entries) else None
    if outcome == NOT_RUN or entry is None or entry.last or index == cfg.entries - 1:
        return 0
    return index + 1


@dataclass
class Record:
    status: int = NONE
    signature: int = 0
    fail_cnt: int = 0
    fail_entry: int = 0


def apply_record(record, step):
    """Segment record after one step of its list."""
    outcome = step.outcome
    if outcome in (PASS, FAIL):
        record.status = outcome
        record.signature = step.result.signature
        if outcome == FAIL:
            record.fail_cnt = min(record.fail_cnt + 1, 0xFFFF)
            record.fail_entry = step.index
    elif outcome == NOT_RUN:
        record.status = outcome
        record.fail_cnt = min(record.fail_cnt + 1, 0xFFFF)
        record.fail_entry = step.index
    return record


@dataclass
class PostResult:
    failed: int
    tested: int
    records: list
    steps: dict

    @property
    def passed(self):
        return self.failed == 0


def post(cfg, lists, faults=None, rom_errors=None):
    """POST over every segment. faults and rom_errors are per segment."""
    cfg = CONFIGS[cfg] if isinstance(cfg, str) else cfg
    faults = faults or {}
    rom_errors = rom_errors or {}
    failed = 0
    tested = 0
    records = []
    steps = {}
    for seg in range(cfg.num_seg):
        seg_steps = list_outcomes(cfg, seg, lists.get(seg, []), faults.get(seg, ()),
                                  rom_errors.get(seg, ()))
        record = Record()
        for step in seg_steps:
            apply_record(record, step)
            if step.outcome in (FAIL, NOT_RUN, None):
                failed |= 1 << seg
        tested |= 1 << seg
        records.append(record)
        steps[seg] = seg_steps
    return PostResult(failed, tested, records, steps)


# cycles of one test, relative to I
def pattern_period(length, div, gap, captures):
    return length * div + 2 * gap + captures


def load_cycles(length, div, gap):
    return gap + length * div


def fixed_cost_limit(length, div, gap, reset_cycles=16):
    """Bound of the fixed cost of a test with a ROM answering within four cycles."""
    limit = length * div + gap + reset_cycles + 48
    if reset_cycles <= 16:
        limit = min(limit, length * div + 2 * gap + 64)
    return limit


def test_cycles(cfg, seg, entry):
    cfg = CONFIGS[cfg] if isinstance(cfg, str) else cfg
    length = cfg.seg_len[seg]
    div, gap, captures = entry.div, entry.gap, entry.captures
    period = pattern_period(length, div, gap, captures)
    start = SETTLE_CYCLES
    begins = [start + gap + length * div + (p - 1) * period
              for p in range(1, entry.patterns + 1)]
    end = start + gap + length * div + entry.patterns * period
    reset = cfg.reset_cycles
    return {
        "I": 0,
        "test_rise": 1,
        "reset_release": 2,
        "A": start,
        "load": load_cycles(length, div, gap),
        "period": period,
        "B": begins,
        "E": end,
        "reset_fall": end + 1,
        "test_fall": end + 2,
        "reset_rise": end + reset + 1,
        "iso_fall": end + reset + 3,
    }


def strobe_cycles(cfg, seg, entry):
    """Cycles (relative to I) of every strobe of a test without stalls."""
    times = test_cycles(cfg, seg, entry)
    length = cfg.seg_len[seg]
    div, gap = entry.div, entry.gap
    cycles = [times["A"] + gap + k * div + div - 1 for k in range(length)]
    for begin in times["B"]:
        cycles += [begin + 2 * gap + entry.captures + k * div + div - 1 for k in range(length)]
    return cycles


def capture_cycles(cfg, seg, entry):
    times = test_cycles(cfg, seg, entry)
    return [begin + entry.gap + pulse for begin in times["B"]
            for pulse in range(entry.captures)]


# random stimulus
def random_entry(cfg, seg, rng, max_patterns=8, dump=None, loc=None):
    """A legal entry with the X chain masked and its fault-free signature."""
    cfg = CONFIGS[cfg] if isinstance(cfg, str) else cfg
    mask = rng.getrandbits(cfg.num_chains) if rng.random() < 0.5 else 0
    mask &= rng.getrandbits(cfg.num_chains)
    mask |= x_mask(cfg, seg)
    entry = Entry(patterns=rng.randint(1, max_patterns), div=rng.choice((1, 2, 4, 8)),
                  gap=rng.randint(1, 7),
                  loc=rng.random() < 0.5 if loc is None else loc,
                  dump=bool(dump), seed=rng.randint(1, 0xFFFF_FFFF), mask=mask)
    return with_signature(cfg, seg, entry)


def random_fault(cfg, seg, rng, kinds=FAULT_KINDS):
    cfg = CONFIGS[cfg] if isinstance(cfg, str) else cfg
    chain = rng.randrange(functional_chains(cfg, seg))
    return Fault(rng.choice(kinds), chain, rng.randrange(chain_lengths(cfg, seg)[chain]))


def main(argv=None):
    parser = argparse.ArgumentParser(description="signature of one logic BIST test")
    parser.add_argument("--cfg", default="small", choices=sorted(CONFIGS))
    parser.add_argument("--seg", type=int, default=0)
    parser.add_argument("--seed", type=lambda text: int(text, 0), default=1)
    parser.add_argument("--patterns", type=int, default=1)
    parser.add_argument("--div", type=int, default=1)
    parser.add_argument("--gap", type=int, default=1)
    parser.add_argument("--loc", action="store_true")
    parser.add_argument("--dump", action="store_true")
    parser.add_argument("--mask", type=lambda text: int(text, 0), default=None,
                        help="chain mask, the X chain alone by default")
    parser.add_argument("--fault", action="append", default=[],
                        help="kind:chain:cell, kind one of " + ", ".join(FAULT_KINDS))
    parser.add_argument("--words", action="store_true", help="print the ROM words too")
    args = parser.parse_args(argv)
    cfg = CONFIGS[args.cfg]
    mask = x_mask(cfg, args.seg) if args.mask is None else args.mask
    entry = Entry(patterns=args.patterns, div=args.div, gap=args.gap, loc=args.loc,
                  dump=args.dump, seed=args.seed, mask=mask)
    result = run_test(cfg, args.seg, entry, [Fault.parse(text) for text in args.fault])
    if result.outcome == NOT_RUN:
        print("entry illegal: NOT_RUN")
        return 1
    digits = (cfg.misr_w + 3) // 4
    text = "unknown" if result.signature is None else f"{result.signature:0{digits}x}"
    print(f"signature {text}")
    times = test_cycles(cfg, args.seg, entry)
    print(f"period {times['period']} load {times['load']} E {times['E']} "
          f"release {times['iso_fall']}")
    if args.words:
        entry = replace(entry, signature=result.signature or 0)
        for word, value in enumerate(entry.words()[:6]):
            print(f"word {word} {value:08x}")
    for (index, bits), unknown in zip(result.dump, result.dump_unknown):
        extra = f" unknown {unknown:x}" if unknown else ""
        print(f"dump {index} {bits:0{(cfg.num_chains + 3) // 4}x}{extra}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

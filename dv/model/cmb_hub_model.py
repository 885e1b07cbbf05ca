import argparse
import sys
from dataclasses import dataclass, field

import cmb_hub_scan


class ModelError(Exception):
    """The model cannot predict the result the test asks for."""


@dataclass(frozen=True)
class Config:
    neng: int = 8
    nchild: int = 3
    fuse_words: int = 256
    idcode: int = 0x1CB2_0001

    @property
    def nport(self):
        return 2 * self.neng + self.nchild

    @property
    def nword(self):
        return MACROS * self.neng

    @property
    def fuse_addr_w(self):
        return self.fuse_words.bit_length() - 1


MACROS = 24

CONFIGS = {
    "default": Config(),
    "small": Config(2, 1, 16),
}


def ones(width):
    return (1 << width) - 1


def bit_count(value):
    return bin(value).count("1")


# register map
ID = 0x000
CTRL = 0x004
COLLECT_MASK = 0x008
COLLECT_PERIOD = 0x00C
STATUS = 0x010
EVENT = 0x014
IRQ_EN = 0x018
FUSE_NEXT = 0x01C
LOAD_ERR_CNT = 0x020
ERR = 0x024
LINK = 0x028
STORE0 = 0x400
ENGINE_WINDOW = 0x1000


def DIRTY(e):
    return 0x040 + 4 * e


def HELD(e):
    return 0x060 + 4 * e


def UNREP(e):
    return 0x080 + 4 * e


def STORE(e, m):
    return STORE0 + 0x80 * e + 4 * m


def ENGINE_REG(e, offset):
    return ENGINE_WINDOW * (e + 1) + offset


ID_VALUE = 0x4855_4201

# CTRL commands
COLLECT = 1 << 0
PROGRAM = 1 << 1
RELOAD = 1 << 2
ABORT = 1 << 3

# STATUS fields and CMD codes
ST_READY = 1 << 0
ST_BUSY = 1 << 1
ST_LOADING = 1 << 4
ST_PERIODIC = 1 << 5
ST_HUB_ERR = 1 << 6
CMD_NONE, CMD_COLLECT, CMD_PROGRAM, CMD_RELOAD = range(4)
CMD_CODES = {COLLECT: CMD_COLLECT, PROGRAM: CMD_PROGRAM, RELOAD: CMD_RELOAD}

# EVENT bits
EVENT_NAMES = ("LOAD_DONE", "LOAD_ERR", "COLLECT_DONE", "COLLECT_ERR", "CHANGED", "PROG_DONE",
               "PROG_FAIL", "FUSE_FULL", "PARITY_ERR", "CMD_REJECT", "LINK_REFUSED",
               "LINK_LOST")
(EV_LOAD_DONE, EV_LOAD_ERR, EV_COLLECT_DONE, EV_COLLECT_ERR, EV_CHANGED, EV_PROG_DONE,
 EV_PROG_FAIL, EV_FUSE_FULL, EV_PARITY_ERR, EV_CMD_REJECT, EV_LINK_REFUSED,
 EV_LINK_LOST) = (1 << bit for bit in range(12))
EVENT_MASK = ones(12)

# engine registers the collector reads
ENG_STATUS = 0x00C
ENG_REPAIR0 = 0x180
ENG_ORIGIN0 = 0x480
ENG_MEM_READY = 1 << 2
ORIGIN_FIELD = 0x7
ORIGIN_PENDING = 1 << 4
ORIGIN_UNREPAIRABLE = 1 << 5


def ENG_REPAIR(m):
    return ENG_REPAIR0 + 4 * m


def ENG_ORIGIN(m):
    return ENG_ORIGIN0 + 4 * m


# record header
MARKER = 0xC000_0000
VOID = 0x2000_0000
RESERVED = 0x1FFF_0000
CRC_POLY = 0x07
CRC_INIT = 0xFF


# crc-8, msb first
def crc8_bits(value, width, crc=CRC_INIT):
    for bit in range(width - 1, -1, -1):
        feedback = (crc >> 7 & 1) ^ (value >> bit & 1)
        crc = crc << 1 & 0xFF
        if feedback:
            crc ^= CRC_POLY
    return crc


def _crc8_table():
    table = []
    for byte in range(256):
        crc = byte
        for _ in range(8):
            crc = (crc << 1 ^ CRC_POLY if crc & 0x80 else crc << 1) & 0xFF
        table.append(crc)
    return table


CRC8_TABLE = _crc8_table()


def crc8_bytes(data, crc=CRC_INIT):
    for byte in data:
        crc = CRC8_TABLE[crc ^ byte]
    return crc


def crc_message(header, word):
    """The 56 bits the CRC covers, as one integer."""
    return (header & ~(MARKER | VOID) & 0xFFFF_FFFF) >> 8 << 32 | word & 0xFFFF_FFFF


def record_crc(engine, macro, word, reserved=0):
    header = (reserved & 0x1FFF) << 16 | (engine & 7) << 13 | (macro & 0x1F) << 8
    return crc8_bytes(crc_message(header, word).to_bytes(7, "big"))


def record_crc_bitwise(engine, macro, word, reserved=0):
    header = (reserved & 0x1FFF) << 16 | (engine & 7) << 13 | (macro & 0x1F) << 8
    return crc8_bits(crc_message(header, word), 56)


@dataclass
class Record:
    engine: int
    macro: int
    word: int
    marker: int = 3
    void: bool = False
    reserved: int = 0
    crc: int = None

    def __post_init__(self):
        if self.crc is None:
            self.crc = record_crc(self.engine, self.macro, self.word, self.reserved)

    def header(self):
        return ((self.marker & 3) << 30 | int(self.void) << 29 | (self.reserved & 0x1FFF) << 16
                | (self.engine & 7) << 13 | (self.macro & 0x1F) << 8 | self.crc & 0xFF)

    def body(self):
        """Header without its marker, as step 4 of PROGRAM writes it."""
        return self.header() & ~MARKER

    def words(self):
        return [self.header(), self.word & 0xFFFF_FFFF]

    @classmethod
    def decode(cls, header, word):
        return cls(engine=header >> 13 & 7, macro=header >> 8 & 0x1F, word=word,
                   marker=header >> 30 & 3, void=bool(header >> 29 & 1),
                   reserved=header >> 16 & 0x1FFF, crc=header & 0xFF)

    def crc_ok(self):
        return self.crc == record_crc(self.engine, self.macro, self.word, self.reserved)


# pair classes
BLANK = "blank"
VOIDED = "void"
VALID = "valid"
BAD = "bad"


def classify(cfg, header, header_err, word, word_err):
    if not header_err and not word_err and header == 0 and word == 0:
        return BLANK
    if not header_err and header & VOID:
        return VOIDED
    record = Record.decode(header, word)
    if (not header_err and not word_err and record.marker == 3 and record.reserved == 0
            and record.crc_ok() and record.engine < cfg.neng and record.macro < MACROS):
        return VALID
    return BAD


def cut_pair(record, ops):
    """Pair contents of a record whose PROGRAM was cut after ops fuse operations."""
    if ops <= 2:
        return 0, 0
    if ops == 3:
        return 0, record.word
    if ops <= 6:
        return record.body(), record.word
    return record.header(), record.word


# repair words whose CRC equals that of zero
BLIND_WORDS = (0x8380_0000, 0x0000_0107, 0x0107_0000, 0x41C0_0000)


def random_word(rng):
    """A repair word in the fuse word layout, now and then one the CRC cannot see."""
    if rng.random() < 0.1:
        return rng.choice(BLIND_WORDS)
    word = 0
    if rng.random() < 0.7:
        word |= 1 << 31 | rng.getrandbits(11) << 20
    if rng.random() < 0.4:
        word |= 1 << 19 | rng.getrandbits(11) << 8
    if rng.random() < 0.3:
        word |= 1 << 7 | rng.getrandbits(7)
    return word


def random_pair(cfg, rng, kind, engine=None, macro=None):
    """(header, word) of one pair of the kind valid, void, bad or cut."""
    engine = rng.randrange(cfg.neng) if engine is None else engine
    macro = rng.randrange(MACROS) if macro is None else macro
    record = Record(engine, macro, random_word(rng))
    if kind == "valid":
        return tuple(record.words())
    if kind == "void":
        return record.header() | VOID, record.word
    if kind == "cut":
        return cut_pair(record, rng.choice((3, 4, 5, 6)))
    choice = rng.randrange(7)
    header, word = record.words()
    if choice == 0:
        return header ^ 1 << rng.randrange(8), word
    if choice == 1:
        return header, word ^ 1 << rng.randrange(32) if word else 1
    if choice == 2:
        return header & ~MARKER | rng.choice((0, 1, 2)) << 30, word
    if choice == 3:
        return header | 1 << rng.randrange(16, 29), word
    if choice == 4 and cfg.neng < 8:
        return Record(rng.randrange(cfg.neng, 8), macro, word).words()[0], word
    if choice == 5:
        return Record(engine, rng.randrange(MACROS, 32), word).words()[0], word
    return 0, word | 1


def random_image(cfg, rng, used=None):
    """A fuse image of used pairs of every class, drawn from a few macros so that later
    records replace earlier ones."""
    pairs = cfg.fuse_words // 2
    used = rng.randrange(1, pairs + 1) if used is None else used
    pool = [(rng.randrange(cfg.neng), rng.randrange(MACROS)) for _ in range(max(3, used // 3))]
    image = [0] * cfg.fuse_words
    for pair in range(used):
        draw = rng.random()
        if draw < 0.12:
            continue
        kind = ("valid" if draw < 0.6 else "void" if draw < 0.72 else "bad" if draw < 0.86
                else "cut")
        engine, macro = rng.choice(pool)
        image[2 * pair], image[2 * pair + 1] = random_pair(cfg, rng, kind, engine, macro)
    return image


def random_read_errors(cfg, rng, image, count):
    """(word, 1) read errors, one of them on the pair after the last pair in use."""
    last = max((address for address, word in enumerate(image) if word), default=-1) // 2
    addresses = set()
    if last + 1 < cfg.fuse_words // 2:
        addresses.add(2 * (last + 1) + rng.randrange(2))
    while len(addresses) < count:
        addresses.add(rng.randrange(cfg.fuse_words))
    return [(address, 1) for address in sorted(addresses)]


def image_of(cfg, records, pairs=None):
    """Fuse image with the records (Record or (header, word)) from pair 0 on."""
    image = [0] * cfg.fuse_words
    for pair, record in enumerate(records) if pairs is None else zip(pairs, records):
        words = record.words() if isinstance(record, Record) else list(record)
        image[2 * pair], image[2 * pair + 1] = words
    return image


# fuse array
class FuseArray:
    """Programs by OR. Read and program errors are taken from lists that tests fill:
    read_errors and program_errors hold [address, count] entries that fail the next
    count operations on that address, and read_error_at and program_error_at hold the
    sequence numbers (from 0) of operations that fail. Extra bits blow with every
    program of their word. With freeze_after set, programs after that many leave the
    image alone, as a power loss would."""

    def __init__(self, cfg, image=None):
        self.cfg = cfg
        self.words = list(image) if image is not None else [0] * cfg.fuse_words
        if len(self.words) != cfg.fuse_words:
            raise ModelError("fuse image does not match fuse_words")
        self.unblowable = {}
        self.extra = {}
        self.read_errors = []
        self.program_errors = []
        self.read_error_at = set()
        self.program_error_at = set()
        self.blow_on_error = True
        self.freeze_after = None
        self.reads = 0
        self.programs = 0
        self.log = []

    def copy_image(self):
        return list(self.words)

    def set_read_error(self, address, count):
        """As the testbench's array does it: the count replaces any count left."""
        self.read_errors = [entry for entry in self.read_errors if entry[0] != address]
        self.read_errors.append([address, count])

    def set_program_error(self, address, count):
        self.program_errors = [entry for entry in self.program_errors if entry[0] != address]
        self.program_errors.append([address, count])

    def _take(self, entries, at, count, address):
        fail = count in at
        for entry in entries:
            if entry[0] == address and entry[1] > 0:
                entry[1] -= 1
                fail = True
                break
        return fail

    def read(self, address):
        err = self._take(self.read_errors, self.read_error_at, self.reads, address)
        self.reads += 1
        data = self.words[address]
        self.log.append(("rd", address, data, err))
        return data, err

    def program(self, address, data):
        err = self._take(self.program_errors, self.program_error_at, self.programs, address)
        self.programs += 1
        frozen = self.freeze_after is not None and self.programs > self.freeze_after
        if not frozen and (not err or self.blow_on_error):
            blown = data & ~self.unblowable.get(address, 0) | self.extra.get(address, 0)
            self.words[address] |= blown & 0xFFFF_FFFF
        self.log.append(("pg", address, data, err))
        return err


# engine models the collector reads
@dataclass
class Engine:
    mem_ready: bool = True
    repair: list = field(default_factory=lambda: [0] * MACROS)
    origin: list = field(default_factory=lambda: [0] * MACROS)
    in_reset: bool = False
    pslverr_reads: set = field(default_factory=set)
    pslverr_offsets: set = field(default_factory=set)
    reset_before_read: int = None
    status_extra: int = 0
    regs: dict = field(default_factory=dict)

    def status(self):
        return self.status_extra & ~ENG_MEM_READY | (ENG_MEM_READY if self.mem_ready else 0)

    def read(self, offset):
        if offset == ENG_STATUS:
            return self.status()
        if ENG_REPAIR0 <= offset < ENG_REPAIR0 + 4 * MACROS and offset % 4 == 0:
            return self.repair[(offset - ENG_REPAIR0) // 4]
        if ENG_ORIGIN0 <= offset < ENG_ORIGIN0 + 4 * MACROS and offset % 4 == 0:
            return self.origin[(offset - ENG_ORIGIN0) // 4]
        return self.regs.get(offset, 0)


def collect_reads():
    """Engine offsets in the order of one engine's collect, read index from 0."""
    offsets = [ENG_STATUS]
    for m in range(MACROS):
        offsets += [ENG_REPAIR(m), ENG_ORIGIN(m)]
    return offsets


# repair store
def word_parity(word):
    return bit_count(word & 0xFFFF) & 1 | (bit_count(word >> 16 & 0xFFFF) & 1) << 1


@dataclass
class LoadResult:
    classes: list
    error_count: int
    fuse_next: int
    store: list


@dataclass
class ProgramResult:
    ops: list
    records: list
    voided: list
    passed_over: list
    failed: list
    corrupted: list = field(default_factory=list)
    full: bool = False
    aborted: bool = False


@dataclass
class CollectResult:
    reads: list
    written: list
    skipped: list
    errors: list
    aborted: bool = False


class Hub:
    """The hub's repair side at the level of transactions."""

    def __init__(self, cfg="default", fuse=None, engines=None):
        self.cfg = CONFIGS[cfg] if isinstance(cfg, str) else cfg
        self.fuse = fuse if fuse is not None else FuseArray(self.cfg)
        self.engines = engines if engines is not None else [Engine() for _ in range(self.cfg.neng)]
        self.links = 0
        self.last = None
        self.power_on()

    # resets and load
    def power_on(self):
        """rst_ni low, then released: every register at reset, then the load."""
        cfg = self.cfg
        self.unrep = [0] * cfg.neng
        self.collect_mask = ones(cfg.neng)
        self.collect_period = 0
        self.event = 0
        self.irq_en = 0
        self.hub_err = False
        self.fuse_next = 0
        self.load_err_cnt = 0
        self.running = None
        self.periodic = False
        self.loading = False
        self.ready = False
        return self.load()

    def load(self):
        cfg = self.cfg
        self.store = [0] * cfg.nword
        self.parity = [0] * cfg.nword
        self.dirty = [False] * cfg.nword
        self.held = [False] * cfg.nword
        errors = 0
        last = -1
        classes = []
        for pair in range(cfg.fuse_words // 2):
            header, header_err = self.fuse.read(2 * pair)
            word, word_err = self.fuse.read(2 * pair + 1)
            kind = classify(cfg, header, header_err, word, word_err)
            classes.append(kind)
            if kind != BLANK:
                last = pair
            if kind == BAD:
                errors = min(errors + 1, 255)
            elif kind == VALID:
                record = Record.decode(header, word)
                self._write(record.engine * MACROS + record.macro, word)
        self.load_err_cnt = errors
        self.fuse_next = 2 * (last + 1)
        self.ready = True
        self.raise_event(EV_LOAD_DONE | (EV_LOAD_ERR if errors else 0))
        return LoadResult(classes, errors, self.fuse_next, list(self.store))

    def reload(self):
        return self.load()

    # store access
    def index(self, engine, macro):
        return engine * MACROS + macro

    def _write(self, index, word):
        self.store[index] = word & 0xFFFF_FFFF
        self.parity[index] = word_parity(word)

    def corrupt(self, engine, macro, data_flip=0, parity_flip=0):
        """Flip stored bits behind the parity, as a soft error does."""
        index = self.index(engine, macro)
        self.store[index] ^= data_flip & 0xFFFF_FFFF
        self.parity[index] ^= parity_flip & 3

    def parity_error(self, index):
        return word_parity(self.store[index]) != self.parity[index]

    def raise_event(self, bits):
        self.event |= bits & EVENT_MASK
        if bits & (EV_PROG_FAIL | EV_PARITY_ERR):
            self.hub_err = True

    @property
    def irq(self):
        return bool(self.event & self.irq_en)

    def words(self, engine):
        return self.store[engine * MACROS:(engine + 1) * MACROS]

    def flags(self, bits, engine):
        return sum(1 << m for m in range(MACROS) if bits[engine * MACROS + m])

    # fuse ports
    def serve(self, engine, macro):
        """Answer of engine's request for macro as (data, err)."""
        if not self.ready:
            raise ModelError("requests wait while the store is loading")
        if macro >= MACROS:
            return 0, True
        index = self.index(engine, macro)
        if self.parity_error(index):
            self.held[index] = True
            self.raise_event(EV_PARITY_ERR)
            return 0, True
        self.held[index] = False
        return self.store[index], False

    def engine_load(self, engine):
        """An engine's load after its reset: every macro requested once, in order, and
        the answers taken as its repair state with no origin bits."""
        model = self.engines[engine]
        answers = []
        for macro in range(MACROS):
            data, err = self.serve(engine, macro)
            model.repair[macro] = 0 if err else data
            model.origin[macro] = 0
            answers.append((data, err))
        return answers

    def register_offsets(self, store=True):
        """Every mapped hub register, then every store word when store is set."""
        offsets = [ID, CTRL, COLLECT_MASK, COLLECT_PERIOD, STATUS, EVENT, IRQ_EN, FUSE_NEXT,
                   LOAD_ERR_CNT, ERR, LINK]
        for base in (DIRTY, HELD, UNREP):
            offsets += [base(e) for e in range(self.cfg.neng)]
        if store:
            offsets += [STORE(e, m) for e in range(self.cfg.neng) for m in range(MACROS)]
        return offsets

    # collect
    def collect(self, mask=None, periodic=False, abort_after=None):
        """abort_after stops the collect after that many macros have started their reads."""
        cfg = self.cfg
        mask = self.collect_mask if mask is None else mask
        result = CollectResult([], [], [], [])
        macros_started = 0
        for e in range(cfg.neng):
            if not mask >> e & 1:
                continue
            if abort_after is not None and macros_started >= abort_after:
                result.aborted = True
                break
            engine = self.engines[e]
            read_index = [0]

            def engine_read(offset):
                number = read_index[0]
                read_index[0] += 1
                cut = engine.in_reset or (engine.reset_before_read is not None
                                          and number >= engine.reset_before_read)
                result.reads.append((e, offset))
                if cut or number in engine.pslverr_reads or offset in engine.pslverr_offsets:
                    return None
                return engine.read(offset)

            status = engine_read(ENG_STATUS)
            if status is None:
                result.errors.append(e)
                self.raise_event(EV_COLLECT_ERR)
                continue
            if not status & ENG_MEM_READY:
                result.skipped.append(e)
                continue
            for m in range(MACROS):
                if abort_after is not None and macros_started >= abort_after:
                    result.aborted = True
                    break
                macros_started += 1
                repair = engine_read(ENG_REPAIR(m))
                origin = None if repair is None else engine_read(ENG_ORIGIN(m))
                if origin is None:
                    result.errors.append(e)
                    self.raise_event(EV_COLLECT_ERR)
                    break
                bit = 1 << m
                self.unrep[e] = self.unrep[e] & ~bit | (bit if origin & ORIGIN_UNREPAIRABLE else 0)
                index = self.index(e, m)
                if origin & ORIGIN_PENDING or not origin & ORIGIN_FIELD or self.held[index]:
                    continue
                if self.parity_error(index):
                    self.raise_event(EV_PARITY_ERR)
                    continue
                if repair != self.store[index]:
                    self._write(index, repair)
                    self.dirty[index] = True
                    self.raise_event(EV_CHANGED)
                    result.written.append((e, m, repair))
            if result.aborted:
                break
        self.raise_event(EV_COLLECT_DONE)
        return result

    # program
    def program(self, abort_after=None, cut_after=None):
        """PROGRAM against the fuse array model.

        abort_after ends the command after that many records (each with its second
        attempt). cut_after stops it after that many fuse operations, as rst_ni or a
        power loss does, leaving FUSE_NEXT and the flags as they were then."""
        cfg = self.cfg
        fuse = self.fuse
        result = ProgramResult([], [], [], [], [])
        done = [0]

        class Cut(Exception):
            pass

        def op(kind, address, data=None):
            if cut_after is not None and len(result.ops) >= cut_after:
                raise Cut
            if kind == "rd":
                value, err = fuse.read(address)
                result.ops.append(("rd", address, value, err))
                return value, err
            err = fuse.program(address, data)
            result.ops.append(("pg", address, data, err))
            return err

        def attempt(record):
            address = self.fuse_next
            if address + 2 > cfg.fuse_words:
                return "full", address
            header, header_err = op("rd", address)
            word, word_err = op("rd", address + 1)
            if header or word or header_err or word_err:
                return "passed", address
            ok = not op("pg", address + 1, record.word)
            ok = ok and not op("pg", address, record.body())
            if ok:
                value, err = op("rd", address + 1)
                ok = not err and value == record.word
            if ok:
                value, err = op("rd", address)
                ok = not err and value == record.body()
            ok = ok and not op("pg", address, MARKER)
            if ok:
                value, err = op("rd", address)
                ok = not err and value == record.header()
            if ok:
                return "written", address
            op("pg", address, VOID)
            return "failed", address

        try:
            for index in range(cfg.nword):
                if not self.dirty[index]:
                    continue
                if abort_after is not None and done[0] >= abort_after:
                    result.aborted = True
                    break
                engine, macro = divmod(index, MACROS)
                if self.parity_error(index):
                    self.raise_event(EV_PARITY_ERR)
                    result.corrupted.append((engine, macro))
                    continue
                record = Record(engine, macro, self.store[index])
                failures = 0
                outcome = None
                while True:
                    outcome, address = attempt(record)
                    if outcome == "full":
                        break
                    self.fuse_next = address + 2
                    if outcome == "passed":
                        result.passed_over.append(address)
                        continue
                    if outcome == "written":
                        self.dirty[index] = False
                        result.records.append((address, engine, macro, record.word))
                        break
                    result.voided.append(address)
                    failures += 1
                    if failures == 2:
                        break
                done[0] += 1
                if outcome == "full":
                    result.full = True
                    self.raise_event(EV_FUSE_FULL)
                    break
                if failures == 2:
                    result.failed.append((engine, macro))
                    self.raise_event(EV_PROG_FAIL)
                    break
        except Cut:
            return result
        self.raise_event(EV_PROG_DONE)
        return result

    def program_steps(self, engine, macro, word, address):
        """Fuse operations of one record written without failure at address."""
        record = Record(engine, macro, word)
        return [("rd", address), ("rd", address + 1), ("pg", address + 1, word),
                ("pg", address, record.body()), ("rd", address + 1), ("rd", address),
                ("pg", address, MARKER), ("rd", address)]

    # window
    def window_read(self, engine, macro):
        """(data, pslverr) of a STORE read."""
        index = self.index(engine, macro)
        if self.parity_error(index):
            self.raise_event(EV_PARITY_ERR)
            return self.store[index], True
        return self.store[index], False

    def window_write(self, engine, macro, value):
        index = self.index(engine, macro)
        value &= 0xFFFF_FFFF
        if value != self.store[index] or self.parity_error(index):
            self.dirty[index] = True
        self._write(index, value)
        self.held[index] = True

    # links, the access side's effect on the repair side
    def link_lost(self, port):
        self.links &= ~(1 << port)
        self.raise_event(EV_LINK_LOST)

    def link_refused(self, port):
        self.raise_event(EV_LINK_REFUSED)

    # registers
    def status(self):
        cmd = CMD_CODES.get(self.running, CMD_NONE)
        busy = self.running is not None
        return (int(self.ready) | int(busy) << 1 | cmd << 2 | int(self.loading) << 4
                | int(self.periodic and self.running == COLLECT) << 5 | int(self.hub_err) << 6)

    def _store_offset(self, offset):
        if not STORE0 <= offset < STORE0 + 0x80 * 8:
            return None
        engine, rest = divmod(offset - STORE0, 0x80)
        return engine, rest // 4

    def mapped(self, offset):
        cfg = self.cfg
        if offset in (ID, CTRL, COLLECT_MASK, COLLECT_PERIOD, STATUS, EVENT, IRQ_EN,
                      FUSE_NEXT, LOAD_ERR_CNT, ERR, LINK):
            return True
        for base in (0x040, 0x060, 0x080):
            if base <= offset < base + 4 * cfg.neng:
                return True
        place = self._store_offset(offset)
        return place is not None and place[0] < cfg.neng and place[1] < MACROS

    def refuse(self):
        self.raise_event(EV_CMD_REJECT)
        return 0, True

    def access(self, write, address, data=0, strobe=0xF):
        """One APB or bridge access, as (prdata, pslverr). Commands run to their end
        at once unless self.running says one is in flight."""
        cfg = self.cfg
        offset = address & 0xFFFC
        if offset >= ENGINE_WINDOW:
            engine = offset // ENGINE_WINDOW - 1
            if engine >= cfg.neng:
                return self.refuse()
            return self.pass_through(engine, write, offset % ENGINE_WINDOW, data)
        if not self.mapped(offset):
            return self.refuse()
        place = self._store_offset(offset)
        if write:
            if strobe != 0xF:
                return self.refuse()
            if place is not None:
                if self.running is not None or self.loading:
                    return self.refuse()
                self.window_write(*place, data)
                return 0, False
            return self.write_reg(offset, data)
        if place is not None:
            if self.loading:
                return self.refuse()
            return self.window_read(*place)
        return self.read_reg(offset), False

    def read(self, address):
        return self.access(False, address)

    def write(self, address, data, strobe=0xF):
        return self.access(True, address, data, strobe)[1]

    def read_reg(self, offset):
        cfg = self.cfg
        values = {
            ID: ID_VALUE, CTRL: 0, COLLECT_MASK: self.collect_mask,
            COLLECT_PERIOD: self.collect_period, STATUS: self.status(), EVENT: self.event,
            IRQ_EN: self.irq_en, FUSE_NEXT: self.fuse_next, LOAD_ERR_CNT: self.load_err_cnt,
            ERR: int(self.hub_err), LINK: self.links & ones(cfg.nport),
        }
        if offset in values:
            return values[offset]
        engine = (offset & 0x1F) // 4
        if offset < 0x060:
            return self.flags(self.dirty, engine)
        if offset < 0x080:
            return self.flags(self.held, engine)
        return self.unrep[engine]

    def write_reg(self, offset, data):
        cfg = self.cfg
        if offset == CTRL:
            return self.command(data)
        if offset == COLLECT_MASK:
            self.collect_mask = data & ones(cfg.neng)
        elif offset == COLLECT_PERIOD:
            self.collect_period = data & ones(24)
        elif offset == EVENT:
            self.event &= ~data
        elif offset == IRQ_EN:
            self.irq_en = data & EVENT_MASK
        elif offset == ERR:
            if data & 1:
                self.hub_err = False
        else:
            return self.refuse()
        return 0, False

    def command(self, data):
        if data not in (COLLECT, PROGRAM, RELOAD, ABORT):
            return self.refuse()
        if data == ABORT:
            return 0, False
        if self.running is not None or self.loading:
            return self.refuse()
        if data == COLLECT:
            self.last = self.collect()
        elif data == PROGRAM:
            self.last = self.program()
        else:
            self.last = self.reload()
        return 0, False

    def pass_through(self, engine, write, offset, data):
        model = self.engines[engine]
        if model.in_reset:
            return 0, True
        if offset in model.pslverr_offsets:
            return (0 if write else model.read(offset)), True
        if write:
            model.regs[offset] = data
            return 0, False
        return model.read(offset), False


class Traffic:
    """Random transactions on the hub's repair side, each emitted through a stimulus
    object t (the testbench's stimulus API) with its expected values from a Hub.

    Words whose parity is flipped are never written through the window and never
    made DIRTY, and PARITY_ERR is left out of the event checks while one of them is
    in the store, because the specification leaves those outcomes open."""

    KINDS = ("load", "reload", "window", "collect", "program", "serve", "refused",
             "registers", "pass", "periodic", "busy")

    def __init__(self, t, rng, faults=False):
        self.t = t
        self.rng = rng
        self.faults = faults
        self.cfg = CONFIGS[t.cfg_name]
        self.hub = Hub(self.cfg)
        self.corrupted = set()
        self.ready_mode = ["auto"] * self.cfg.neng

    # checks
    def event_care(self):
        return EVENT_MASK & ~(EV_PARITY_ERR if self.corrupted else 0)

    def check_events(self):
        t, hub = self.t, self.hub
        t.read(EVENT, hub.event, self.event_care())
        t.write(EVENT, EVENT_MASK)
        hub.write(EVENT, EVENT_MASK)

    def check_registers(self, store_sample=0):
        t, hub = self.t, self.hub
        for offset in hub.register_offsets(store=False):
            if offset == EVENT:
                continue
            value, err = hub.read(offset)
            t.read(offset, value, err=err)
        words = [index for index in range(self.cfg.nword) if index not in self.corrupted]
        for index in sorted(self.rng.sample(words, min(store_sample, len(words)))):
            value, err = hub.read(STORE(*divmod(index, MACROS)))
            t.read(STORE(*divmod(index, MACROS)), value, err=err)
        t.idle(2)
        t.outputs(ready=True, irq=hub.irq if not self.corrupted else None, hub_err=hub.hub_err)
        self.check_events()

    def access(self, offset, value):
        err = self.hub.write(offset, value)
        self.t.write(offset, value, err=err)

    def command(self, bit, done, limit=200_000):
        t, hub = self.t, self.hub
        t.write(EVENT, EVENT_MASK)
        hub.write(EVENT, EVENT_MASK)
        t.write(CTRL, bit)
        t.poll(EVENT, done, done, limit)
        return hub.command(bit)

    def check_fuses(self):
        for address, word in enumerate(self.hub.fuse.words):
            self.t.fuse_check(address, word)

    # transactions
    def load(self):
        t, hub, rng, cfg = self.t, self.hub, self.rng, self.cfg
        image = random_image(cfg, rng, rng.randrange(1, cfg.fuse_words // 2))
        errors = random_read_errors(cfg, rng, image, rng.randrange(0, 4)) if self.faults else []
        t.note(f"load of {sum(1 for word in image if word)} words")
        t.fuse_clear()
        for address, word in enumerate(image):
            if word:
                t.fuse_word(address, word)
        for address, count in errors:
            t.fuse_read_error(address, count)
        hub.fuse = FuseArray(cfg, image)
        hub.fuse.read_errors = [[address, count] for address, count in errors]
        hub.power_on()
        self.corrupted.clear()
        t.reset(4)
        t.wait_ready(3_000)
        self.check_registers(store_sample=24)

    def reload(self):
        t, hub, rng = self.t, self.hub, self.rng
        if self.faults and rng.random() < 0.5:
            for address, count in random_read_errors(self.cfg, rng, hub.fuse.words, 2):
                t.fuse_read_error(address, count)
                hub.fuse.set_read_error(address, count)
        t.note("reload")
        self.command(RELOAD, EV_LOAD_DONE)
        self.corrupted.clear()
        self.check_registers(store_sample=24)

    def window(self):
        hub, rng = self.hub, self.rng
        t = self.t
        t.note("window")
        for _ in range(rng.randrange(1, 8)):
            index = rng.randrange(self.cfg.nword)
            engine, macro = divmod(index, MACROS)
            if index in self.corrupted:
                value, err = hub.read(STORE(engine, macro))
                t.read(STORE(engine, macro), value, err=err)
                continue
            if rng.random() < 0.5:
                value, err = hub.read(STORE(engine, macro))
                t.read(STORE(engine, macro), value, err=err)
            word = hub.store[index] if rng.random() < 0.5 else random_word(rng)
            self.access(STORE(engine, macro), word)
        self.check_registers()

    def collect(self):
        t, hub, rng, cfg = self.t, self.hub, self.rng, self.cfg
        t.note("collect")
        for _ in range(rng.randrange(0, 10)):
            engine, macro = rng.randrange(cfg.neng), rng.randrange(MACROS)
            word = random_word(rng)
            origin = rng.choice((1, 2, 4, 5, 0)) | rng.choice(
                (0, 0, 0, ORIGIN_PENDING, ORIGIN_UNREPAIRABLE, ORIGIN_PENDING | ORIGIN_UNREPAIRABLE))
            if hub.index(engine, macro) in self.corrupted:
                continue
            hub.engines[engine].repair[macro] = word
            hub.engines[engine].origin[macro] = origin
            t.eng_repair(engine, macro, word)
            t.eng_origin(engine, macro, origin)
        mask = rng.choice((ones(cfg.neng), rng.getrandbits(cfg.neng)))
        self.access(COLLECT_MASK, mask)
        errors = []
        cut = None
        if self.faults:
            engine = rng.randrange(cfg.neng)
            choice = rng.randrange(4)
            if choice == 0:
                offset = rng.choice((ENG_STATUS, ENG_REPAIR(rng.randrange(MACROS)),
                                     ENG_ORIGIN(rng.randrange(MACROS))))
                t.eng_pslverr(engine, offset)
                hub.engines[engine].pslverr_offsets.add(offset)
                errors.append((engine, offset))
            elif choice == 1:
                ready = rng.random() < 0.5
                t.eng_ready(engine, ready)
                hub.engines[engine].mem_ready = ready
                self.ready_mode[engine] = ready
            elif choice == 2 and mask >> engine & 1 and hub.engines[engine].mem_ready:
                macro = rng.randrange(MACROS)
                t.engine_reset_on(engine, ENG_REPAIR(macro), 4, 20_000)
                hub.engines[engine].reset_before_read = 1 + 2 * macro
                cut = engine
        self.command(COLLECT, EV_COLLECT_DONE)
        for engine, offset in errors:
            t.eng_pslverr(engine, offset, False)
            hub.engines[engine].pslverr_offsets.discard(offset)
        if cut is not None:
            t.bg_wait()
            t.wait_loaded(1 << cut, 5_000)
            hub.engines[cut].reset_before_read = None
            self.answers(cut)
        self.check_registers(store_sample=8)

    def program(self):
        t, hub, rng = self.t, self.hub, self.rng
        if self.faults and hub.fuse_next + 2 <= self.cfg.fuse_words:
            address = hub.fuse_next + rng.randrange(min(6, self.cfg.fuse_words - hub.fuse_next))
            choice = rng.randrange(4)
            if choice == 0:
                mask = 1 << rng.randrange(32)
                t.fuse_never(address, mask)
                hub.fuse.unblowable[address] = mask
            elif choice == 1:
                t.fuse_program_error(address, 1)
                hub.fuse.set_program_error(address, 1)
            elif choice == 2:
                t.fuse_read_error(address, 1)
                hub.fuse.set_read_error(address, 1)
            else:
                mask = 1 << rng.randrange(32)
                t.fuse_extra(address, mask)
                hub.fuse.extra[address] = mask
        t.note("program")
        t.fuse_log_clear()
        self.command(PROGRAM, EV_PROG_DONE)
        programs = [op for op in hub.last.ops if op[0] == "pg"]
        t.fuse_steps(len(programs))
        for step, (_, address, data, _) in enumerate(programs):
            t.fuse_step(step, address, data)
        self.check_fuses()
        self.check_registers()

    def answers(self, engine):
        for macro, (data, err) in enumerate(self.hub.engine_load(engine)):
            self.t.eng_got(engine, macro, data, err)
        if self.ready_mode[engine] == "auto":
            self.hub.engines[engine].mem_ready = True

    def serve(self):
        t, hub, rng, cfg = self.t, self.hub, self.rng, self.cfg
        engines = rng.sample(range(cfg.neng), rng.randrange(1, cfg.neng + 1))
        if self.faults and rng.random() < 0.5:
            candidates = [index for index in range(cfg.nword)
                          if not hub.dirty[index] and index // MACROS in engines
                          and index not in self.corrupted]
            index = rng.choice(candidates) if candidates else None
            if index is not None:
                bits = 1 << rng.randrange(34)
                t.parity_error(*divmod(index, MACROS), bits)
                hub.corrupt(*divmod(index, MACROS), bits & 0xFFFF_FFFF, bits >> 32)
                self.corrupted.add(index)
        mask = sum(1 << engine for engine in engines)
        t.note(f"engines {mask:x} load")
        t.engine_reset(mask, rng.randrange(1, 6))
        t.wait_loaded(mask, 5_000)
        for engine in engines:
            self.answers(engine)
        self.check_registers()

    def refused(self):
        t, hub, rng, cfg = self.t, self.hub, self.rng, self.cfg
        choices = [(False, 0x02C, 0xF), (False, 0x03C, 0xF), (True, 0x0A0, 0xF),
                   (False, 0x3FC, 0xF), (True, ID, 0xF), (True, STATUS, 0xF),
                   (True, FUSE_NEXT, 0xF), (True, LOAD_ERR_CNT, 0xF), (True, LINK, 0xF),
                   (True, DIRTY(rng.randrange(cfg.neng)), 0xF),
                   (True, HELD(rng.randrange(cfg.neng)), 0xF),
                   (True, UNREP(rng.randrange(cfg.neng)), 0xF),
                   (False, STORE(rng.randrange(cfg.neng), rng.randrange(24, 32)), 0xF),
                   (True, STORE(rng.randrange(cfg.neng), rng.randrange(24, 32)), 0xF),
                   (True, COLLECT_MASK, rng.randrange(15)), (True, IRQ_EN, rng.randrange(15)),
                   (False, ENGINE_WINDOW * (cfg.neng + 1), 0xF)]
        candidates = [index for index in range(cfg.nword) if index not in self.corrupted]
        if candidates:
            place = divmod(rng.choice(candidates), MACROS)
            choices.append((True, STORE(*place), rng.randrange(15)))
        t.note("refused")
        for _ in range(rng.randrange(1, 4)):
            write, offset, strobe = rng.choice(choices)
            data = rng.getrandbits(32)
            if rng.random() < 0.3:
                write, offset, strobe = True, CTRL, 0xF
                data = rng.choice((0, COLLECT | PROGRAM, RELOAD | ABORT, 0x10, 0xF))
            value, err = hub.access(write, offset, data, strobe)
            if write:
                t.write(offset, data, err=err, strb=strobe)
            else:
                t.read(offset, value, err=err)
        self.check_registers()

    def registers(self):
        t, hub, rng, cfg = self.t, self.hub, self.rng, self.cfg
        t.note("registers")
        self.access(IRQ_EN, rng.getrandbits(12))

        # a period far beyond the test, read back and turned off again
        period = rng.randrange(1 << 23, 1 << 24)
        self.access(COLLECT_PERIOD, period)
        value, err = hub.read(COLLECT_PERIOD)
        t.read(COLLECT_PERIOD, value, err=err)
        self.access(COLLECT_PERIOD, 0)

        if not self.corrupted and rng.random() < 0.5:
            self.access(ERR, 1)
        self.access(CTRL, ABORT)
        self.check_registers()

    def pass_through(self):
        t, hub, rng, cfg = self.t, self.hub, self.rng, self.cfg
        t.note("pass-through")
        for _ in range(rng.randrange(1, 5)):
            engine, macro = rng.randrange(cfg.neng), rng.randrange(MACROS)
            offset = rng.choice((ENG_REPAIR(macro), ENG_ORIGIN(macro), ENG_STATUS))
            value, err = hub.read(ENGINE_REG(engine, offset))
            t.read(ENGINE_REG(engine, offset), value, err=err)
        self.check_registers()

    def busy(self):
        """Accesses refused while a command runs, then the command's own result."""
        t, hub, rng, cfg = self.t, self.hub, self.rng, self.cfg
        choices = [RELOAD]
        if sum(hub.dirty) >= 2 and hub.fuse_next + 6 <= cfg.fuse_words:
            choices.append(PROGRAM)
        if any(engine.mem_ready for engine in hub.engines):
            choices.append(COLLECT)
        bit = rng.choice(choices)
        done = {RELOAD: EV_LOAD_DONE, PROGRAM: EV_PROG_DONE, COLLECT: EV_COLLECT_DONE}[bit]
        t.note(f"accesses while command {bit} runs")
        if bit == COLLECT:
            self.access(COLLECT_MASK, ones(cfg.neng))
        t.write(EVENT, EVENT_MASK)
        hub.write(EVENT, EVENT_MASK)
        t.fuse_log_clear()
        t.write(CTRL, bit)
        hub.running = bit
        hub.loading = bit == RELOAD
        accesses = [(True, CTRL, rng.choice((COLLECT, PROGRAM, RELOAD))),
                    (True, STORE(rng.randrange(cfg.neng), rng.randrange(MACROS)), 0x8000_0001)]
        if bit == RELOAD:
            accesses.append((False, STORE(rng.randrange(cfg.neng), rng.randrange(MACROS)), 0))
        for write, offset, data in rng.sample(accesses, 2):
            value, err = hub.access(write, offset, data)
            if write:
                t.write(offset, data, err=err)
            else:
                t.read(offset, value, err=err)
        hub.running = None
        hub.loading = False
        t.poll(EVENT, done, done, 200_000)
        hub.command(bit)
        if bit == RELOAD:
            self.corrupted.clear()
        if bit == PROGRAM:
            self.check_fuses()
        self.check_registers(store_sample=8)

    def periodic(self):
        """Periodic collects until the period is turned off. A second collect finds
        nothing new, so the count of collects does not change the outcome."""
        t, hub, rng, cfg = self.t, self.hub, self.rng, self.cfg
        t.note("periodic collect")
        for _ in range(rng.randrange(0, 6)):
            engine, macro = rng.randrange(cfg.neng), rng.randrange(MACROS)
            if hub.index(engine, macro) in self.corrupted:
                continue
            word = random_word(rng)
            hub.engines[engine].repair[macro] = word
            hub.engines[engine].origin[macro] = 1
            t.eng_repair(engine, macro, word)
            t.eng_origin(engine, macro, 1)
        t.write(EVENT, EVENT_MASK)
        hub.write(EVENT, EVENT_MASK)
        self.access(COLLECT_PERIOD, rng.randrange(20, 400))
        t.poll(EVENT, EV_COLLECT_DONE, EV_COLLECT_DONE, 20_000)
        self.access(COLLECT_PERIOD, 0)
        t.poll(STATUS, ST_BUSY, 0, 20_000)
        t.idle(20)
        t.poll(STATUS, ST_BUSY, 0, 20_000)
        hub.collect(periodic=True)
        self.check_registers(store_sample=8)

    def run(self, count, kinds=None):
        kinds = self.KINDS if kinds is None else kinds
        weights = [dict(zip(self.KINDS, (1, 2, 3, 4, 3, 2, 1, 1, 1, 1, 1)))[kind]
                   for kind in kinds]
        steps = {"load": self.load, "reload": self.reload, "window": self.window,
                 "collect": self.collect, "program": self.program, "serve": self.serve,
                 "refused": self.refused, "registers": self.registers,
                 "pass": self.pass_through, "periodic": self.periodic, "busy": self.busy}
        t, rng = self.t, self.rng
        low = rng.randrange(1, 5)
        t.fuse_latency(low, low + rng.randrange(4), rng.randrange(1, 5), 6)
        for engine in range(self.cfg.neng):
            t.eng_waits(engine, rng.randrange(0, 4))
        t.boot()
        self.load()
        for _ in range(count - 1):
            steps[self.rng.choices(kinds, weights)[0]]()


# the scan path and the link state, so that the hub has one model; the TCK side's
# own Hub and ModelError keep their names with a Scan prefix
ScanHub = cmb_hub_scan.Hub
ScanModelError = cmb_hub_scan.ModelError
for _name in dir(cmb_hub_scan):
    if not _name.startswith("_") and _name not in globals():
        globals()[_name] = getattr(cmb_hub_scan, _name)


def main(argv=None):
    parser = argparse.ArgumentParser(description="Fuse records of the hub.")
    parser.add_argument("--cfg", choices=sorted(CONFIGS), default="default")
    parser.add_argument("--record", nargs=3, metavar=("ENGINE", "MACRO", "WORD"),
                        action="append", default=[], help="record to encode")
    parser.add_argument("--image", help="file of fuse words in hex, one a line, to load")
    args = parser.parse_args(argv)
    cfg = CONFIGS[args.cfg]
    for engine, macro, word in args.record:
        record = Record(int(engine, 0), int(macro, 0), int(word, 0))
        print(f"header {record.header():08x} word {record.word:08x}")
    if args.image:
        with open(args.image) as handle:
            image = [int(line, 16) for line in handle if line.strip()]
        image += [0] * (cfg.fuse_words - len(image))
        hub = Hub(cfg, FuseArray(cfg, image))
        print(f"fuse_next {hub.fuse_next} load_err_cnt {hub.load_err_cnt}")
        for index, word in enumerate(hub.store):
            if word:
                print(f"store {index // MACROS} {index % MACROS} {word:08x}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

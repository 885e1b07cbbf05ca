import copy
import importlib.util
import os
import random

import cmb_hub_model as hm

# hub registers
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


def DIRTY(e):
    return 0x040 + 4 * e


def HELD(e):
    return 0x060 + 4 * e


def UNREP(e):
    return 0x080 + 4 * e


def STORE(e, m):
    return 0x400 + 0x80 * e + 4 * m


def ENGINE(e, offset):
    """Hub address of offset of engine e's memory BIST."""
    return 0x1000 * (e + 1) + (offset & 0xFFF)


ID_VALUE = 0x4855_4201

# CTRL
COLLECT = 1 << 0
PROGRAM = 1 << 1
RELOAD = 1 << 2
ABORT = 1 << 3

# STATUS
ST_READY = 1 << 0
ST_BUSY = 1 << 1
ST_CMD_SHIFT = 2
ST_CMD = 0x3 << ST_CMD_SHIFT
ST_LOADING = 1 << 4
ST_PERIODIC = 1 << 5
ST_HUB_ERR = 1 << 6
CMD_NONE, CMD_COLLECT, CMD_PROGRAM, CMD_RELOAD = range(4)

# EVENT and IRQ_EN
EV_LOAD_DONE, EV_LOAD_ERR, EV_COLLECT_DONE, EV_COLLECT_ERR, EV_CHANGED, EV_PROG_DONE, \
    EV_PROG_FAIL, EV_FUSE_FULL, EV_PARITY_ERR, EV_CMD_REJECT, EV_LINK_REFUSED, \
    EV_LINK_LOST = (1 << b for b in range(12))
EV_ALL = 0xFFF

# the memory BIST's registers that the hub reads
ENG_ID = 0x000
ENG_ID_VALUE = 0x434D_4201
ENG_STATUS = 0x00C
MEM_READY = 1 << 2


def REPAIR(m):
    return 0x180 + 4 * m


def ORIGIN(m):
    return 0x480 + 4 * m


PENDING = 1 << 4
UNREPAIRABLE = 1 << 5

# fuse records
MARKER = 0xC000_0000
VOID = 0x2000_0000
MACROS = 24

# outputs for waits and checks
OUTPUTS = ("ready", "irq", "hub_err", "pg_req", "rd_req", "bus")

# offsets of placed transfers are written with this added
PLACE_BIAS = 0x1000

# accesses that a load or a running command refuses, with the STATUS bits that
# refuse each (none for ABORT), the address and the word written (None reads)
WINDOW_WORD = 0x8000_1234
GUARDED = (
    ("COLLECT", ST_LOADING | ST_BUSY, CTRL, COLLECT),
    ("PROGRAM", ST_LOADING | ST_BUSY, CTRL, PROGRAM),
    ("RELOAD", ST_LOADING | ST_BUSY, CTRL, RELOAD),
    ("ABORT", 0, CTRL, ABORT),
    ("window write", ST_LOADING | ST_BUSY, STORE(1, 5), WINDOW_WORD),
    ("window read", ST_LOADING, STORE(1, 4), None),
)

# host TAP
IR_IDCODE = 0b0001
IR_HUBNET = 0b0111
IR_BYPASS = 0b1111
IR_CAPTURE = 0b0101

CONFIGS = hm.CONFIGS

# the benches a case can run on
BENCHES = {"hub": "dv/tb/tb_hub_top.f", "post": "dv/tb/tb_hub_post.f"}


def ones(n):
    return (1 << n) - 1


def port_idcode(cfg, port):
    """IDCODE of the TAP model on a link port of the testbench."""
    base = 0x1CB0_0001 if port < cfg.neng else 0x1CB1_0001 if port < 2 * cfg.neng else 0x1CB2_0001
    return base | port << 28


PORT_IR_LEN = 4


def header(engine, macro, word, marker=True, void=False):
    """Header of a record of word for (engine, macro)."""
    record = hm.Record(engine, macro, word, marker=3 if marker else 0, void=void)
    return record.header()


class Test:
    def __init__(self, name, cfg_name="default", bench="hub"):
        self.name = name
        self.cfg_name = cfg_name
        self.cfg = CONFIGS[cfg_name]
        self.neng = self.cfg.neng
        self.nport = 2 * self.cfg.neng + self.cfg.nchild
        self.bench = bench
        self.lines = []
        self.options = {"cfg": cfg_name, "bench": bench, "seed": 1, "max_cycles": 2_000_000,
                        "random_init": False}
        self.fuse = {}
        self.rng = random.Random(name)

    # output

    def emit(self, *words):
        self.lines.append(" ".join(w if isinstance(w, str) else format(w, "x")
                                   for w in words))

    def note(self, text):
        self.emit("note", text.replace(" ", "_"))

    def text(self):
        return "\n".join(self.lines + ["end", ""])

    # resets and waits

    def reset(self, cycles=4):
        """rst_ni low for cycles; returns in the first cycle after its release."""
        self.emit("rst", cycles)

    def reset_bg(self, delay, cycles=4):
        """rst_ni low for cycles from delay cycles on, beside the next commands."""
        self.emit("rstbg", delay, cycles)

    def reset_on_program(self, steps, delay=0, limit=100_000):
        """rst_ni low for 4 cycles, delay cycles after the cycle of the steps-th
        program acknowledge from now, beside the next commands."""
        self.emit("rstpg", steps, delay, limit)

    def engine_hold(self, mask):
        """Hold the engines of mask in reset and release the others, now."""
        self.emit("erstset", mask)

    def engine_reset(self, mask, cycles=4):
        self.emit("erst", mask, cycles)

    def engine_reset_bg(self, mask, delay, cycles=4):
        self.emit("erstbg", mask, delay, cycles)

    def engine_reset_on(self, engine, offset, cycles=4, limit=10_000):
        """Reset engine from the cycle after the engine bus first shows offset to
        it, beside the next commands."""
        self.emit("erston", engine, offset, cycles, limit)

    def bg_wait(self):
        self.emit("bgwait")

    def idle(self, cycles):
        self.emit("idle", cycles)

    def wait_ready(self, limit=3000):
        self.emit("ready", limit)

    def wait_output(self, name, value=1, limit=10_000):
        self.emit("waitout", OUTPUTS.index(name), int(value), limit)

    def wait_loaded(self, mask=None, limit=10_000):
        """Wait until every engine model of mask has loaded its 24 words."""
        self.emit("eload", ones(self.neng) if mask is None else mask, limit)

    def outputs(self, ready=None, irq=None, hub_err=None):
        value = care = 0
        for bit, level in enumerate((ready, irq, hub_err)):
            if level is not None:
                care |= 1 << bit
                value |= int(bool(level)) << bit
        self.emit("outs", value, care)

    def boot(self, engines=True, limit=3000):
        """Reset the hub, wait for the load and, with engines, release every
        engine and wait until each has loaded its words."""
        self.engine_hold(ones(self.neng))
        self.reset()
        self.wait_ready(limit)
        if engines:
            self.engine_hold(0)
            self.wait_loaded()

    # host apb

    def write(self, addr, data, err=0, strb=0xF):
        if strb == 0xF:
            self.emit("wr", addr, data & ones(32), int(err))
        else:
            self.emit("wrs", addr, data & ones(32), strb, int(err))

    def read(self, addr, value=0, care=0xFFFF_FFFF, err=0):
        """err None takes either error bit."""
        self.emit("rd", addr, value & care, care, 2 if err is None else int(err))

    def poll(self, addr, care, value, limit=100_000):
        self.emit("poll", addr, care, value & care, limit)

    def access_cycles(self, low, high=None):
        """Access cycles of the last transfer, pready_o's cycle counted."""
        self.emit("acc", low, low if high is None else high)

    def access_clear(self):
        """Forget the longest access so far."""
        self.emit("accclr")

    def measure_longest_access(self, name, limit):
        """Access cycles of the longest APB transfer since access_clear."""
        self.emit("maccmax", limit, name)

    def apb_after_shift(self, delay, write, addr, data=0):
        """An APB transfer beside the next scan, delay clock cycles after the host
        TAP leaves its shift state."""
        self.emit("apbtdo", delay, int(write), addr, data & ones(32))

    def order_check(self, e, apb_first_reads, bridge_first_reads):
        """Tell from engine e's reads since eng_log_clear which of the background APB
        access and the bridge access went first. The APB access must have had no
        wait for the bridge when it went first, and must have gone first when the
        register file saw both in one cycle."""
        self.emit("ordchk", e, apb_first_reads, bridge_first_reads)

    def window_order_check(self, e, m, window_word, collect_word, reads):
        """Tell which of a background window write of (e, m) and a bridge COLLECT of
        engine e went first: the write taken and its word kept by the collect, whose
        HELD check leaves it, or the write refused with CMD_REJECT and the collect's
        word written. The collect runs in both, with reads reads of engine e. Each
        order seen is kept for eng_ask_sweep_end, as class 1 (window first) or 0."""
        self.emit("winord", e, m, window_word & ones(32), collect_word & ones(32), reads)

    def trst_after_shift(self, delay_ps, width_ps=5000):
        """A TRST pulse delay_ps after the host TAP leaves its next shift state."""
        self.emit("trsttdo", delay_ps, width_ps)

    def once_check(self, e, reads):
        """A command's collect of engine e ran once (reads reads since eng_log_clear,
        with COLLECT_DONE) or not at all (none, without it), and nothing was refused."""
        self.emit("onceck", e, reads)

    def once_min(self, count):
        """At least count once_check cases ran their collect since the last call."""
        self.emit("oncemin", count)

    def meet_min(self, count):
        """At least count order_check cases met in one cycle since the last call."""
        self.emit("meetmin", count)

    # transfers placed around an output event

    def reference(self):
        """Count later placements from the first access cycle of the last transfer. A
        reset counts them from its release (cycle 0) until then."""
        self.emit("ref")

    def learn(self, name, value=1, limit=100_000):
        """Wait until the output (one of OUTPUTS, "bus" for any eng_psel_o) changes
        to the value and take that cycle, counted from the reference, as the event
        of later placements."""
        self.emit("learn", OUTPUTS.index(name), int(value), limit)

    def learn_cycles(self, cycles):
        self.emit("learnv", cycles)

    def place(self, offset):
        """Let the next transfer's first access cycle be offset cycles from the event
        (negative before it). The testbench fails when that cycle has passed."""
        self.emit("place", offset + PLACE_BIAS)

    def read_keep(self, addr, slot, value=0, care=0, err=0):
        """A read checked under care whose value is kept in slot for cond(); err
        None takes either error bit."""
        self.emit("rdk", addr, value & care, care, 2 if err is None else int(err), slot)

    def cond(self, slot, mask, value, op="set"):
        """Set, and or or the condition with (kept[slot] & mask) == value."""
        self.emit("cond", ("set", "and", "or").index(op), slot, mask, value & mask)

    def write_cond(self, addr, data, err_true, err_false):
        """A write whose pslverr is err_true when the condition holds."""
        self.emit("wrc", addr, data & ones(32), int(err_true), int(err_false))

    def read_cond(self, addr, value_true, care_true, value_false, care_false, err_true=0,
                  err_false=0):
        """A read checked against the first value and error when the condition holds
        and the second otherwise; an error of None takes either."""
        self.emit("rdc", addr, value_true & care_true, care_true, value_false & care_false,
                  care_false, *(2 if err is None else int(err) for err in (err_true, err_false)))

    def access_either(self, hub, addr, data=None, taken_if=True, refusable=True):
        """One access that is taken when the condition is taken_if and refused
        otherwise, or never refused when not refusable; data None reads. Returns the
        model hubs after it for the condition true and false."""
        taken = copy.deepcopy(hub)
        if data is None:
            value, err = taken.read(addr)
        else:
            value, err = 0, taken.write(addr, data)
        refused = copy.deepcopy(hub if refusable else taken)
        if refusable:
            refused.raise_event(hm.EV_CMD_REJECT)
        outcomes = [(value, int(err), taken), (0, int(refusable), refused)]
        if not taken_if:
            outcomes.reverse()
        (value_true, err_true, hub_true), (value_false, err_false, hub_false) = outcomes
        if data is None:
            self.read_cond(addr, value_true, ones(32), value_false, ones(32), err_true, err_false)
        else:
            self.write_cond(addr, data, err_true, err_false)
        return hub_true, hub_false

    def wait_idle(self, limit=10_000):
        """Wait until STATUS shows the store ready and no command running."""
        self.poll(STATUS, ST_READY | ST_BUSY, ST_READY, limit)

    def guarded_setup(self, records, field):
        """Boot with an image of records, answered in four cycles, and give engine 1
        the field repair (macro, word) of field; returns the image and the model."""
        image = hm.image_of(self.cfg, records)
        hub = hm.Hub(self.cfg, hm.FuseArray(self.cfg, image))
        self.fuse_latency(4)
        self.fuse_image(image)
        self.boot()
        self.engines_loaded(hub)
        self.field(hub, 1, field[0], field[1], 0b010)
        return image, hub

    def guarded_at(self, hub, prepare, offset, slot):
        """Each access of GUARDED, on a pass of its own from prepare(), at the offset,
        judged by the STATUS read kept in slot at the same offset."""
        for name, refusing, addr, data in GUARDED:
            self.note(f"{name} at offset {offset}")
            prepare()
            self.place(offset)
            self.cond(slot, refusing, 0)
            models = self.access_either(hub, addr, data, refusable=bool(refusing))
            self.wait_idle()
            self.check_hub_either(*models)

    def periodic_passes(self, hub, mask, period):
        """Boot with a blank array and return prepare() and stop() for passes on a
        fresh reset with periodic collects of the engines of mask, referenced to the
        write of COLLECT_PERIOD. stop() turns the period off, waits until no command
        runs and clears COLLECT_DONE, and makes the same writes to a model hub when
        given one."""
        self.fuse_latency(4)
        self.fuse_clear()
        self.boot()
        self.engines_loaded(hub)

        def prepare():
            self.reset()
            hub.power_on()
            self.wait_ready(3_000)
            for addr, value in ((EVENT, hm.EVENT_MASK), (COLLECT_MASK, mask),
                                (COLLECT_PERIOD, period)):
                self.write(addr, value)
                hub.write(addr, value)
            self.reference()

        def stop(model=None):
            self.write(COLLECT_PERIOD, 0)
            self.wait_idle(5_000)
            self.write(EVENT, EV_COLLECT_DONE)
            if model is not None:
                model.write(COLLECT_PERIOD, 0)
                model.write(EVENT, EV_COLLECT_DONE)

        return prepare, stop

    def check_hub_either(self, hub_true, hub_false, store=True):
        """check_hub against the model hub of each outcome of the condition."""
        for offset in hub_true.register_offsets(store):
            value_true, err_true = hub_true.read(offset)
            value_false, err_false = hub_false.read(offset)
            self.read_cond(offset, value_true, ones(32), value_false, ones(32), err_true,
                           err_false)

    def cond_is(self, value):
        self.emit("condis", int(value))

    def cond_both(self):
        """The condition has held and failed at least once each since the last call."""
        self.emit("condboth")

    def command(self, bits, err=0):
        self.write(CTRL, bits, err)

    def events(self, value, care=EV_ALL, clear=True):
        self.read(EVENT, value, care)
        if clear:
            self.write(EVENT, EV_ALL)

    # engine models

    def eng_waits(self, e, waits):
        self.emit("ews", e, waits)

    def eng_repair(self, e, m, value):
        self.emit("erep", e, m, value & ones(32))

    def eng_origin(self, e, m, value):
        self.emit("eorig", e, m, value & ones(32))

    def eng_status(self, e, value):
        """STATUS bits other than MEM_READY."""
        self.emit("estat", e, value & ones(32))

    def eng_ready(self, e, mode):
        """MEM_READY: "auto" (set once the engine has loaded), True or False."""
        self.emit("eready", e, {"auto": 0, True: 1, False: 2}[mode])

    def eng_pslverr(self, e, offset, on=True):
        self.emit("eerr", e, offset, int(on))

    def eng_load(self, e, on):
        """Let the engine model load its fuse words after its reset, or not."""
        self.emit("eloadon", e, int(on))

    def eng_gap(self, e, cycles):
        self.emit("egap", e, cycles)

    def eng_clear(self, e):
        """Forget the fuse answers the engine has seen."""
        self.emit("eclr", e)

    def eng_log_clear(self, e):
        self.emit("elogclr", e)

    def eng_got(self, e, m, data, err=0):
        self.emit("egot", e, m, data & ones(32), int(err))

    def eng_repair_check(self, e, m, value):
        self.emit("erepchk", e, m, value & ones(32))

    def eng_reads(self, e, offset, count):
        self.emit("ereads", e, offset, count)

    def eng_counts(self, e, reads=None, writes=0, errors=0):
        """Transfers the engine has answered since eng_log_clear; None is not checked."""
        self.emit("ecount", e, *(ones(32) if n is None else n for n in (reads, writes, errors)))

    def eng_worst(self, e, limit):
        self.emit("eworst", e, limit)

    def eng_last_length(self, e, cycles):
        """Cycles of the engine's last transfer, setup and pready cycles counted."""
        self.emit("elen", e, cycles)

    def eng_ask(self, e, macro, delay=0, after_read=None):
        """One request of engine e for macro (any index up to 31), raised delay cycles
        after the engine answers a read of offset after_read, or after the next clock
        edge without one. It is held across an engine reset until acknowledged."""
        self.emit("eask", e, macro, delay, int(after_read is not None), after_read or 0)

    def eng_ask_check(self, e, data, err=0, latency=12):
        """The answer to the request of eng_ask, within latency cycles of its
        first cycle, both counted."""
        self.emit("easkchk", e, data & ones(32), int(err), latency)

    def eng_ask_meet(self, e, m, old, new, allowed):
        """Classify the answer to eng_ask with HELDe read over APB: 0 the old word with
        HELD clear, 1 the old word with HELD set, 2 the new word with HELD clear, 3 the
        new word with HELD set. The class must be in the allowed mask and not below
        the class of the case before it in the sweep."""
        self.emit("easkmeet", e, m, old & ones(32), new & ones(32), allowed)

    def eng_ask_sweep_end(self, required):
        """Every class of the mask was seen since the last sweep end."""
        self.emit("easkend", required)

    def field(self, hub, e, m, repair=None, origin=None):
        """Set an engine's REPAIRm and ORIGINm in the testbench and in the model hub."""
        if repair is not None:
            hub.engines[e].repair[m] = repair & ones(32)
            self.eng_repair(e, m, repair)
        if origin is not None:
            hub.engines[e].origin[m] = origin & ones(32)
            self.eng_origin(e, m, origin)

    def engines_loaded(self, hub, mask=None):
        """The model's side of every engine of mask loading its words."""
        mask = ones(self.neng) if mask is None else mask
        for e in range(self.neng):
            if mask >> e & 1:
                hub.engine_load(e)

    def run_command(self, hub, bits, done, limit=20_000):
        """Write a command that is expected to be taken, and wait for its DONE
        event through irq_o; the model runs it too. The DONE event is cleared
        first, and IRQ_EN is left at done."""
        self.write(IRQ_EN, 0)
        hub.write(IRQ_EN, 0)
        self.write(EVENT, done)
        hub.write(EVENT, done)
        self.write(IRQ_EN, done)
        hub.write(IRQ_EN, done)
        self.write(CTRL, bits)
        hub.write(CTRL, bits)
        self.wait_output("irq", 1, limit)
        return hub.last

    def collect_reads(self, result):
        """Check each engine's read count against a model collect."""
        for e in range(self.neng):
            self.eng_counts(e, sum(1 for engine, _ in result.reads if engine == e), None, None)

    # fuse array

    def fuse_clear(self):
        self.fuse = {}
        self.emit("fclr")

    def fuse_word(self, addr, value):
        self.fuse[addr] = value & ones(32)
        self.emit("fw", addr, value & ones(32))

    def fuse_record(self, pair, engine, macro, word, marker=True, void=False):
        self.fuse_word(2 * pair, header(engine, macro, word, marker, void))
        self.fuse_word(2 * pair + 1, word)

    def fuse_check(self, addr, value):
        self.emit("fchk", addr, value & ones(32))

    def fuse_check_image(self, image=None):
        image = self.fuse if image is None else image
        for addr in range(self.cfg.fuse_words):
            self.fuse_check(addr, image.get(addr, 0))

    def fuse_never(self, addr, mask):
        self.emit("fnever", addr, mask)

    def fuse_extra(self, addr, mask):
        self.emit("fextra", addr, mask)

    def fuse_read_error(self, addr, count=0xFFFF):
        """The next count reads of addr answer with an error (0xFFFF: every read)."""
        self.emit("frderr", addr, count)

    def fuse_program_error(self, addr, count=0xFFFF):
        self.emit("fpgerr", addr, count)

    def fuse_latency(self, rd_low, rd_high=None, pg_low=None, pg_high=None):
        """Acknowledge in cycle low to high of a request, the first counted."""
        rd_high = rd_low if rd_high is None else rd_high
        pg_low = rd_low if pg_low is None else pg_low
        pg_high = pg_low if pg_high is None else pg_high
        self.emit("flat", rd_low, rd_high, pg_low, pg_high)

    def fuse_cut(self, steps):
        """Freeze the image after steps program acknowledges from now."""
        self.emit("fcut", steps)

    def fuse_thaw(self):
        self.emit("fthaw")

    def fuse_dump(self):
        self.emit("fdump")

    def fuse_steps(self, count):
        """Program acknowledges since the last fuse_log_clear."""
        self.emit("fsteps", count)

    def fuse_step(self, index, addr, data):
        self.emit("fstep", index, addr, data & ones(32))

    def fuse_log_clear(self):
        self.emit("flogclr")

    def record_steps(self, first, pair, engine, macro, word):
        """Check the three program steps of a record written without a fault,
        from step index first."""
        record = hm.Record(engine, macro, word)
        self.fuse_step(first, 2 * pair + 1, word)
        self.fuse_step(first + 1, 2 * pair, record.body())
        self.fuse_step(first + 2, 2 * pair, MARKER)

    def fuse_image(self, image):
        """Preload a whole image (a list of words), clearing the array first."""
        self.fuse_clear()
        for addr, word in enumerate(image):
            if word:
                self.fuse_word(addr, word)

    def check_hub(self, hub, store=True, skip=()):
        """Read every register of the model hub, and every store word with store,
        and compare; the model's own reads of parity errors raise its events."""
        for offset in hub.register_offsets(store):
            if offset in skip:
                continue
            value, err = hub.read(offset)
            self.read(offset, value, err=err)

    # store

    def parity_error(self, e, m, bits=1):
        """Flip bits of store word (e, m) in the RAM, bit 0 by default."""
        self.emit("par", 24 * e + m, bits & ones(34))

    # measures

    def mark(self):
        self.emit("tmark")

    def measure_time(self, name, limit):
        """Cycles since mark()."""
        self.emit("mtime", limit, name)

    def measure_ready(self, name, limit):
        """Cycles from the last release of rst_ni to repair_ready_o."""
        self.emit("mready", limit, name)

    def measure_worst(self, name, limit, mask=None):
        """Worst fuse answer of the engines of mask, in cycles from the first
        cycle a request is seen with repair_ready_o high to its acknowledge,
        both counted."""
        self.emit("mworst", ones(self.neng) if mask is None else mask, limit, name)

    def measure_access(self, name, limit):
        """Access cycles of the last APB transfer."""
        self.emit("maccess", limit, name)

    # host TAP and ports

    def port_ready(self, mask):
        self.emit("pready", mask)

    def ports_parked(self, mask):
        """Ports whose TAP model checks that it is parked (every port at first)."""
        self.emit("parked", mask)

    def port_resets(self, port, count):
        """TRST falls the port's TAP model has seen since time zero."""
        self.emit("presets", port, count)

    def tck(self, half_ps):
        self.emit("tck", half_ps)

    def tap_trst(self):
        self.emit("trst")

    def trst_pulse(self, delay_ps, width_ps):
        self.emit("trstbg", delay_ps, width_ps)

    def tap_tms_reset(self):
        self.emit("tapreset")

    def tck_idle(self, cycles):
        self.emit("tckidle", cycles)

    def ir_scan(self, length, din, expected=0, care=0):
        self.emit("ir", length, din, expected, care)

    def dr_scan(self, length, din, expected=0, care=0):
        self.emit("dr", length, din, expected, care)

    # bridge through the HUBNET access segment, with every port parked

    def hubnet_select(self):
        self.ir_scan(4, IR_HUBNET, IR_CAPTURE, 0xF)

    def bridge_open(self):
        """Open the access SIB from both SIBs closed."""
        self.dr_scan(self.nport + 2, 1 << self.nport + 1, 0, ones(self.nport + 2))

    def _bridge_scan(self, segment, busy=0, err=None, addr=None, data=None):
        n = self.nport
        expected = 1 << n + 1 | busy << n + 2
        care = ones(n + 3)
        if err is not None:
            expected |= int(err) << n + 3
            care |= 1 << n + 3
        if addr is not None:
            expected |= (addr >> 2 & 0x3FF) << n + 4
            care |= 0x3FF << n + 4
        if data is not None:
            expected |= (data & ones(32)) << n + 14
            care |= ones(32) << n + 14
        self.dr_scan(n + 46, 1 << n + 1 | segment << n + 2, expected, care)

    def bridge_first_launch(self, write, addr, data=0):
        """The first bridge access after the TAP's reset. Its capture holds the
        address of the last launched access, which the specification leaves open
        until then, so the unknown-output check of the scan path is off for it."""
        self.emit("pathopen", 1)
        self.bridge_launch(write, addr, data)
        self.emit("pathopen", 0)

    def bridge_launch(self, write, addr, data=0):
        """A bridge access, launched at Update-DR, after the last one has ended."""
        self._bridge_scan(1 | int(write) << 1 | (addr >> 2 & 0x3FF) << 2 | (data & ones(32)) << 12)

    def bridge_result(self, addr, data=None, err=0):
        """Capture of the last access: not busy, its error bit, its address and,
        when given, the data of the last completed read."""
        self._bridge_scan(0, 0, err, addr, data)

    def tap_idcode(self):
        self.ir_scan(4, IR_IDCODE, IR_CAPTURE, 0xF)
        self.dr_scan(32, 0, self.cfg.idcode, ones(32))


def load_case(path):
    spec = importlib.util.spec_from_file_location(
        "hub_case_" + os.path.basename(path)[:-3], path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def generate(path, out_dir):
    """Build one case into its stimulus file; returns the Test."""
    module = load_case(path)
    name = os.path.basename(path)[:-3]
    test = Test(name, getattr(module, "CONFIG", "default"), getattr(module, "BENCH", "hub"))
    test.options["seed"] = getattr(module, "SEED", 1)
    test.options["max_cycles"] = getattr(module, "MAX_CYCLES", 2_000_000)
    test.options["random_init"] = getattr(module, "RANDOM_INIT", False)
    module.build(test)
    with open(os.path.join(out_dir, name + ".stim"), "w") as handle:
        handle.write(test.text())
    return test

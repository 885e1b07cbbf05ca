import importlib.util
import os
import random

import cmb_lbist_model as lm

# register offsets
ID = 0x000
CTRL = 0x004
RUN_CFG = 0x008
STATUS = 0x00C
EVENT = 0x010
IRQ_EN = 0x014
RUN_STATUS = 0x018
RUN_SIG0 = 0x01C
RUN_SIG1 = 0x020
ERR = 0x024
SLICE_PERIOD = 0x028
QSC_TIMEOUT = 0x02C
SEG_EN = 0x030
DEFER_CNT = 0x034
POST_RESULT = 0x038
ENTRY0 = 0x040
DUMP_INFO = 0x060
DUMP0 = 0x064
DUMP1 = 0x068
DUMP_POP = 0x06C


def SEG_STATUS(s):
    return 0x080 + 16 * s


def SEG_SIG0(s):
    return 0x084 + 16 * s


def SEG_SIG1(s):
    return 0x088 + 16 * s


ID_VALUE = 0x434D_4C01

# CTRL bits
START = 1 << 0
ABORT = 1 << 1

# outcomes
NONE, PASS, FAIL, NOT_RUN, ABORTED, DEFERRED = range(6)

# STATUS bits
ST_RUN_BUSY, ST_POST_BUSY, ST_LOGIC_READY, ST_ERR, ST_FENCE, ST_WINDOW, \
    ST_SLICE_BUSY, ST_TEST_BUSY = (1 << b for b in range(8))
ST_DUMP_BUSY = 1 << 11

# EVENT bits
EV_RUN_DONE, EV_FAIL, EV_ABORTED, EV_DEFER, EV_QSC_TIMEOUT, EV_POST_DONE, \
    EV_CMD_REJECT, EV_SLICE_DONE = (1 << b for b in range(8))

# RUN_STATUS fields
RS_DONE = 1 << 3
RS_BUSY = 1 << 4

QSC_TIMEOUT_RESET = 1024

# offsets of placed transfers are written with this added
PLACE_BIAS = 0x1000

# TAP
IR_IDCODE = 0b0001
IR_LBIST = 0b0110
IR_BYPASS = 0b1111
IR_CAPTURE = 0b0101
STATUS_SEG = 16
ACCESS_SEG = 44
TS_BUSY, TS_TARGET_READY, TS_ACC_ERR, TS_RUN_BUSY, TS_RUN_DONE, TS_RUN_PASS, \
    TS_RUN_FAIL, TS_LOGIC_READY, TS_POST_BUSY, TS_ERR = range(10)
TS_SEG = 10
TS_SNAP_VALID = 13

FAULT_KINDS = lm.FAULT_KINDS

# scheduler modes
QSC_DELAY, QSC_NEVER = 0, 1


# marks of the cover points that only the stimulus knows, in the order of their
# bits in the testbench
MARKS = (
    "post_pass", "post_fail", "post_not_run",
    "slice_pass", "slice_fail", "slice_not_run", "slice_deferred",
    "run_pass", "run_fail", "run_not_run", "run_aborted", "run_deferred",
    "detected_cap_sa0", "detected_cap_sa1", "detected_cap_str", "detected_cap_stf",
    "detected_scan_sa0", "detected_scan_sa1", "transition_missed_one_pulse",
    "mask_x_chain", "mask_above_31", "fold",
    "abort_waiting", "abort_fetching", "abort_isolating", "abort_load", "abort_patterns",
    "abort_stalled", "abort_past_last",
    "trst_dump_read",
)
OUTCOME_MARK = {PASS: "pass", FAIL: "fail", NOT_RUN: "not_run", ABORTED: "aborted",
                DEFERRED: "deferred"}


def ones(n):
    return (1 << n) - 1


class Tap:
    """SIB network as the test has left it."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.ir = IR_IDCODE
        self.sibs = [False, False]

    def layout(self, sibs=None):
        sibs = self.sibs if sibs is None else sibs
        pos = 0
        places = {}
        for name, length, is_open in (("status", STATUS_SEG, sibs[0]),
                                      ("access", ACCESS_SEG, sibs[1])):
            places["sib_" + name] = pos
            pos += 1
            if is_open:
                places[name] = pos
                pos += length
        return places, pos


class Record:
    def __init__(self):
        self.status = NONE
        self.signature = 0
        self.fail_cnt = 0
        self.fail_entry = 0


class Test:
    def __init__(self, name, cfg_name="default"):
        self.name = name
        self.cfg_name = cfg_name
        self.cfg = lm.CONFIGS[cfg_name]
        self.nseg = self.cfg.num_seg
        self.nc = self.cfg.num_chains
        self.lines = []
        self.tap = Tap()
        self.options = {"cfg": cfg_name, "seed": 1, "max_cycles": 2_000_000}
        self.lists = {s: [] for s in range(self.nseg)}
        self.faults = {s: [] for s in range(self.nseg)}
        self.records = [Record() for _ in range(self.nseg)]
        self.rom_errors = set()
        self.cases = 0
        self.qsc_timeout = QSC_TIMEOUT_RESET
        self.rng = random.Random(name)

    # output

    def emit(self, *words):
        self.lines.append(" ".join(w if isinstance(w, str) else format(w, "x")
                                   for w in words))

    def note(self, text):
        self.emit("note", text.replace(" ", "_"))

    def text(self):
        return "\n".join(self.lines + ["end", ""])

    # configuration facts

    def seg_len(self, seg):
        return self.cfg.seg_len[seg]

    def x_chain(self, seg):
        """Mask bit of the unknown chain, which only segment 0 has."""
        return 1 << (self.nc - 1) if seg == 0 else 0

    def period(self, seg, entry):
        return self.seg_len(seg) * entry.div + 2 * entry.gap + (2 if entry.loc else 1)

    def test_cycles(self, seg, entry):
        """Cycles of one test from I to the fall of seg_iso_o."""
        length = self.seg_len(seg)
        return (5 + entry.gap + length * entry.div + entry.patterns * self.period(seg, entry)
                + self.cfg.reset_cycles + 3)

    # entries and the ROM

    def entry(self, seg, patterns=4, div=1, gap=1, loc=False, seed=1, mask=None, last=False,
              dump=False, valid=True, signature=None):
        """An entry whose signature is the fault-free one of the model, unless given."""
        if mask is None:
            mask = self.x_chain(seg)
        entry = lm.Entry(patterns=patterns, div=div, gap=gap, loc=loc, dump=dump, last=last,
                         valid=valid, seed=seed, mask=mask, signature=0)
        if signature is None and entry.legal():
            signature = lm.run_test(self.cfg, seg, entry).signature
        entry.signature = signature or 0
        return entry

    def random_entry(self, seg, rng=None, max_patterns=16):
        rng = rng or self.rng
        mask = 0
        if rng.random() < 0.5:
            for _ in range(rng.randint(1, 3)):
                mask |= 1 << rng.randrange(self.nc)
            if mask | self.x_chain(seg) == ones(self.nc):
                mask &= ~1
        mask |= self.x_chain(seg)
        return self.entry(seg, patterns=rng.randint(1, max_patterns),
                          div=rng.choice((1, 2, 4, 8)), gap=rng.randint(1, 7),
                          loc=rng.random() < 0.5, seed=rng.randrange(1, 1 << 32), mask=mask)

    def rom(self, lists):
        """Load the ROM with a list of entries for each segment, unlisted segments empty."""
        self.lists = {s: list(lists.get(s, [])) for s in range(self.nseg)}
        self.rom_errors = set()
        self.emit("romclr")
        for addr, word in sorted(lm.rom_image(self.cfg, self.lists).items()):
            self.emit("romw", addr, word)

    def rom_word(self, seg, index, word, value):
        self.emit("romw", self.rom_addr(seg, index, word), value)

    @staticmethod
    def rom_addr(seg, index, word):
        return seg << 7 | index << 3 | word

    def rom_error(self, seg, index, word, on=True):
        addr = self.rom_addr(seg, index, word)
        if on:
            self.rom_errors.add(addr)
        else:
            self.rom_errors.discard(addr)
        self.emit("romerr", addr, int(on))

    def rom_latency(self, low, high=None):
        self.emit("romlat", low, low if high is None else high)

    # segment faults

    def fault(self, seg, kind, chain, cell):
        fault = lm.Fault(kind, chain, cell)
        self.faults[seg].append(fault)
        self.emit("fault", seg, fault.code, chain, cell)

    def clear_faults(self, seg=None):
        for s in range(self.nseg) if seg is None else (seg,):
            self.faults[s] = []
            self.emit("clrf", s)

    def random_fault(self, seg, rng=None):
        """Kind, chain and cell of a random fault on a functional chain."""
        fault = lm.random_fault(self.cfg, seg, rng or self.rng)
        return fault.kind, fault.chain, fault.cell

    # job scheduler

    def qsc_delay(self, low, high=None):
        """Acknowledge low to high cycles after the request rises."""
        self.emit("qscmode", QSC_DELAY, low, low if high is None else high)

    def qsc_never(self):
        self.emit("qscmode", QSC_NEVER, 0, 0)

    def qsc_drop(self, cycles):
        self.emit("qscdrop", cycles)

    def live(self, mask):
        self.emit("live", mask)

    def live_at_ack(self, mask, offset=0):
        """Change the live flags offset cycles after the acknowledge rises (-1 to 8)."""
        self.emit("liveack", mask, offset + 1)

    # resets and waits

    def strap(self, post_en):
        self.emit("strap", int(post_en))

    def reset(self, cycles=4):
        self.records = [Record() for _ in range(self.nseg)]
        self.qsc_timeout = QSC_TIMEOUT_RESET
        self.emit("rst", cycles)

    def idle(self, cycles):
        self.emit("idle", cycles)

    def wait_ready(self, limit):
        self.emit("ready", limit)

    def outputs(self, err=None, fence=None, ready=None, irq=None):
        """Check the levels of lbist_err_o, eng_fence_o, logic_ready_o and irq_o."""
        value = care = 0
        for bit, level in enumerate((err, fence, ready, irq)):
            if level is not None:
                care |= 1 << bit
                value |= int(bool(level)) << bit
        self.emit("outs", value, care)

    # register accesses

    def write(self, addr, data, err=0, strb=0xF):
        if strb == 0xF:
            self.emit("wr", addr, data & ones(32), int(err))
        else:
            self.emit("wrs", addr, data & ones(32), strb, int(err))

    def read(self, addr, value=0, care=0xFFFF_FFFF, err=0):
        self.emit("rd", addr, value & care, care, int(err))

    def poll(self, addr, care, value, limit=100_000):
        self.emit("poll", addr, care, value & care, limit)

    def set_qsc_timeout(self, cycles):
        self.qsc_timeout = cycles
        self.write(QSC_TIMEOUT, cycles)
        self.emit("qsctmo", cycles)

    # one run by software

    def run_limit(self, seg, entry):
        return self.test_cycles(seg, entry) + 4 * self.qsc_timeout + 2000

    def expect(self, seg, entry, faults=None):
        """Outcome and signature that the model gives for one test."""
        if not entry.legal():
            return NOT_RUN, 0
        faults = self.faults[seg] if faults is None else faults
        result = lm.run_test(self.cfg, seg, entry, faults=tuple(faults))
        if result.signature is None:
            raise lm.ModelError(f"signature of segment {seg} unknown, mask the X chain")
        return result.outcome, result.signature

    def sw_run(self, seg, entry=None, index=None, check=True, limit=None):
        """Start a software run from the entry registers (entry) or from the ROM
        (index), wait for DONE and check the outcome, the signature and the record."""
        self.sw_start(seg, entry, index)
        return self.sw_finish(seg, entry, index, check=check, limit=limit)

    def sw_start(self, seg, entry=None, index=None):
        """Program the run and write START, which is expected to be accepted."""
        if entry is not None:
            for word, value in enumerate(entry.words()[:6]):
                self.write(ENTRY0 + 4 * word, value)
            self.write(RUN_CFG, seg | 1 << 8)
        else:
            self.write(RUN_CFG, seg | index << 4)
        self.write(CTRL, START)

    def sw_finish(self, seg, entry=None, index=None, outcome=None, check=True, limit=None):
        """Wait for DONE of the run that sw_start began. With outcome ABORTED or
        DEFERRED the status is checked and the record is left alone (an ABORTED
        record of an isolated segment is the case's to check)."""
        from_regs = entry is not None
        if not from_regs:
            entry = self.rom_entry(seg, index)
        self.poll(RUN_STATUS, RS_DONE, RS_DONE, limit or self.run_limit(seg, entry))
        if outcome in (ABORTED, DEFERRED):
            self.cover_outcome("run", outcome)
            if check:
                status = outcome | RS_DONE | seg << 8 | int(from_regs) << 16
                if not from_regs:
                    status |= index << 12
                self.read(RUN_STATUS, status, 0x1F | 0x7 << 8 | 0xF << 12 | 1 << 16)
            return outcome, None
        rom_err = (not from_regs and any(self.rom_addr(seg, index, w) in self.rom_errors
                                         for w in range(6)))
        if rom_err:
            outcome, signature = NOT_RUN, 0
        else:
            outcome, signature = self.expect(seg, entry)
        self.record(seg, outcome, signature, 0 if from_regs else index)
        self.cover_outcome("run", outcome)
        self.cover_entry(seg, entry, outcome)
        if check:
            status = outcome | RS_DONE | seg << 8 | int(from_regs) << 16
            care = 0x1F | 0x7 << 8 | 1 << 16
            if not from_regs:
                status |= index << 12
                care |= 0xF << 12
            self.read(RUN_STATUS, status, care)
            if outcome in (PASS, FAIL):
                self.read(RUN_SIG0, signature)
                self.read(RUN_SIG1, signature >> 32, ones(max(0, self.cfg.misr_w - 32)))
            self.check_record(seg)
        return outcome, signature

    def rom_entry(self, seg, index):
        entries = self.lists.get(seg, [])
        if index < len(entries):
            return entries[index]
        return lm.Entry(patterns=0, div=0, gap=0, valid=False, seed=0)

    def record(self, seg, outcome, signature, index):
        rec = self.records[seg]
        rec.status = outcome
        if outcome in (PASS, FAIL):
            rec.signature = signature
        if outcome in (FAIL, NOT_RUN):
            rec.fail_cnt = min(rec.fail_cnt + 1, 0xFFFF)
            rec.fail_entry = index

    def check_record(self, seg, fail_entry=True):
        rec = self.records[seg]
        value = rec.status | rec.fail_cnt << 16
        care = 0x7 | 0xFFFF << 16
        if fail_entry and rec.status in (FAIL, NOT_RUN):
            value |= rec.fail_entry << 4
            care |= 0xF << 4
        self.read(SEG_STATUS(seg), value, care)
        if rec.status in (PASS, FAIL):
            self.read(SEG_SIG0(seg), rec.signature)

    # POST

    def post_expect(self):
        """Outcome of every test of POST in order, and the POST_RESULT fields."""
        errors = {}
        for addr in self.rom_errors:
            errors.setdefault(addr >> 7, []).append((addr >> 3 & 0xF, addr & 7))
        result = lm.post(self.cfg, self.lists, self.faults, errors)
        runs = []
        for seg in range(self.nseg):
            for step in result.steps[seg]:
                runs.append((seg, step.index, step.outcome, step.result.signature or 0))
        return runs, result.failed, result.tested

    def post(self, limit=None, check=True, reset_cycles=4):
        """Reset with the strap set, wait for logic_ready_o and check the outcome."""
        self.strap(1)
        self.reset(reset_cycles)
        runs, failed, tested = self.post_expect()
        if limit is None:
            limit = 2000 + sum(self.test_cycles(seg, self.lists[seg][index]) + 64
                               for seg, index, outcome, _ in runs if outcome != NOT_RUN)
        self.wait_ready(limit)
        self.emit("segrst")
        for seg, index, outcome, signature in runs:
            self.record(seg, outcome, signature, index)
            self.cover_outcome("post", outcome)
            if index < len(self.lists[seg]):
                self.cover_entry(seg, self.lists[seg][index], outcome)
        if check:
            self.read(POST_RESULT, failed | tested << 8 | 1 << 16, ones(17))
            self.outputs(err=bool(failed), fence=bool(failed), ready=True)
            for seg in range(self.nseg):
                self.check_record(seg)
        return runs, failed

    def boot(self, qsc_timeout=64):
        """Reset with the strap low, wait for logic_ready_o and shorten the quiesce
        time-out, which also holds back the first request after reset."""
        self.strap(0)
        self.reset()
        self.wait_ready(16)
        if qsc_timeout is not None:
            self.set_qsc_timeout(qsc_timeout)

    # monitors of the test sequence

    def monitor_clear(self):
        """Forget the tests seen so far; later checks count from the next one."""
        self.emit("monclr")

    def check_test(self, number, seg, entry, dump=False):
        """Timeline, strobes, captures and periods of test number (from 0 after the
        last monitor_clear) against the test table."""
        self.emit("tchk", number, seg, self.seg_len(seg), entry.div, entry.gap,
                  2 if entry.loc else 1, entry.patterns, self.cfg.reset_cycles, int(dump))

    def check_release(self, number, seg, e, held=False, strobes=None):
        """Release of a test cut short (an abort), with E = I + e: seg_se_o low from
        E (never high if e <= 5), seg_rst_no falling at E+1, seg_test_o falling at
        E+2 (never rising if e is 0), seg_rst_no rising at E+R+1 and seg_iso_o
        falling at E+R+3. strobes, if given, is the number of strobes of the test."""
        self.emit("trel", number, seg, e, self.cfg.reset_cycles, int(held),
                  0xFFFF_FFFF if strobes is None else strobes)

    def measure_period(self, number, name, limit):
        self.emit("mperiod", number, limit, name)

    def measure_cost(self, number, name, seg, entry, limit=None):
        """Fixed cost of a test, checked against limit (L*D+2G+64 if not given)."""
        length = self.seg_len(seg)
        if limit is None:
            limit = length * entry.div + 2 * entry.gap + 64
        self.emit("mcost", number, entry.patterns * self.period(seg, entry), limit, name)

    def wait_tests(self, count, limit):
        """Wait until count tests have ended since the last monitor_clear."""
        self.emit("twait", count, limit)

    def check_ready(self, after_test=True):
        """logic_ready_o rose in the cycle after the fall of the last test's seg_iso_o,
        or (after_test False) in cycle 2 after the reset release."""
        self.emit("readychk", int(after_test))

    def check_error_rise(self, number):
        """lbist_err_o and eng_fence_o last rose in the cycle after the fall of
        seg_iso_o of test number."""
        self.emit("errat", number)

    def tests(self, count):
        """Exactly count tests seen since the last monitor_clear."""
        self.emit("tcount", count)

    # waits and actions beside the command stream

    PORTS = ("iso", "test", "se", "clk_en", "rst", "req", "ack", "ready", "err", "fence", "irq")

    def wait_port(self, name, seg=0, value=1, offset=0, limit=100_000):
        """Wait until the port has the value in some cycle n, then return just after
        the edge that ends cycle n + offset. The next command starts from there, so a
        write issued next acts at the end of cycle n + offset + 2 (its first access
        cycle). Names: iso test se clk_en rst (of segment seg), req ack ready err
        fence irq."""
        self.emit("waitport", self.PORTS.index(name), seg, int(value), offset, limit)

    # transfers placed around a port event

    def reference(self):
        """Count later placements from the first access cycle of the last transfer. A
        reset counts them from its release (cycle 0) until then."""
        self.emit("ref")

    def learn(self, name, seg=0, value=1, limit=100_000):
        """Wait until the port changes to the value and take that cycle, counted from
        the reference, as the event of later placements. A later pass over the same
        stimulus then finds the event in the same cycle."""
        self.emit("learn", self.PORTS.index(name), seg, int(value), limit)

    def learn_cycles(self, cycles):
        """Take the event at a cycle of the reference that the case knows."""
        self.emit("learnv", cycles)

    def place(self, offset):
        """Let the next transfer's first access cycle be offset cycles from the event
        (negative before it). The testbench fails when that cycle has passed."""
        self.emit("place", offset + PLACE_BIAS)

    def write_now(self, addr, data, err=0):
        """A write with no idle cycle after it, so that a transfer can follow in the
        cycle after its pready_o."""
        self.emit("wrn", addr, data & ones(32), int(err))

    def read_keep(self, addr, slot, value=0, care=0, err=0):
        """A read checked under care whose value is kept in slot for cond()."""
        self.emit("rdk", addr, value & care, care, int(err), slot)

    def cond(self, slot, mask, value, op="set"):
        """Set, and or or the condition with (kept[slot] & mask) == value."""
        self.emit("cond", ("set", "and", "or").index(op), slot, mask, value & mask)

    def write_cond(self, addr, data, err_true, err_false):
        """A write whose pslverr is err_true when the condition holds."""
        self.emit("wrc", addr, data & ones(32), int(err_true), int(err_false))

    def read_cond(self, addr, value_true, care_true, value_false, care_false):
        self.emit("rdc", addr, value_true & care_true, care_true, value_false & care_false,
                  care_false)

    def cond_is(self, value):
        """The condition holds (True) or not."""
        self.emit("condis", int(value))

    def cond_both(self):
        """The condition has held and failed at least once each since the last call."""
        self.emit("condboth")

    def rst_pulse(self, delay, cycles):
        """rst_ni low for cycles, starting at the falling edge delay cycles from
        now, beside the next commands. The case keeps its expected state itself."""
        self.emit("rstbg", delay, cycles)

    def trst_pulse(self, delay_ps, width_ps):
        """TRST low for width_ps after delay_ps, beside the next commands; follow it
        with tap_tms_reset()."""
        self.emit("trstbg", delay_ps, width_ps)

    def write_bg(self, delay, addr, data):
        """An APB write started delay cycles from now beside the next commands."""
        self.emit("wrbg", delay, addr, data & ones(32))

    def bg_wait(self):
        self.emit("bgwait")

    def bg_err(self, value):
        """pslverr of the last background write: 0, 1, or 2 for either."""
        self.emit("bgerr", value)

    def qsc_window(self, req_to_ack=None, ack_to_fall=None):
        """Cycles of the last quiesce window, from the rise of the request to the
        rise of the acknowledge and from there to the fall of the request."""
        self.emit("qscwin", int(req_to_ack is not None), req_to_ack or 0,
                  int(ack_to_fall is not None), ack_to_fall or 0)

    def random_runs(self, count, rng, max_patterns=12, long_patterns=6):
        """count software runs of random entries, half of them from the ROM and half
        with one random fault, each counted as one case that agrees or not."""
        outcomes = {PASS: 0, FAIL: 0}
        for number in range(count):
            seg = rng.randrange(self.nseg)
            patterns = max_patterns if self.seg_len(seg) <= 20 else long_patterns
            if rng.random() < 0.5:
                entry = self.random_entry(seg, rng, max_patterns=patterns)
            else:
                entry = lm.random_entry(self.cfg, seg, rng, max_patterns=patterns)
            from_rom = rng.random() < 0.5
            label = (f"{number} seg {seg} seed {entry.seed:08x} P {entry.patterns} "
                     f"D {entry.div} G {entry.gap} loc {int(entry.loc)} mask {entry.mask:x}")
            faulty = rng.random() < 0.5
            if faulty:
                kind, chain, cell = self.random_fault(seg, rng)
                self.fault(seg, kind, chain, cell)
                label += f" fault {kind} {chain} {cell}"
            self.case_begin(label + (" rom" if from_rom else " regs"))
            self.monitor_clear()
            if from_rom:
                index = rng.randrange(self.cfg.entries)
                entries = [self.entry(seg, patterns=1, seed=k + 1) for k in range(index)]
                self.rom({seg: entries + [entry]})
                outcome, _ = self.sw_run(seg, index=index)
            else:
                outcome, _ = self.sw_run(seg, entry)
            self.check_test(0, seg, entry)
            outcomes[outcome] += 1
            self.case_end()
            if faulty:
                self.clear_faults(seg)
        self.note(f"{outcomes[PASS]} PASS and {outcomes[FAIL]} FAIL expected")
        return outcomes

    # cover points that only the stimulus knows

    def mark(self, name):
        """Record a cover point of the test plan that the case has brought about
        (one of MARKS), for example "abort_fetching"."""
        self.emit("mark", MARKS.index(name))

    def cover_outcome(self, origin, outcome):
        """origin is "post", "slice" or "run"."""
        name = f"{origin}_{OUTCOME_MARK.get(outcome, '')}"
        if name in MARKS:
            self.mark(name)

    def cover_entry(self, seg, entry, outcome):
        """Marks of the entry's mask and of the faults it detected or missed."""
        if not entry.legal() or outcome not in (PASS, FAIL):
            return
        if entry.mask & self.x_chain(seg):
            self.mark("mask_x_chain")
        if self.nc > 32 and entry.mask >> 32 & ones(self.nc - 32):
            self.mark("mask_above_31")
        if any(not entry.mask >> c & 1 for c in range(self.cfg.misr_w, self.nc)):
            self.mark("fold")
        faults = self.faults[seg]
        if outcome == FAIL and len(faults) == 1:
            self.mark("detected_" + faults[0].kind)
        if outcome == PASS and not entry.loc and any(
                f.kind in ("cap_str", "cap_stf") for f in faults):
            self.mark("transition_missed_one_pulse")

    # group bookkeeping

    def case_begin(self, label):
        self.cases += 1
        self.emit("cbegin", label.replace(" ", "_"))

    def case_end(self):
        self.emit("cend")

    def agreements(self):
        """Print the number of cases that agreed with the model."""
        self.emit("agree", self.cases)

    # X checks

    def x_watch(self, seg, mask):
        """Flag an unknown scan-out bit of an unmasked chain of seg at a strobe."""
        self.emit("xwatch", seg, mask)

    # TAP

    def tck(self, half_ps):
        self.emit("tck", half_ps)

    def tap_trst(self):
        self.tap.reset()
        self.emit("trst")

    def tap_tms_reset(self):
        self.tap.reset()
        self.emit("tapreset")

    def tck_idle(self, cycles):
        self.emit("tckidle", cycles)

    def ir(self, code, capture=IR_CAPTURE):
        self.tap.ir = code
        self.emit("ir", code, capture)

    def dr_raw(self, length, din, expected=0, care=0):
        self.emit("dr", length, din, expected, care)

    def dr(self, sibs, segments=None, expect=None, poll_bit=None, poll_iter=64):
        """One DR scan under LBIST_IJTAG. segments maps a segment name to the value
        shifted in, expect to (value, care) of its capture."""
        places, length = self.tap.layout()
        din = exp = care = 0
        for i, name in enumerate(("status", "access")):
            pos = places["sib_" + name]
            din |= int(sibs[i]) << pos
            exp |= int(self.tap.sibs[i]) << pos
            care |= 1 << pos
        for name, value in (segments or {}).items():
            din |= value << places[name]
        for name, (value, mask) in (expect or {}).items():
            if name in places:
                exp |= (value & mask) << places[name]
                care |= mask << places[name]
        if poll_bit is None:
            self.emit("dr", length, din, exp, care)
        else:
            segment, bit = poll_bit
            self.emit("drpoll", length, din, places[segment] + bit, poll_iter, exp, care)
        self.tap.sibs = list(sibs)
        return length

    def tap_setup(self, status=True, access=True):
        if self.tap.ir != IR_LBIST:
            self.ir(IR_LBIST)
        if self.tap.sibs != [status, access]:
            self.dr([status, access])

    def tap_access(self, addr, data=0, write=False, err=0, value=0, care=0xFFFF_FFFF):
        """One register access through the bridge, polled until BUSY clears; a read
        checks value under care, and err is the expected ACC_ERR."""
        self.tap_setup(True, True)
        go = 1 | int(write) << 1 | (addr >> 2 & 0x3FF) << 2 | (data & ones(32)) << 12
        self.dr([True, True], {"access": go})
        rcare = 0 if (write or err) else care
        access = int(bool(err)) << 1 | (addr >> 2 & 0x3FF) << 2 | (value & rcare) << 12
        acare = 3 | 0x3FF << 2 | rcare << 12
        status = 1 << TS_TARGET_READY | int(bool(err)) << TS_ACC_ERR
        scare = 1 << TS_TARGET_READY | 1 << TS_ACC_ERR | 1 << TS_BUSY
        self.dr([True, True], {"access": 0},
                {"status": (status, scare), "access": (access, acare)},
                poll_bit=("access", 0))

    def tap_write(self, addr, data, err=0):
        self.tap_access(addr, data, True, err)

    def tap_read(self, addr, value=0, care=0xFFFF_FFFF, err=0):
        self.tap_access(addr, 0, False, err, value, care)

    def tap_idcode(self):
        self.ir(IR_IDCODE)
        self.dr_raw(32, 0, self.cfg.idcode, ones(32))


def load_case(path):
    spec = importlib.util.spec_from_file_location(
        "lbist_case_" + os.path.basename(path)[:-3], path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def generate(path, out_dir):
    """Build one case into its stimulus file; returns the Test."""
    module = load_case(path)
    name = os.path.basename(path)[:-3]
    test = Test(name, getattr(module, "CONFIG", "default"))
    test.options["seed"] = getattr(module, "SEED", 1)
    test.options["max_cycles"] = getattr(module, "MAX_CYCLES", 2_000_000)
    test.options["random_init"] = getattr(module, "RANDOM_INIT", False)
    module.build(test)
    with open(os.path.join(out_dir, name + ".stim"), "w") as handle:
        handle.write(test.text())
    return test

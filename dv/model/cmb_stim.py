import copy
import importlib.util
import os

import cmb_model as cm
from cmb_model import Elem, Model, ModelError, ones

POST_REQUIREMENT = 56000
TT_PASS_REQUIREMENT = 32768

# IEEE 1149.1 instructions of the TAP
IR_IDCODE = 0b0001
IR_IJTAG = 0b0100
IR_BYPASS = 0b1111
IR_CAPTURE = 0b0101

STATUS_SEG = 16
ACCESS_SEG = 44
DIAG_SEG = 186

# status segment bits
TS_BUSY, TS_TARGET_READY, TS_ACC_ERR, TS_RUN_BUSY, TS_RUN_DONE, TS_RUN_FAIL, \
    TS_POST_BUSY, TS_MEM_READY, TS_POST_FAIL, TS_CAP_VALID, TS_RUN_STOPPED, \
    TS_DIAG_PENDING, TS_SNAP_VALID = range(13)

# run margins in cycles
RUN_LATENCY = 32
IRQ_SLACK = 3
ANALYSIS_LATENCY = 64
FENCE_LATENCY = ANALYSIS_LATENCY + 2

# a history macro under transparent test is fenced at the end of its word
TT_WORD_END = 32

# cycles from the last raise to the writes of a calibration
CALIBRATION_GAP = 16

# a TAP write against an APB write: the rising TCK edge into Update-DR, in ps
# after a rising clk_i edge
RACE_PHASE = 500

# resets and launch rules of link_scans
LINK_RST, LINK_TRST, LINK_POWER_ON = range(3)
LINK_WATCH, LINK_EARLY, LINK_TAKE, LINK_RETRY = range(4)

# cycles from a request to the grant under the testbench's default scheduler
QSC_SLACK = 16
QSC_TIMEOUT_RESET = 1024


class Tap:
    """State of the SIB network as the test has left it."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.ir = IR_IDCODE
        self.sibs = [False, False, False]
        self.acc_err = False
        self.last_addr = 0
        self.last_rdata = 0

    def layout(self, sibs=None):
        """Chain positions of the SIBs and segments, and the chain length."""
        sibs = self.sibs if sibs is None else sibs
        pos = 0
        places = {}
        for name, length, is_open in (("status", STATUS_SEG, sibs[0]),
                                      ("access", ACCESS_SEG, sibs[1]),
                                      ("diag", DIAG_SEG, sibs[2])):
            places["sib_" + name] = pos
            pos += 1
            if is_open:
                places[name] = pos
                pos += length
        return places, pos


class Test:
    def __init__(self, name, cfg=cm.CFG_DEFAULT):
        self.name = name
        self.cfg = cfg
        self.model = Model(cfg)
        self.lines = []
        self.tap = Tap()
        self.traffic_on = set()
        self.model.engine_busy = self.traffic_on
        self.options = {"random_init": False, "small": cfg is cm.CFG_SMALL,
                        "seed": 1}
        self.booted = False
        self.post_running = False
        self.qsc_fresh = True
        self.answer_count = 0
        self.apart = None
        self.open_answers = {}
        self.answer_checks = {}

    # output

    def emit(self, *words):
        if self.apart is not None:
            raise ModelError(f"the answers of transfer {self.apart} leave the model apart "
                             "until rst_ni")
        self.lines.append(" ".join(w if isinstance(w, str) else format(w, "x")
                                   for w in words))

    def note(self, text):
        self.emit("note", text.replace(" ", "_"))

    def text(self):
        return "\n".join(self.lines + ["end", ""])

    # straps, fuses, faults

    def straps(self, post_en=1, budget=0):
        self.model.post_en = post_en
        self.model.post_budget = budget
        self.emit("straps", post_en, budget)

    def fuse(self, macro, word, err=0):
        self.model.fuse_words[macro] = (word, err)
        self.emit("fuse", macro, word, err)

    def fuse_latency(self, low, high):
        self.emit("fuselat", low, high)

    def stuck(self, m, row, bit, value):
        self.model.macros[m].add_stuck(row, bit, value)
        self.emit("sa", m, row, bit, value)

    def transition(self, m, row, bit, rising):
        self.model.macros[m].add_transition(row, bit, rising)
        self.emit("tf", m, row, bit, rising)

    def coupling(self, m, arow, abit, vrow, vbit, trigger, effect):
        self.model.macros[m].add_coupling(arow, abit, vrow, vbit, trigger, effect)
        self.emit("cf", m, arow, abit, vrow, vbit, trigger, effect)

    def alias(self, m, from_row, to_row):
        self.model.macros[m].add_addr_alias(from_row, to_row)
        self.emit("af", m, from_row, to_row)

    def clear_faults(self, m):
        self.model.macros[m].clear_faults()
        self.emit("clrf", m)

    def poke(self, m, row, value):
        self.model.macros[m].poke(row, value)
        self.emit("poke", m, row, value)

    def spare_defect(self, m, k, bit, value):
        self.model.macros[m].force_spare(k, bit, value)
        self.emit("spf", m, k, bit, value)

    def spare_release(self, m, k, bit):
        self.model.macros[m].release_spare(k, bit)
        self.emit("spr", m, k, bit)

    # resets and boot

    def reset(self, cycles=4):
        """Pulse rst_ni; the testbench stops the engine traffic at the assertion."""
        self._reset_model()
        self.emit("rst", cycles)
        self.emit("qsctmo", QSC_TIMEOUT_RESET)

    def _reset_model(self):
        if self.post_running:
            for macro in self.model.macros:
                macro.forget(range(macro.depth))
        self.post_running = bool(self.model.post_en)
        self.model.reset()
        self.booted = False
        self.traffic_on.clear()
        self.model.engine_follow.clear()
        self.qsc_fresh = True
        self.apart = None
        self.open_answers.clear()
        self.answer_checks.clear()

    def reset_accesses(self, addr, data=0, write=False, tap_addr=cm.SKIP, tap_data=0,
                       first=None, pre=4, cycles=40):
        """rst_ni alone in mid-traffic: a TAP access launched pre cycles before the
        assertion (first is (addr, data, write) or None), then an APB access and the
        Update-DR of a TAP write in the first cycle after the release. The in-flight
        access is lost with the reset or aborted, and the late one is refused while
        target-ready is still low."""
        self.tap_setup(True, True, False)
        places, length = self.tap.layout()
        sibs = 1 << places["sib_status"] | 1 << places["sib_access"]
        first_len, first_din = 0, 0
        if first is not None:
            f_addr, f_data, f_write = first
            first_len = length
            first_din = sibs | (1 | int(f_write) << 1 | (f_addr >> 2 & 0x3FF) << 2
                                | (f_data & ones(32)) << 12) << places["access"]
            self.tap.last_addr = f_addr >> 2 & 0x3FF
        din = sibs | (1 | 1 << 1 | (tap_addr >> 2 & 0x3FF) << 2
                      | (tap_data & ones(32)) << 12) << places["access"]
        self._reset_model()
        if write:
            err = self.model.write(addr, data)
            value, care = 0, 0
        else:
            exp = self.model.read(addr)
            err, value, care = exp.err, exp.value & exp.care, exp.care
        self.tap.acc_err = True
        self.emit("rstacc", pre, cycles, first_len, first_din, length, din, int(write), addr,
                  data & ones(32), err, value, care)
        self.emit("qsctmo", QSC_TIMEOUT_RESET)

    def boot(self, report=False, limit=None, wait=True):
        """Wait for the end of the fuse load and of POST. Without wait the model alone
        moves on, for a transfer timed to that end."""
        model = self.model
        fuse_cycles = 64 * model.cfg.num_macros + 200
        if model.post_en:
            post = model.post_cycles()
            model.boot()
            if model.repair_log:
                self.repair_notes()
            if limit is None:
                limit = (max(POST_REQUIREMENT, post * 11 // 10) + fuse_cycles
                         + model.repair_cycles * 11 // 10)
            if wait:
                self.emit("ready", limit, int(report))
        else:
            if wait:
                self.poll(cm.STATUS, cm.ST_WAIT_RELEASE, cm.ST_WAIT_RELEASE, fuse_cycles)
            model.boot()
        self.booted = True
        self.post_running = False

    def release(self):
        self.write(cm.CTRL, cm.RELEASE)
        self.repair_wait()

    def repair_notes(self):
        for m, steps in self.model.repair_log:
            self.note(f"repair of macro {m}: " + ", ".join(steps))
        self.model.repair_log.clear()

    def repair_wait(self):
        """Wait out the repairs the model carried out, bounded by their runs."""
        model = self.model
        if not model.repair_cycles:
            return
        self.repair_notes()
        slack = self.grant_slack() if model.mem_ready else 0
        self.emit("idle", slack + ANALYSIS_LATENCY + model.repair_cycles * 11 // 10)
        if model.mem_ready:
            self.emit("qscfree", 1000)
        model.repair_cycles = 0
        if model.settle is not None:
            self.fence_wait()

    # job scheduler and ECC events

    def live(self, streams):
        """Streams whose history is live, taken by the scheduler at its next job
        boundary."""
        self.model.live = streams
        self.emit("live", streams)

    def qsc_hold(self, on=True):
        """Withhold the acknowledge (on) or give it after the usual delay."""
        self.model.qsc_withhold = on
        self.emit("qschold", int(on))

    def qsc_delay(self, cycles):
        self.emit("qscdelay", cycles)

    def qsc_drop_delay(self, cycles):
        """Keep the acknowledge high for this many cycles after the request falls."""
        self.emit("qscdrop", cycles)

    def ecc_ce(self, m, count=1, gap=3):
        """count correctable events on macro m; returns how many set the trigger."""
        hits = sum(int(self.model.ecc_event(m)) for _ in range(count))
        self.emit("ece", m, count, gap)
        self.emit("eccwait")
        return hits

    def ecc_ce_together(self, macros, count, gap=3):
        """count correctable events on each macro, in the same cycles; returns the
        macros whose trigger they set."""
        hits = [m for m in macros
                if sum(int(self.model.ecc_event(m)) for _ in range(count))]
        self.emit("ecemask", sum(1 << m for m in macros), count, gap)
        self.emit("eccwait")
        return hits

    def window(self, streams, tables, deadline=None):
        """A slice or table test the block makes on its own: the model runs it, and
        the test waits out its bound."""
        cycles = self.model.window_run(streams, tables)
        self.repair_notes()
        self.idle(self.grant_slack() + ANALYSIS_LATENCY + cycles * 11 // 10
                  if deadline is None else deadline)
        self.emit("qscfree", 1000)
        self.model.repair_cycles = 0

    def repair_window(self, macros):
        """Pending repairs of these macros carried out in a window the block requests
        on its own."""
        self.model.repair_cycles = self.model.carry_out_all(macros)
        self.idle(self.grant_slack())
        self.repair_wait()

    def qsc_requests(self, low, high):
        self.emit("qscreqs", low, high)

    def qsc_log(self, requests):
        """The first requests since qsc_clear, each (streams, tables)."""
        self.emit("qsclog", len(requests), *[s | int(t) << 8 for s, t in requests])

    def qsc_clear(self):
        self.emit("qscclr")

    def ecc_ue(self, m):
        self.model.ecc_event(m, correctable=False)
        self.emit("eue", m)
        self.emit("eccwait")

    def start(self, post_en=0, budget=0, release=True):
        """Reset with the straps given, then boot (and release)."""
        self.straps(post_en, budget)
        self.reset()
        self.boot()
        if not post_en and release:
            self.release()

    def idle(self, cycles):
        self.emit("idle", cycles)
        if cycles >= FENCE_LATENCY:
            self.model.settled()

    # register access over APB

    def write(self, addr, data, strb=0xF, err=None):
        expected = self.model.write(addr, data, strb)
        if addr == cm.QSC_TIMEOUT and not expected:
            self.emit("qsctmo", data & 0xFFFF)
        if err is not None and err != expected:
            raise ModelError(f"{self.name}: write {addr:#x} expects error {expected}")
        if strb == 0xF:
            self.emit("wr", addr, data, expected)
        else:
            self.emit("wrs", addr, data, strb, expected)
        return expected

    def read(self, addr, care=None):
        exp = self.model.read(addr)
        mask = exp.care if care is None else exp.care & care
        if exp.high is not None:
            self.emit("rdr", addr, exp.value, exp.high)
        else:
            self.emit("rd", addr, exp.value & mask, mask, exp.err)
        return exp

    def check_irq(self):
        self.emit("irq", int(self.model.irq()))

    def check_waves(self):
        """Macro activity windows before mem_ready_o against the POST waves."""
        wave_of = {}
        for i, wave in enumerate(self.model.post_waves()):
            for m in wave:
                wave_of[m] = i
        # bit 8 marks a macro repaired after the last wave, whose activity runs on
        self.emit("waves", *[wave_of[m] | (0x100 if m in self.model.post_repaired else 0)
                             for m in range(self.cfg.num_macros)])

    def read_either(self, addr, first, second):
        self.emit("rd2", addr, first, second)

    def poll(self, addr, care, value, cycles):
        self.emit("poll", addr, care, value, cycles)

    def check_regs(self, addrs):
        for addr in addrs:
            self.read(addr)

    # software runs

    def configure(self, mask, prog=None, phys=False, stop=False, skip=0, lo=0, hi=4095,
                  cmp_mask=0):
        """Write the run registers; prog None selects March C- from the table."""
        macros = mask if isinstance(mask, int) else sum(1 << m for m in mask)
        run_cfg = (cm.STOP_ON_FAIL if stop else 0) | (cm.PHYS if phys else 0)
        if prog is None:
            run_cfg |= cm.BUILTIN
        else:
            if isinstance(prog, str):
                prog = cm.parse_prog(prog)
            for i, elem in enumerate(prog):
                word = elem.word() if isinstance(elem, Elem) else elem
                self.write(cm.PROG0 + 4 * i, word, err=0)
        self.write(cm.RUN_CFG, run_cfg, err=0)
        self.write(cm.MASK, macros, err=0)
        self.write(cm.SKIP, skip, err=0)
        self.write(cm.ADDR_LO, lo, err=0)
        self.write(cm.ADDR_HI, hi, err=0)
        self.write(cm.CMP_MASK0, cmp_mask & ones(32), err=0)
        self.write(cm.CMP_MASK1, cmp_mask >> 32 & ones(32), err=0)
        self.write(cm.CMP_MASK2, cmp_mask >> 64 & ones(9), err=0)
        model = self.model
        for m in range(self.cfg.num_macros):
            live = m < self.cfg.num_hist and model.live >> self.cfg.stream(m) & 1
            if macros >> m & 1 and m in self.traffic_on and not (live and model.mem_ready):
                raise ModelError(f"macro {m} carries engine traffic and is in the run")

    def launch(self, lock=False):
        """Clear the events, enable the RUN_DONE interrupt and start. LOCK is a
        read/write bit of CTRL, so a test that holds it starts with START | LOCK."""
        self.write(cm.EVENT, 0x7F)
        self.write(cm.IRQ_EN, cm.EV_RUN_DONE)
        if self.write(cm.CTRL, cm.START | (cm.LOCK if lock else 0)):
            raise ModelError(f"{self.name}: START is refused")
        return self.model.pending["result"]

    def grant_slack(self):
        """Cycles to a grant. The first request after rst_ni waits until the
        acknowledge has been low for QSC_TIMEOUT cycles."""
        slack = QSC_SLACK
        if self.qsc_fresh:
            slack += self.model.qsc_timeout
            self.qsc_fresh = False
        return slack

    def run_slack(self):
        if not self.model.mem_ready:
            return 0
        if self.model.pending["timeout"]:
            return self.model.qsc_timeout + self.grant_slack()
        return self.grant_slack()

    def wait_run(self, extra=0):
        result = self.model.pending["result"]
        self.emit("irqwait", result.ops + RUN_LATENCY + IRQ_SLACK + self.run_slack() + extra)
        self.model.finish_run()
        self.repair_wait()
        return result

    def wait_run_polled(self, extra=0):
        """Wait for RUN_BUSY to fall, for a run started with RUN_DONE still set."""
        result = self.model.pending["result"]
        self.poll(cm.STATUS, cm.ST_RUN_BUSY, 0,
                  result.ops + RUN_LATENCY + IRQ_SLACK + self.run_slack() + extra)
        self.model.finish_run()
        self.repair_wait()
        return result

    def run(self, mask, check=True, lock=False, **kwargs):
        self.configure(mask, **kwargs)
        self.launch(lock)
        result = self.wait_run()
        if check:
            self.check_results()
        return result

    def run_unanalyzed(self, mask, **kwargs):
        """A logical run to completion split into two stop-on-fail runs, which the
        analyzer leaves alone, so a fault seen again is not repaired away first.
        The first run passes every fail and gives the counts, the second stops at
        the first fail and gives the capture."""
        self.run(mask, stop=True, skip=0xFFFF, **kwargs)
        result = self.run(mask, stop=True, skip=0, **kwargs)

        self.rows_known(mask, kwargs.get("lo", 0), kwargs.get("hi", 4095))
        return result

    def rows_known(self, mask, lo, hi):
        """Zero the rows a stopped run left unspecified, through the backdoor, because
        a coupling or transition fault can keep them unspecified through later writes."""
        macros = mask if not isinstance(mask, int) else \
            [m for m in range(self.cfg.num_macros) if mask >> m & 1]
        for m in macros:
            for row in sorted(self.model.macros[m].unknown):
                if lo <= row <= hi:
                    self.poke(m, row, 0)

    # transfers timed to port events

    def event(self, kind, macro=0):
        """A port event: "fuse" (the request of a macro), "mem_ready" or "irq"."""
        n = self.cfg.num_macros
        return {"fuse": macro, "mem_ready": n, "irq": n + 1}[kind]

    def _answer(self):
        self.answer_count += 1
        return self.answer_count

    def _state(self):
        return copy.deepcopy((self.model, self.traffic_on, self.tap, self.booted,
                              self.post_running, self.qsc_fresh))

    def _take_state(self, state):
        (self.model, self.traffic_on, self.tap, self.booted, self.post_running,
         self.qsc_fresh) = state

    def read_at(self, event, offset, addr, either=None):
        """A read whose first access cycle is offset cycles from the first cycle of a
        port event after the rst_ni release. With either, a model step such as
        Model.boot, the read may fall before or after that step and may give the value
        of either side. Returns the answer's number."""
        exps = [self.model.read(addr)]
        if either is not None:
            after = copy.deepcopy(self.model)
            either(after)
            exps.append(after.read(addr))
        if any(e.err or e.high is not None for e in exps):
            raise ModelError(f"a timed read of {addr:#x} needs a value")
        care = exps[0].care & exps[-1].care
        answer = self._answer()
        self.emit("apbat", event, offset & ones(32), 0, addr, 0, answer, 0,
                  exps[0].value & care, exps[-1].value & care, care)
        return answer

    def write_at(self, event, offset, addr, data, either=None):
        """A write whose first access cycle is offset cycles from the first cycle of a
        port event after the rst_ni release. With either, the write may fall before or
        after that model step, one side refusing it and the other not, and answers()
        gives the steps that follow each answer. Returns the answer's number."""
        answer = self._answer()
        if either is None:
            err = self.model.write(addr, data)
            self.emit("apbat", event, offset & ones(32), 1, addr, data, answer, err, 0, 0, 0)
            return answer
        base = self._state()
        early = copy.deepcopy(base)
        early_err = early[0].write(addr, data)
        either(early[0])
        late = copy.deepcopy(base)
        either(late[0])
        late_err = late[0].write(addr, data)
        if (early_err, late_err) != (1, 0):
            raise ModelError(f"a write of {addr:#x} answers {early_err} before the step and "
                             f"{late_err} after it, where a refusal and an acceptance are "
                             "planned")
        self.open_answers[answer] = {1: early, 0: late}
        self.emit("apbat", event, offset & ones(32), 1, addr, data, answer, 2, 0, 0, 0)
        return answer

    def answers(self, answer, accepted, refused):
        """The steps after a write with an open answer, each a function of the Test on
        the model of its side. The testbench runs the steps of the answer it saw. The
        two models stay apart, so the case resets next."""
        sides = self.open_answers.pop(answer)
        for err, steps in ((0, accepted), (1, refused)):
            self._take_state(sides[err])
            mark = len(self.lines)
            self.emit("when", answer, err, 0)
            for other, other_err in self.answer_checks.pop((answer, err), ()):
                self.emit("ans", other, other_err)
            steps(self)
            self.lines[mark] = f"when {answer:x} {err:x} {len(self.lines) - mark - 1:x}"
        self.apart = answer

    def agree(self, pairs):
        """Each (offset, read, write) pair of answers: the write of START is refused
        exactly when the STATUS read shows a run, the fuse load or POST, and the reads
        switch once over the offsets in order, from showing one to showing none."""
        refusing = cm.ST_RUN_BUSY | cm.ST_POST_BUSY | cm.ST_FUSE_BUSY
        self.emit("agree", refusing, len(pairs),
                  *[v for offset, read, write in pairs for v in (offset & ones(32), read, write)])

    # a TAP write placed against an APB write

    def _race(self, offset, tap, apb, phase_ps):
        """Emit the placed pair and return the answer numbers of the APB and the TAP
        write."""
        places, length = self.tap.layout()
        if "access" not in places:
            raise ModelError("a placed TAP write needs SIB access open")
        sibs = sum(1 << places["sib_" + name]
                   for name, is_open in zip(("status", "access", "diag"), self.tap.sibs)
                   if is_open)
        (tap_addr, tap_data), (apb_addr, apb_data) = tap, apb
        go = 1 | 1 << 1 | (tap_addr >> 2 & 0x3FF) << 2 | (tap_data & ones(32)) << 12
        apb_answer, tap_answer = self._answer(), self._answer()
        self.emit("race", length, sibs | go << places["access"], sibs, places["access"],
                  places["access"] + 1, phase_ps, offset & ones(32), tap_addr, apb_addr,
                  apb_data & ones(32), apb_answer, tap_answer)
        return apb_answer, tap_answer

    def race(self, offset, tap, apb, phase_ps=RACE_PHASE):
        """A TAP write and an APB write, each (addr, data), with the first access cycle
        of the APB write offset cycles from the clk_i cycle in which the TAP's
        Update-DR edge falls. The register file may take either first, so the model
        runs both orders, and answers() gives the steps after each. The answer
        branched on is the first of the APB's and the TAP's that the order changes.
        Returns that answer and its value with the APB write first."""
        base = self._state()
        sides = []
        for apb_first in (True, False):
            state = copy.deepcopy(base)
            model, tap_state = state[0], state[2]
            if apb_first:
                apb_err = model.write(*apb)
                tap_err = model.write(*tap)
            else:
                tap_err = model.write(*tap)
                apb_err = model.write(*apb)
            tap_state.acc_err = bool(tap_err)
            tap_state.last_addr = tap[0] >> 2 & 0x3FF
            sides.append((apb_err, tap_err, state))
        apb_answer, tap_answer = self._race(offset, tap, apb, phase_ps)
        (apb_early, tap_early, early), (apb_late, tap_late, late) = sides
        if apb_early != apb_late:
            answer, checks = apb_answer, ((tap_answer, tap_early), (tap_answer, tap_late))
            first_err, second_err = apb_early, apb_late
        elif tap_early != tap_late:
            answer, checks = tap_answer, ((apb_answer, apb_early), (apb_answer, apb_late))
            first_err, second_err = tap_early, tap_late
        else:
            raise ModelError("both orders of the placed writes give the same answers")
        self.open_answers[answer] = {first_err: early, second_err: late}
        self.answer_checks[(answer, first_err)] = (checks[0],)
        self.answer_checks[(answer, second_err)] = (checks[1],)
        return answer, first_err

    def race_order(self, offset, addr, tap_data, apb_data, phase_ps=RACE_PHASE):
        """A TAP and an APB write of one register placed as race() places them, both
        taken, and a read of the register that shows which went first. The case
        resets next. Returns the answer of the read."""
        for first, second in ((apb_data, tap_data), (tap_data, apb_data)):
            model = copy.deepcopy(self.model)
            if model.write(addr, first) or model.write(addr, second):
                raise ModelError(f"a write of {addr:#x} is refused in the order of register "
                                 "writes")
        apb_answer, tap_answer = self._race(offset, (addr, tap_data), (addr, apb_data),
                                            phase_ps)
        self.emit("ans", apb_answer, 0)
        self.emit("ans", tap_answer, 0)
        self.tap.acc_err = False
        self.tap.last_addr = addr >> 2 & 0x3FF
        read = self._answer()
        self.emit("rdans", addr, read)
        self.apart = read
        return read

    def race_agree(self, steps):
        """Each (offset, read, value, answer, first_err): the read of race_order() shows
        value exactly when the answer of race() at the same offset is first_err, and
        the order switches once over the offsets, from the APB first to the TAP
        first."""
        self.emit("raceagree", len(steps),
                  *[v for offset, read, value, answer, first_err in steps
                    for v in (offset & ones(32), read, value, answer, first_err)])

    def check_results(self, macros=None):
        model = self.model
        self.check_regs([cm.STATUS, cm.EVENT, cm.RUN_FAILS, cm.CAP_INFO, cm.CAP_EXP0,
                         cm.CAP_EXP1, cm.CAP_EXP2, cm.CAP_READ0, cm.CAP_READ1,
                         cm.CAP_READ2, cm.MACRO_FAIL])
        if macros is None:
            macros = [m for m in range(self.cfg.num_macros) if model.regs[cm.MASK] >> m & 1]
        for m in macros:
            self.read(cm.FAIL_CNT0 + 4 * m)

    def wait_idle(self, cycles):
        """Poll until RUN_BUSY falls, for an aborted run."""
        self.poll(cm.STATUS, cm.ST_RUN_BUSY, 0, cycles)

    # engine side

    def eng_write(self, m, row, data):
        self.model.engine_write(m, row, data)
        self.emit("ewr", m, row, data)

    def eng_read(self, m, row):
        value = self.model.engine_read(m, row)
        self.emit("erd", m, row, value)
        return value

    def traffic(self, m, on=True, seed=1, read_pct=40, write_pct=40, lo=0, hi=None):
        macro = self.model.macros[m]
        if hi is None:
            hi = macro.depth - 1
        if on:
            if self.model.pending is not None and m in self.model.pending["macros"]:
                raise ModelError(f"traffic on macro {m} of the active run")
            dropped = self.model.mem_ready and not self.model.engine_served(m)
            if dropped and (read_pct == 0 or write_pct == 0):
                raise ModelError(f"dropped traffic on macro {m} needs reads and writes")
            self.traffic_on.add(m)
            if dropped:
                self.model.proto_err |= 1 << m
                self.model.event |= cm.EV_PROTO_ERR
            else:
                macro.forget(range(lo, hi + 1))
            self.emit("trdrop", m, int(dropped))
            self.emit("traffic", m, 1, seed, read_pct, write_pct, lo, hi)
        else:
            self.traffic_on.discard(m)
            self.model.engine_follow.discard(m)
            self.emit("traffic", m, 0, 0, 0, 0, 0, 0)

    def eng_sequence(self, m, ops):
        """Directed engine ops, one a cycle: ("w", row, data), ("r", row),
        ("rw", row, data) for a read and a write of one row in one cycle (old data),
        or None for an idle cycle."""
        words = []
        for op in ops:
            if op is None:
                words += [0, 0, 0, 0]
                continue
            kind, row = op[0], op[1]
            if kind == "rw" and m >= self.cfg.num_hist:
                raise ModelError(f"macro {m} has one port")
            expected = self.model.engine_read(m, row) if "r" in kind else 0
            data = op[2] if "w" in kind else 0
            if "w" in kind:
                self.model.engine_write(m, row, data)
            code = {"w": 1, "r": 2, "rw": 3}[kind]
            words += [code, row, data, expected]
        self.emit("eseq", m, len(ops), *words)

    def traffic_follow(self, m, seed, read_pct, write_pct, lo, hi, write_lo, write_hi):
        """Traffic on a history macro whose fence may change under it. Reads cover lo
        to hi and writes write_lo to write_hi. The generator takes the collar's state
        from the testbench's fence monitor, so a fenced collar gives zero and drops
        writes, and a fenced macro sets its PROTO_ERR bit."""
        if m >= self.cfg.num_hist or self.model.pending is not None:
            raise ModelError(f"follow traffic on macro {m} is for an idle history macro")
        if self.model.mem_ready and not self.model.engine_served(m):
            raise ModelError(f"follow traffic on macro {m} must start served")
        self.traffic_on.add(m)
        self.model.engine_follow.add(m)
        self.model.macros[m].forget(range(write_lo, write_hi + 1))
        self.emit("trsplit", m, seed, read_pct, write_pct, lo, hi, write_lo, write_hi, 1)

    def shadow(self, m, rows):
        """Give a history macro's generator the model's contents of rows it does not
        write, so that its reads of them are checked."""
        for row in rows:
            self.emit("shadow", m, row, self.model.macros[m].log_read(row))

    def apb_background(self, addr=None, on=True):
        """Reads of one register in the background until stopped or rst_ni; the
        register must keep its value meanwhile."""
        if not on:
            self.emit("apbbg", 0, 0, 0, 0)
            return
        exp = self.model.read(addr)
        if exp.high is not None or exp.err:
            raise ModelError(f"background reads of {addr:#x} need one value")
        self.emit("apbbg", 1, addr, exp.value & exp.care, exp.care)

    def traffic_check(self):
        self.emit("trchk")

    def traffic_pattern(self, m, alternate=True):
        """Alternate busy and idle cycles on both ports instead of random slots."""
        self.emit("trpat", m, int(alternate))

    def engine_fill(self, m, lo, hi, seed=1):
        """Engine writes of random words to every row of lo..hi, one a cycle."""
        if m in self.traffic_on:
            raise ModelError(f"fill of macro {m} under traffic")
        self.model.macros[m].forget(range(lo, hi + 1))
        self.emit("efill", m, lo, hi, seed)

    def engine_scan(self, m, lo, hi):
        """Engine reads of every row of lo..hi, checked against the shadow."""
        if m in self.traffic_on:
            raise ModelError(f"scan of macro {m} under traffic")
        self.emit("escan", m, lo, hi)

    def port_check(self, macros):
        """Check every engine access of these history macros on the macro ports."""
        self.emit("portchk", sum(1 << m for m in macros))

    def read_field(self, addr, lsb, width, low, high):
        self.emit("rdf", addr, lsb, width, low, high)

    # transparent tester

    def tt_range(self, lo, hi):
        model = self.model
        if lo > model.tt_hi:
            self.write(cm.TT_HI, hi, err=0)
            self.write(cm.TT_LO, lo, err=0)
        else:
            self.write(cm.TT_LO, lo, err=0)
            self.write(cm.TT_HI, hi, err=0)

    def tt_start(self, lo=None, hi=None, target=None, tracked=(), traffic=None):
        """Set the range and enable the sweep, with TARGET_GO when a target is given."""
        if lo is not None:
            self.tt_range(lo, hi)
        if traffic is None:
            traffic = [m for m in self.traffic_on if m < self.cfg.num_hist]
        data = cm.TT_SWEEP
        if target is not None:
            data |= target << 4 | cm.TT_TARGET_GO
        self.write(cm.TT_CTRL, data, err=0)
        self.model.tt_sweep_start(tracked, traffic)

    def tt_wait_passes(self, m, passes, cycles, traffic_rows=()):
        """Poll the pass count of a tracked macro; the model runs the passes."""
        model = self.model
        if m not in model.tt_tracked:
            raise ModelError(f"macro {m} is not tracked by the sweep")
        fails = []
        repairs = 0
        while model.tt_passes[m] < passes:
            fails += model.tt_pass(m, traffic_rows)
            # a repairable pass is repaired in a window before the tester comes back
            stream = self.cfg.stream(m)
            if model.pending_repair[m] is not None and model.mem_ready \
                    and not model.live >> stream & 1:
                repairs += model.carry_out(m)
        self.poll(cm.TT_COUNT0 + 4 * m, 0xFFFF, passes, cycles + repairs * 11 // 10)
        # the test stops the sweep before it reads the results of the repair
        model.repair_cycles += repairs
        return fails

    def tt_stop(self, cycles=400):
        """Clear SWEEP and wait for the tester to leave its word."""
        self.tt_clear()
        self.tt_wait_stopped(cycles)

    def tt_clear(self):
        self.write(cm.TT_CTRL, self.model.tt_ctrl & ~cm.TT_SWEEP, err=0)

    def tt_wait_stopped(self, cycles=400):
        self.poll(cm.TT_STATUS, 1, 0, cycles)
        self.model.tt_sweep_stop()
        self.repair_wait()

    def tt_rotation(self, rounds):
        """Pass counts of the history macros as a sweep in index order leaves them."""
        self.emit("ttrot", rounds)

    def tt_pass_time(self, m, limit=2 * TT_PASS_REQUIREMENT):
        """TARGET_GO to an idle tester, timed to the TT_PASS interrupt of the pass."""
        if self.model.tt_running:
            raise ModelError("a timed pass needs an idle tester")
        self.write(cm.EVENT, cm.EVENT_BITS)
        self.write(cm.IRQ_EN, cm.EV_TT_PASS)
        data = cm.TT_SWEEP | m << 4 | cm.TT_TARGET_GO
        self.model.write(cm.TT_CTRL, data)
        self.model.tt_sweep_start([m], [h for h in self.traffic_on if h < self.cfg.num_hist])
        self.emit("ttgo", data, limit)
        self.model.tt_pass(m)

    def tt_watch(self, m, on=True):
        """Flag a non-solid write to the macro after its first solid write."""
        self.emit("ttwatch", m, int(on))

    def tt_reset_window(self, m, offset, word=0, cycles=4):
        """TARGET_GO to macro m, then rst_ni offset cycles after the complement write
        of the pass's word-th word, found on the macro port."""
        data = cm.TT_SWEEP | m << 4 | cm.TT_TARGET_GO
        if self.model.write(cm.TT_CTRL, data):
            raise ModelError("TT_CTRL write refused")
        self.model.tt_sweep_start([], [h for h in self.traffic_on if h < self.cfg.num_hist])
        self._reset_model()
        self.emit("rsttt", m, data, word, offset, cycles)
        self.emit("qsctmo", QSC_TIMEOUT_RESET)

    def tt_counts(self, macros=None):
        for m in range(self.cfg.num_hist) if macros is None else macros:
            self.read(cm.TT_COUNT0 + 4 * m)

    def tt_follow(self, on=True):
        """Follow the tester's words on every history macro, which must carry no
        engine access meanwhile; hold_window_run needs it on."""
        self.emit("holdtrack", int(on))

    def hold_window_run(self, m, ue_at, grant=60, lo=0, hi=3):
        """A software March C- run on history macro m whose acknowledge comes grant
        cycles after the request, with an ecc_ue_i pulse on m ue_at cycles from the
        first cycle of the acknowledge. The testbench checks the tester's words on
        the stream's two macros against the window's hold."""
        self.configure([m], lo=lo, hi=hi)
        self.emit("holdwin", m, ue_at + 100, grant)
        self.launch()
        self.model.ecc_event(m, correctable=False)
        result = self.wait_run(extra=grant + 16)
        rows = hi - lo + 1
        reads = sum(1 for e in cm.MARCH_CM for write, _ in e.ops if not write) * rows
        self.emit("holdend", reads, result.ops - reads, 400)
        self.check_results()
        return result

    # redundancy analysis

    def check_analysis(self, macros=None, notes=True):
        """ANA and PROPOSAL of the macros; notes print the reference and the solver."""
        model = self.model
        if notes:
            for m, count, verdict, overflow, spares, proposal, solver in model.analysis_log:
                self.note(f"macro {m}: {count} records, reference {verdict}"
                          + (" overflow" if overflow else "")
                          + f" {spares} new {proposal}, solver {solver}")
            model.analysis_log.clear()
        for m in range(self.cfg.num_macros) if macros is None else macros:
            self.read(cm.ANA0 + 4 * m)
            self.read(cm.PROPOSAL0 + 4 * m)

    def poll_all(self, deadline, checks):
        """Poll each (addr, care, value) in turn, all within deadline cycles."""
        self.emit("pollall", deadline, len(checks), *[v for c in checks for v in c])

    def wait_analysis(self, macros, deadline=ANALYSIS_LATENCY):
        model = self.model
        checks = [(cm.ANA0 + 4 * m, 0x1F, model.ana[m]) for m in macros]
        if model.settle is not None:
            checks += [(cm.FENCE, 0xFF, model.fence), (cm.MCE, 1, int(model.mce))]
        self.poll_all(deadline, checks)
        if model.settle is not None:
            self.idle(TT_WORD_END)
            model.settled()

    # fault response

    def fence_wait(self, deadline=FENCE_LATENCY + TT_WORD_END):
        """Wait for the fences the model has raised, then let the collars follow."""
        model = self.model
        if model.settle is None:
            return
        self.poll_all(deadline, [(cm.FENCE, 0xFF, model.fence), (cm.MCE, 1, int(model.mce))])
        self.idle(TT_WORD_END)
        model.settled()

    def fence_check(self):
        """FENCE and MCE, the pins and the job_retry_o pulses of each stream so far."""
        model = self.model
        self.fence_wait()
        self.read(cm.FENCE)
        self.read(cm.MCE)
        self.emit("fence", model.fence, int(model.mce), *model.retry_pulses)

    def fence_set(self, streams):
        self.write(cm.FENCE_SET, streams, err=0)

    def fence_clear(self, streams):
        self.write(cm.FENCE_CLR, streams, err=0)

    def raise_count_clear(self):
        """Start counting the raises of mce_o, irq_o and stream_fence_o."""
        self.emit("rzero")

    def unrepairable_clears(self, slot, plan, streams):
        """Wait for the software run and the repairs it leads to, which end in one
        unrepairable result, with software writes placed at cycle offsets from the
        raise. plan gives the offsets of the MCE clear (from mce_o), the EVENT.FENCE
        clear (from irq_o) and the FENCE_CLR write of streams (from stream_fence_o),
        each None to leave it out, or is None for the calibration of the slot, whose
        writes come late."""
        model = self.model
        result = model.pending["result"]
        slack = self.run_slack()
        raises = model.fence_raises
        model.finish_run()
        self.repair_notes()
        if model.fence_raises != raises + 1:
            raise ModelError(f"the run gives {model.fence_raises - raises} unrepairable "
                             "results, where one is planned")
        limit = (result.ops + RUN_LATENCY + slack + ANALYSIS_LATENCY
                 + model.repair_cycles * 11 // 10 + FENCE_LATENCY)
        # the calibration makes its writes well after the raises
        calibrate = plan is None
        if calibrate:
            plan = (CALIBRATION_GAP,) * 3
        writes = []
        for ref, (offset, addr, data) in enumerate(zip(plan, (cm.MCE, cm.EVENT, cm.FENCE_CLR),
                                                      (1, cm.EV_FENCE, streams))):
            if offset is not None:
                writes += [ref, offset + 0x40, addr, data]
        self.emit("fclr", slot, int(calibrate), limit, len(writes) // 4, *writes, 64)
        mce_at, event_at, fence_at = plan
        model.clears_around_raise(mce_at, event_at, fence_at, streams)
        model.repair_cycles = 0
        self.emit("qscfree", 1000)
        self.emit("rchk", 1, 1, 1, 1)

    def fence_window(self, m, row, delay, addr, data, target=True, limit=2000):
        """A register write that fences the stream of macro m, or starts the run whose
        verdict will, delay cycles after the tester's R1 of row on the macro. With
        target, a TARGET_GO to the macro comes first. The testbench records where the
        fence fell in the tester's words and checks the words and the engine from then
        on."""
        ctrl = 0
        if target:
            ctrl = cm.TT_SWEEP | m << 4 | cm.TT_TARGET_GO
            if self.model.write(cm.TT_CTRL, ctrl):
                raise ModelError("TT_CTRL write refused")
            self.model.tt_sweep_start([], [h for h in self.traffic_on if h < self.cfg.num_hist])
        if self.model.write(addr, data):
            raise ModelError(f"write of {addr:#x} refused")
        self.emit("fwin", m, ctrl, row, delay, addr, data, limit)

    def fence_window_end(self, fenced=True):
        self.emit("fwend", int(fenced))

    def fence_window_cover(self, low, high):
        """Every offset from low to high cycles after a W1 was hit by a fence."""
        self.emit("fwcov", low, high)

    def snap(self, addr):
        """Remember a register value for a later same()."""
        self.emit("snap", addr)

    def same(self, addr):
        self.emit("same", addr)

    def read_never(self, addr, mask, value, count):
        """Read a register count times; fail if the masked value ever equals value."""
        self.emit("rdnot", addr, mask, value, count)

    # TAP

    def tck(self, half_ps=10000, phase_ps=0):
        self.emit("tck", half_ps, phase_ps)

    def tck_align(self, offset_ps):
        """Put the next rising TCK edge offset_ps after a rising clk_i edge."""
        self.emit("tckalign", offset_ps)

    def tap_gap(self, cycles):
        """Leave Run-Test/Idle after exactly this many TCK cycles there between
        scans, from the next stay on; 0 lets the testbench take its time."""
        self.emit("tapgap", cycles)

    def tap_trst(self):
        self.tap.reset()
        self.emit("trst")

    def tap_tms_reset(self):
        self.tap.reset()
        self.emit("tapreset")

    def ir(self, code):
        self.tap.ir = code
        self.emit("ir", code, IR_CAPTURE)

    def status_expect(self, acc_err=None, snapshot=True, diag_pending=None):
        """Expected status segment and care mask; DIAG_PENDING is checked only when
        diag_pending is given."""
        model = self.model
        value = 1 << TS_TARGET_READY
        care = ones(STATUS_SEG) & ~(1 << TS_DIAG_PENDING)
        if diag_pending is not None:
            care |= 1 << TS_DIAG_PENDING
            value |= int(diag_pending) << TS_DIAG_PENDING
        if acc_err is None:
            acc_err = self.tap.acc_err
        if acc_err is None:
            care &= ~(1 << TS_ACC_ERR)
        else:
            value |= int(acc_err) << TS_ACC_ERR
        if snapshot:
            status = model.status()
            flags = ((model.run_busy, TS_RUN_BUSY), (model.event & cm.EV_RUN_DONE, TS_RUN_DONE),
                     (status & cm.ST_RUN_FAIL, TS_RUN_FAIL),
                     (status & cm.ST_POST_BUSY, TS_POST_BUSY),
                     (model.mem_ready, TS_MEM_READY), (model.post_fail, TS_POST_FAIL),
                     (model.capture is not None, TS_CAP_VALID),
                     (model.run_stopped, TS_RUN_STOPPED), (True, TS_SNAP_VALID))
            for flag, bit in flags:
                value |= int(bool(flag)) << bit
            if model.run_busy:
                care &= ~(1 << TS_RUN_DONE | 1 << TS_RUN_FAIL | 1 << TS_CAP_VALID
                          | 1 << TS_RUN_STOPPED)
        else:
            care &= ones(3)
        return value, care

    def dr(self, sibs, segments=None, expect=None, poll_bit=None, poll_iter=64):
        """One DR scan under IJTAG. segments maps a segment name to the value shifted
        in, expect to (value, care) of its capture."""
        if self.tap.ir != IR_IJTAG:
            raise ModelError("DR scan of the SIB network without IJTAG selected")
        places, length = self.tap.layout()
        din = 0
        exp = 0
        care = 0
        for i, name in enumerate(("status", "access", "diag")):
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

    def tap_setup(self, status=True, access=True, diag=False):
        """Select IJTAG and open the SIBs given."""
        if self.tap.ir != IR_IJTAG:
            self.ir(IR_IJTAG)
        if self.tap.sibs != [status, access, diag]:
            self.dr([status, access, diag])

    def tap_access(self, addr, data=0, write=False, status_check=False):
        """One register access through the bridge, polled until BUSY clears."""
        self.tap_setup(True, True, self.tap.sibs[2])
        sibs = list(self.tap.sibs)
        go = 1 | int(write) << 1 | (addr >> 2 & 0x3FF) << 2 | (data & ones(32)) << 12
        self.dr(sibs, {"access": go})
        if write:
            err = self.model.write(addr, data)
            rdata, rcare = 0, 0
        else:
            exp = self.model.read(addr)
            if exp.high is not None:
                raise ModelError("range check through the TAP")
            err = exp.err
            rdata, rcare = exp.value & exp.care, (0 if err else exp.care)
            self.tap.last_rdata = rdata
        self.tap.acc_err = bool(err)
        self.tap.last_addr = addr >> 2 & 0x3FF
        status, scare = self.status_expect(snapshot=status_check)
        access = int(bool(err)) << 1 | self.tap.last_addr << 2 | rdata << 12
        acare = 3 | 0x3FF << 2 | rcare << 12
        self.dr(sibs, {"access": 0}, {"status": (status, scare), "access": (access, acare)},
                poll_bit=("access", 0))
        return err

    def tap_poll_status(self, bit, iterations=400):
        """Rescan the status segment until a bit reads zero, then check it whole."""
        self.tap_setup(True, self.tap.sibs[1], self.tap.sibs[2])
        status, care = self.status_expect()
        self.dr(list(self.tap.sibs), {"access": 0} if self.tap.sibs[1] else None,
                {"status": (status, care)}, poll_bit=("status", bit), poll_iter=iterations)

    def tap_status(self):
        """Status scan once the snapshot has caught up with the engine domain."""
        self.emit("tckidle", 16)
        self.tap_setup(True, self.tap.sibs[1], self.tap.sibs[2])
        status, care = self.status_expect()
        self.dr(list(self.tap.sibs), {"access": 0} if self.tap.sibs[1] else None,
                {"status": (status, care)})

    def diag_expect(self):
        model = self.model
        cap = model.capture
        value = model.run_fails
        if cap is not None:
            value |= (cap.read << 16 | cap.expected << 89 | cap.row << 162 | cap.opi << 174
                      | cap.elem << 176 | cap.macro << 180 | 1 << 185)
        return value, ones(DIAG_SEG)

    def tap_diag(self):
        """Open SIB diag, request a snapshot and shift it out."""
        self.tap_setup(True, False, self.tap.sibs[2])
        if not self.tap.sibs[2]:
            self.dr([True, False, True])
        self.dr([True, False, True])
        self.emit("tckidle", 32)
        status, care = self.status_expect()
        care &= ~(1 << TS_DIAG_PENDING)
        self.dr([True, False, True], expect={"status": (status, care),
                                             "diag": self.diag_expect()})

    def tap_read_fail(self, status=False):
        """Read one fail in the four scans after a TAP reset: IJTAG, open SIB diag,
        request the snapshot, shift it out. With status, SIB status is opened too
        and DIAG_PENDING is checked at both captures of the chain."""
        self.tap_tms_reset()
        self.ir(IR_IJTAG)
        sibs = [status, False, True]
        self.dr(sibs)
        pending, _ = self.status_expect(snapshot=False, diag_pending=False)
        self.dr(sibs, expect={"status": (pending, ones(3) | 1 << TS_DIAG_PENDING)})
        self.dr(sibs, expect={"status": self.status_expect(diag_pending=False),
                              "diag": self.diag_expect()})

    def dr_raw(self, length, din, expected, care):
        self.emit("dr", length, din, expected, care)

    def tap_idcode(self):
        """IDCODE after a TAP reset, then BYPASS."""
        self.ir(IR_IDCODE)
        self.dr_raw(32, 0, self.cfg.idcode, ones(32))
        self.ir(IR_BYPASS)
        self.dr_raw(8, 0xA5, 0xA5 << 1 & 0xFF, 0xFF)
        self.ir(0b0110)
        self.dr_raw(8, 0x3C, 0x3C << 1 & 0xFF, 0xFF)

    def start_at_release(self, cycles=8):
        """rst_ni pulse; a START over APB and an access launch over the TAP meet the
        first cycles after the release."""
        self.tap_setup(True, True, False)
        places, length = self.tap.layout()
        din = 1 << places["sib_status"] | 1 << places["sib_access"]
        din |= (1 | 1 << 1 | (cm.CTRL >> 2) << 2 | cm.START << 12) << places["access"]
        self.model.reset()
        self.booted = False
        self.post_running = bool(self.model.post_en)
        self.traffic_on.clear()
        if self.model.write(cm.CTRL, cm.START) != 1:
            raise ModelError("START at release is not refused by the model")
        self.tap.acc_err = True
        self.tap.last_addr = cm.CTRL >> 2
        self.emit("rstgo", cycles, length, din, cm.CTRL, cm.START)

    def tap_write_trst(self, addr, data, delay_ps, width_ps=2000):
        """Write over the TAP and pulse TRST delay_ps after the edge into Update-DR."""
        self.tap_setup(True, True, False)
        places, length = self.tap.layout()
        din = 1 << places["sib_status"] | 1 << places["sib_access"]
        din |= (1 | 1 << 1 | (addr >> 2) << 2 | data << 12) << places["access"]
        self.emit("trstwr", length, din, delay_ps, width_ps)
        self.tap.reset()
        self.tap.acc_err = None

    def link_scans(self, kind, mode, addr=cm.SKIP, data=0, hold=0, pre=1, limit=64):
        """Status scans across a reset of the kind given (LINK_RST, LINK_TRST or
        LINK_POWER_ON), which starts at scan pre. LINK_EARLY launches a write of
        data to addr from the first capture after the reset with TARGET_READY
        and BUSY set,
        LINK_TAKE from the first with BUSY clear, LINK_RETRY from every capture
        until a launch is taken (scan s writes data + s), LINK_WATCH none. The
        testbench judges each GO from the capture after it and reads the register
        back, and the model takes the register's old value back with an APB write."""
        self.tap_setup(True, True, False)
        places, length = self.tap.layout()
        din = 1 << places["sib_status"] | 1 << places["sib_access"]
        din |= (1 << 1 | (addr >> 2 & 0x3FF) << 2 | (data & ones(32)) << 12) << places["access"]
        if kind == LINK_TRST:
            self.tap.reset()
            self.tap.ir = IR_IJTAG
            self.tap.sibs = [True, True, False]
        else:
            self._reset_model()
        old = self.model.read(addr).value
        if mode == LINK_RETRY and (data + limit) & ~ones(16):
            raise ModelError("retry data plus the scan count must fit 16 bits")
        err = 0
        if mode == LINK_TAKE:
            err = self.model.write(addr, data)
        if mode in (LINK_EARLY, LINK_RETRY):
            self.tap.acc_err = None
        elif mode == LINK_TAKE:
            self.tap.acc_err = bool(err)
        if mode != LINK_WATCH:
            self.tap.last_addr = addr >> 2 & 0x3FF
        self.emit("linkscan", kind, hold, pre, length, din, places["access"], places["status"],
                  mode, err, addr, old, limit)
        if kind != LINK_TRST:
            self.emit("qsctmo", QSC_TIMEOUT_RESET)
        if mode in (LINK_EARLY, LINK_RETRY):
            self.write(addr, old)

    def link_count(self, waits=0, launches=0, refused=0):
        """Check the link waits, the launches from them and the refusals with
        TARGET_READY at the next capture counted since the last call."""
        self.emit("linkcount", waits, launches, refused)

    def tap_status_watch(self, iterations=2000):
        """Rescan the status segment until RUN_DONE, failing on RUN_DONE with RUN_FAIL
        clear."""
        self.tap_setup(True, False, False)
        places, length = self.tap.layout()
        din = 1 << places["sib_status"]
        self.emit("drwatch", length, din, places["status"] + TS_RUN_DONE,
                  places["status"] + TS_RUN_FAIL, iterations)


def load_case(path):
    spec = importlib.util.spec_from_file_location(
        "case_" + os.path.basename(path)[:-3], path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def generate(path, out_dir):
    """Build one case into its stimulus file; returns the Test."""
    module = load_case(path)
    name = os.path.basename(path)[:-3]
    cfg = cm.CFG_SMALL if getattr(module, "SMALL", False) else cm.CFG_DEFAULT
    test = Test(name, cfg)
    test.options["random_init"] = getattr(module, "RANDOM_INIT", False)
    test.options["seed"] = getattr(module, "SEED", 1)
    test.options["long"] = getattr(module, "LONG", False)
    module.build(test)
    with open(os.path.join(out_dir, name + ".stim"), "w") as handle:
        handle.write(test.text())
    return test
